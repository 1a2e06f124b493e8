[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 55
reach: vcd_sim on

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL bsl_axi_pkg.sv bsl_pkg.sv bsl_cfg_pkg.sv bsl_freq_pkg.sv bsl_freq.sv bsl_init_pkg.sv bsl_init_window.sv bsl_init.sv bsl_freq_stretch_formal.sv --top bsl_freq_stretch_formal
reach: read_slang -DSYNTHESIS -DFORMAL -DREACH bsl_axi_pkg.sv bsl_pkg.sv bsl_cfg_pkg.sv bsl_freq_pkg.sv bsl_freq.sv bsl_init_pkg.sv bsl_init_window.sv bsl_init.sv bsl_freq_stretch_formal.sv --top bsl_freq_stretch_formal
prep -top bsl_freq_stretch_formal

[files]
rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/maint/bsl_freq_pkg.sv
rtl/maint/bsl_freq.sv
rtl/maint/bsl_init_pkg.sv
rtl/maint/bsl_init_window.sv
rtl/maint/bsl_init.sv
dv/formal/bsl_freq_stretch_formal.sv
