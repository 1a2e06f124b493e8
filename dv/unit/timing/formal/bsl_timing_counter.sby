[options]
mode bmc
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS bsl_axi_pkg.sv bsl_pkg.sv bsl_timing_load.sv bsl_timing_counter.sv bsl_timing_counter_formal.sv --top bsl_timing_counter_formal
prep -top bsl_timing_counter_formal

[files]
rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/backend/bsl_timing_load.sv
rtl/backend/bsl_timing_counter.sv
dv/unit/timing/formal/bsl_timing_counter_formal.sv
