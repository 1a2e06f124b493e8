rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/frontend/bsl_qos_arb.sv
dv/unit/qos_arb/tb_qos_arb.sv
