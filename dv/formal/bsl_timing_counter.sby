[tasks]
burst
plain

[options]
mode prove

[engines]
abc pdr

[script]
burst: read_slang -DSYNTHESIS -DFORMAL -G BURST=1 bsl_axi_pkg.sv bsl_pkg.sv bsl_timing_load.sv bsl_timing_counter.sv bsl_timing_counter_formal.sv --top bsl_timing_counter_formal
plain: read_slang -DSYNTHESIS -DFORMAL -G BURST=0 bsl_axi_pkg.sv bsl_pkg.sv bsl_timing_load.sv bsl_timing_counter.sv bsl_timing_counter_formal.sv --top bsl_timing_counter_formal
prep -top bsl_timing_counter_formal

[files]
rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/backend/bsl_timing_load.sv
rtl/backend/bsl_timing_counter.sv
dv/formal/bsl_timing_counter_formal.sv
