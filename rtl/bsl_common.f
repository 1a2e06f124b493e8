rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/common/bsl_sync.sv
rtl/common/bsl_ram_1r1w.sv
rtl/common/bsl_reftime.sv
rtl/regs/bsl_regs.sv
rtl/frontend/bsl_axi_port.sv
rtl/frontend/bsl_qos_arb.sv
rtl/frontend/bsl_cmd_queue.sv
rtl/backend/bsl_timing.sv
rtl/backend/bsl_sched.sv
rtl/backend/bsl_datapath.sv
rtl/top/bsl_channel.sv
rtl/top/bsl_top.sv
