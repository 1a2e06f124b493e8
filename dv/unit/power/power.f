rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/maint/bsl_power_pkg.sv
rtl/maint/bsl_power.sv
dv/unit/power/tb_power.sv
dv/unit/power/tb_power_one_rank.sv
dv/cover/bsl_power_cover.sv
