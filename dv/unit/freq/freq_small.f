rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/maint/bsl_freq_pkg.sv
rtl/maint/bsl_freq.sv
dv/models/bsl_clkgen_model.sv
dv/unit/freq/tb_freq_channel.sv
dv/unit/freq/tb_freq_phy.sv
dv/unit/freq/tb_freq.sv
-GNUM_CHANNELS=1
-GNUM_RANKS=1
dv/cover/bsl_freq_cover.sv
