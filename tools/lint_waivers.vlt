`verilator_config
// Lint waivers, each with its reason

// Struct fields that a unit does not use arrive whole through typed ports,
// so the unused-bits warning would fire on every partial use
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*Bits of * are not used*"

// The smallest encodable timing value is part of the register contract and
// is read by the testbenches, not by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bsl_pkg.sv" -match "*T_MIN*"

// Counters and load tables are one module for every field, and only the
// burst-dependent fields read the burst length
lint_off -rule UNUSEDSIGNAL -file "*rtl/backend/bsl_timing_counter.sv" -match "*'i_bl32'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/backend/bsl_timing_load.sv" -match "*'i_bl32'*"

// A new four-activate window entry is never the oldest, so the legality of
// its load value is not used
lint_off -rule UNUSEDSIGNAL -file "*rtl/backend/bsl_timing_rank.sv" -match "*'faw_value_legal'*"

// In the large build the first linter inlines the channel and then reports
// names of the channel's submodules as hiding the channel's own, although
// a function argument or loop index of a submodule is never in its scope
lint_off -rule VARHIDDEN -file "*rtl/backend/bsl_timing.sv" -match "*'legal'*"
lint_off -rule VARHIDDEN -file "*rtl/backend/bsl_sched_cand.sv" -match "*'unnamedblk*.r'*"
lint_off -rule VARHIDDEN -file "*rtl/frontend/bsl_qos_arb.sv" -match "*'unnamedblk*.p'*"
