`verilator_config

// Lint waivers, each with its reason

// Packages hold the constants of every unit, so a unit linted alone leaves most of them unused.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The reset synchronizer's last stage is the asynchronous reset of every other flop; it is flopped
// as data inside the synchronizer by design.
lint_off -rule SYNCASYNCNET -file "*psc_reset_sync.sv"
