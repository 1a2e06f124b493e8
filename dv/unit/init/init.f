rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/maint/bsl_init_pkg.sv
rtl/maint/bsl_init_window.sv
rtl/maint/bsl_init.sv
dv/unit/init/tb_init.sv
