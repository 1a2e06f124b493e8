rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/frontend/bsl_queue_decode.sv
rtl/frontend/bsl_cmd_queue.sv
rtl/backend/bsl_timing_load.sv
rtl/backend/bsl_timing_counter.sv
rtl/backend/bsl_sched_pkg.sv
rtl/backend/bsl_sched_cand.sv
rtl/backend/bsl_sched_pick.sv
rtl/backend/bsl_sched_entry.sv
rtl/backend/bsl_sched_bank.sv
rtl/backend/bsl_sched_land.sv
rtl/backend/bsl_sched.sv
rtl/maint/bsl_freq_pkg.sv
rtl/maint/bsl_freq.sv
rtl/maint/bsl_init_pkg.sv
rtl/maint/bsl_init_window.sv
rtl/maint/bsl_init.sv
dv/formal/bsl_queue_rules_formal.sv
dv/formal/bsl_pick_rules_formal.sv
dv/formal/bsl_sched_harness_formal.sv
dv/formal/bsl_timing_counter_formal.sv
dv/formal/bsl_freq_stretch_formal.sv
dv/formal/bsl_sched_bank_formal.sv
dv/formal/bsl_cmd_queue_order_formal.sv
dv/formal/bsl_sched_bind.sv
dv/formal/bsl_formal_tb.sv
