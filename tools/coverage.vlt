`verilator_config
// Count the RTL only, and keep the testbenches and models uninstrumented
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
