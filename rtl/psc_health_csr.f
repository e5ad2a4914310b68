// Health and CSR unit: package, counters, fault log, unit, checker
psc_pkg.sv
psc_csr_counters.sv
psc_fault_log.sv
psc_health_csr.sv
psc_health_csr_checker.sv
