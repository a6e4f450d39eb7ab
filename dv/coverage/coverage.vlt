`verilator_config

// Only the design is measured. Checkers, cover modules and testbenches get no line points,
// which also keeps the instrumented builds small. Cover properties keep their counters.
coverage_off -file "*rtl/*/chk/*"
coverage_off -file "*dv/*"
