[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 50

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL bsl_axi_pkg.sv bsl_pkg.sv bsl_cfg_pkg.sv bsl_freq_pkg.sv bsl_freq.sv bsl_freq_stretch_formal.sv --top bsl_freq_stretch_formal
prep -top bsl_freq_stretch_formal

[files]
rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/maint/bsl_freq_pkg.sv
rtl/maint/bsl_freq.sv
dv/formal/bsl_freq_stretch_formal.sv
