// Window store: package and wrappers, bank, store, checker
-F psc_common.f
psc_store_bank.sv
psc_win_store.sv
psc_win_store_checker.sv
