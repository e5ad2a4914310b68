# Window store unit tests

STORE_TB_FILES := rtl/psc_win_store.f dv/tb/psc_tb_store_pkg.sv dv/tb/tb_win_store.sv

# Directed cases in one run
TESTS += store_directed
store_directed_TOP := tb_win_store
store_directed_FILES := $(STORE_TB_FILES)
store_directed_ARGS := +test=code,init,scrub_cancel,scrub_timer,priority
store_directed_SEEDS := 1

# Random traffic, faults and resets
TESTS += store_random
store_random_TOP := tb_win_store
store_random_FILES := $(STORE_TB_FILES)
store_random_ARGS := +test=traffic,faults,reset
store_random_SEEDS := 1 2

# Seam store: claims, SECDED, crossings, scrubbing and seam reads of tile rows
TESTS += store_seam
store_seam_TOP := tb_win_store
store_seam_FILES := $(STORE_TB_FILES)
store_seam_ARGS := +test=seam_code,seam_xor,seam_scrub,seam_rows
store_seam_SEEDS := 1 2

.PHONY: test-store test-sim-store test-verilator-store
test-sim-store: test-sim-store_directed test-sim-store_random test-sim-store_seam
test-verilator-store: test-verilator-store_directed test-verilator-store_random \
  test-verilator-store_seam
test-store: test-sim-store test-verilator-store
