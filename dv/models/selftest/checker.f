rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
-f dv/models/models.f
dv/models/selftest/bsl_models_checker_tb.sv
