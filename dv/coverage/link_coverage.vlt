`verilator_config

// The link benches and their models are not scored.
coverage_off -file "*dv/link/*"
