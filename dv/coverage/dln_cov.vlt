// Coverage instrumentation scope
`verilator_config

// Measure lines and branches in the RTL only, keep the testbench's cover points
coverage_off -file "dv/*"
