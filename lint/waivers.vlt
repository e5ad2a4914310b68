`verilator_config

// Lint waivers, each with its reason

// Packages hold the constants of every unit, so a unit linted alone leaves most of them unused.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
