`verilator_config

// Only the design and the cover points are scored, and instrumenting the
// testbench classes makes the build several times longer.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/formal/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*rtl/models/*"
