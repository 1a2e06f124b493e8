`verilator_config
// Lint waivers, each with its reason

// Struct fields that a unit does not use arrive whole through typed ports,
// so the unused-bits warning would fire on every partial use
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*Bits of signal are not used*"

// The smallest encodable timing value is part of the register contract and
// is read by the testbenches, not by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bsl_pkg.sv" -match "*T_MIN*"
