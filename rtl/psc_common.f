// Package and wrappers
psc_pkg.sv
psc_secded_pkg.sv
psc_ram_sp.sv
psc_reset_sync.sv
psc_secded_enc.sv
psc_secded_dec.sv
