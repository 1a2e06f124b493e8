[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL bsl_axi_pkg.sv bsl_pkg.sv bsl_queue_decode.sv bsl_cmd_queue.sv bsl_sched_pkg.sv bsl_sched_cand.sv bsl_sched_pick.sv bsl_sched_entry.sv bsl_sched_bank.sv bsl_sched_land.sv bsl_sched.sv bsl_queue_rules_formal.sv bsl_pick_rules_formal.sv bsl_sched_harness_formal.sv bsl_cmd_queue_order_formal.sv --top bsl_cmd_queue_order_formal
prep -top bsl_cmd_queue_order_formal

[files]
rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/frontend/bsl_queue_decode.sv
rtl/frontend/bsl_cmd_queue.sv
rtl/backend/bsl_sched_pkg.sv
rtl/backend/bsl_sched_cand.sv
rtl/backend/bsl_sched_pick.sv
rtl/backend/bsl_sched_entry.sv
rtl/backend/bsl_sched_bank.sv
rtl/backend/bsl_sched_land.sv
rtl/backend/bsl_sched.sv
dv/formal/bsl_queue_rules_formal.sv
dv/formal/bsl_pick_rules_formal.sv
dv/formal/bsl_sched_harness_formal.sv
dv/formal/bsl_cmd_queue_order_formal.sv
