# Test registry

# A test is a name in TESTS and these variables:
#   NAME_TOP     testbench top module
#   NAME_FILES   sources and file lists (.f, read relative to their own folder), in compile order
#   NAME_ARGS    plusargs of every run
#   NAME_SEEDS   seeds of 1 and above, one run each in both simulators (default 1); a run gets
#                its seed as the simulator's seed and as +seed=N
#   NAME_PARAMS  parameters of the testbench top as NAME=VALUE
#   NAME_DEPS    files that the runs read, such as vectors made by a rule of this file
#   NAME_SIM_FLAGS  further options of the simulator (not of Verilator), such as a random start state
#   NAME_VL_BUILD   another test whose Verilator build this test runs; it must have the same top,
#                files and parameters. Without it a test runs the build of the first test of the
#                same top, files and parameters.
# A run passes when it exits 0 within the time limit and prints a line "PASS: N checks" with N above 0.
# Failed assertions and $error end a run with a nonzero exit in both simulators.

# SECDED encoder and decoder against a reference code
TESTS += secded
secded_TOP := tb_secded
secded_FILES := rtl/psc_common.f dv/tb/tb_secded.sv
secded_SEEDS := 1 2

include dv/tests/decoder_tests.mk

# Frame unit park queue against a reference queue, across the wrap of the round counter
TESTS += frame_park
frame_park_TOP := tb_frame_park
frame_park_FILES := rtl/psc_common.f rtl/psc_frame_pkg.sv rtl/psc_reg_fifo_core.sv \
  rtl/psc_frame_park.sv dv/tb/tb_frame_park.sv
frame_park_SEEDS := 1 2

# Adjacency generator against edges derived from the stabilizer supports
TESTS += adj_gen
adj_gen_TOP := tb_adj_gen
adj_gen_FILES := rtl/psc_common.f rtl/psc_adj_gen.sv dv/tb/tb_adj_gen.sv
adj_gen_SEEDS := 1 2
include dv/tests/cmd_tests.mk
include dv/tests/csr_tests.mk
include dv/tests/store_tests.mk
include dv/tests/ram_tests.mk
include dv/tests/link_tests.mk
include dv/tests/top_tests.mk
include dv/tests/regs_tests.mk

# Simulators of each test in the CI gate; `make test-all` runs every test in both. Top-level
# tests run in Verilator, which runs the ten-decoder design several times faster than the
# simulator once built, and whose runs give the coverage. The simulator runs the unit tests,
# these top-level tests, and the tests that the mutants run against.
CI_SIM_TOP := top_smoke top_random_init
CI_VERILATOR_ONLY := $(filter-out $(CI_SIM_TOP),$(filter top_%,$(TESTS)))
CI_SIM_ONLY :=
