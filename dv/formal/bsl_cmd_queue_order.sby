[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL bsl_axi_pkg.sv bsl_pkg.sv bsl_queue_decode.sv bsl_cmd_queue.sv bsl_queue_rules_formal.sv bsl_cmd_queue_order_formal.sv --top bsl_cmd_queue_order_formal
prep -top bsl_cmd_queue_order_formal

[files]
rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/frontend/bsl_queue_decode.sv
rtl/frontend/bsl_cmd_queue.sv
dv/formal/bsl_queue_rules_formal.sv
dv/formal/bsl_cmd_queue_order_formal.sv
