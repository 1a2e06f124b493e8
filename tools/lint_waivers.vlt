`verilator_config
// Lint waivers, each with its reason

// Struct fields that a unit does not use arrive whole through typed ports,
// so the unused-bits warning would fire on every partial use
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*Bits of signal are not used*"
