`verilator_config

// Coverage exclusions of the test builds, each with its reason. Cover points of the test plan
// are counted wherever they stand; these lines only take files out of line and branch counts.

// Bound checkers and their bind lists hold assertions and cover points, not design logic
coverage_off -file "*_checker.sv"
coverage_off -file "*/psc_decode_bind.sv"

// Testbenches, bus and front-end models and RAM macro models are not shipped RTL
coverage_off -file "*dv/*"
