rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/frontend/bsl_queue_decode.sv
rtl/frontend/bsl_cmd_queue.sv
dv/unit/cmd_queue/tb_cmd_queue.sv
dv/cover/bsl_queue_cover.sv
