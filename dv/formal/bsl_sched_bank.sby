[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL bsl_axi_pkg.sv bsl_pkg.sv bsl_queue_decode.sv bsl_cmd_queue.sv bsl_sched_pkg.sv bsl_sched_cand.sv bsl_sched_pick.sv bsl_sched_entry.sv bsl_sched_bank.sv bsl_sched_land.sv bsl_sched.sv bsl_sched_bank_formal.sv --top bsl_sched_bank_formal
prep -top bsl_sched_bank_formal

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
dv/formal/bsl_sched_bank_formal.sv
