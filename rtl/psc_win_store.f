// Window store: package and wrappers, bank, seam store, store, checkers
-F psc_common.f
psc_store_bank.sv
psc_seam_store.sv
psc_win_store.sv
psc_win_store_checker.sv
psc_seam_store_checker.sv
