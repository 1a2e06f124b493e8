rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/maint/bsl_refresh_rank.sv
rtl/maint/bsl_refresh.sv
dv/unit/refresh/tb_refresh_carry.sv
