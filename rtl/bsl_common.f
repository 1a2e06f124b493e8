rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/common/bsl_sync.sv
rtl/common/bsl_ram_1r1w.sv
rtl/common/bsl_reftime.sv
rtl/regs/bsl_regs_pkg.sv
rtl/regs/bsl_regs_general.sv
rtl/regs/bsl_regs_timing.sv
rtl/regs/bsl_regs_maint.sv
rtl/regs/bsl_regs_tables.sv
rtl/regs/bsl_regs_control.sv
rtl/regs/bsl_regs_errors.sv
rtl/regs/bsl_regs_counters.sv
rtl/regs/bsl_regs.sv
rtl/frontend/bsl_axi_port_pkg.sv
rtl/frontend/bsl_axi_fifo.sv
rtl/frontend/bsl_axi_addr.sv
rtl/frontend/bsl_axi_split.sv
rtl/frontend/bsl_axi_rdata.sv
rtl/frontend/bsl_axi_wdata.sv
rtl/frontend/bsl_axi_stat.sv
rtl/frontend/bsl_axi_audio_banks.sv
rtl/frontend/bsl_axi_port.sv
rtl/frontend/bsl_qos_arb.sv
rtl/frontend/bsl_queue_decode.sv
rtl/frontend/bsl_cmd_queue.sv
rtl/backend/bsl_timing_load.sv
rtl/backend/bsl_timing_counter.sv
rtl/backend/bsl_timing_faw.sv
rtl/backend/bsl_timing_bank.sv
rtl/backend/bsl_timing_rank.sv
rtl/backend/bsl_timing_channel.sv
rtl/backend/bsl_timing.sv
rtl/backend/bsl_sched_pkg.sv
rtl/backend/bsl_sched_cand.sv
rtl/backend/bsl_sched_pick.sv
rtl/backend/bsl_sched_entry.sv
rtl/backend/bsl_sched_bank.sv
rtl/backend/bsl_sched_land.sv
rtl/backend/bsl_sched.sv
rtl/backend/bsl_dp_wdb.sv
rtl/backend/bsl_dp_wr_align.sv
rtl/backend/bsl_dp_fwd.sv
rtl/backend/bsl_dp_tracker.sv
rtl/backend/bsl_dp_rd_capture.sv
rtl/backend/bsl_datapath.sv
rtl/maint/bsl_refresh_rank.sv
rtl/maint/bsl_refresh.sv
rtl/maint/bsl_power_pkg.sv
rtl/maint/bsl_power.sv
rtl/maint/bsl_freq_pkg.sv
rtl/maint/bsl_freq.sv
rtl/maint/bsl_init_pkg.sv
rtl/maint/bsl_init_window.sv
rtl/maint/bsl_init.sv
rtl/top/bsl_channel.sv
rtl/top/bsl_top.sv
