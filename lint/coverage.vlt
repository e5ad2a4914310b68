`verilator_config

// Coverage exclusions of the test builds, each with its reason. Cover points of the test plan
// are counted wherever they stand; these lines only take files, or line ranges of them, out of
// line and branch counts.

// Bound checkers and their bind lists hold assertions and cover points, not design logic
coverage_off -file "*_checker.sv"
coverage_off -file "*/psc_decode_bind.sv"

// Testbenches, bus and front-end models and RAM macro models are not shipped RTL
coverage_off -file "*dv/*"

// Functions that build constant tables run at elaboration only, never in simulation: the CRC-32
// tables and the neighbour and slot tables of the command checker. The line ranges hold these
// functions alone and must follow them when the files change.
coverage_off -file "*/psc_crc32.sv" -lines 27-67
coverage_off -file "*/psc_cmd_check.sv" -lines 60-108

// Bench access to the RAM model (flip_bit, peek, poke) lies outside synthesis, and only
// testbenches call it
coverage_off -file "*/psc_ram_sp.sv" -lines 89-100
