# Register set tests at the top level

REGS_TB_FILES := rtl/psc_top.f dv/tb/psc_frontend_model.sv dv/tb/psc_tb_top_pkg.sv \
  $(CSR_REGS_PKG) dv/tb/psc_tb_csr_pkg.sv dv/tb/psc_top_frontend.sv dv/tb/psc_top_cpu.sv \
  dv/tb/psc_tb_upset.sv dv/tb/psc_top_cover.sv dv/tb/psc_tb_top_harness.sv dv/tb/tb_top_regs.sv

# Register one run of a part of the register testbench
# $(1): test name, $(2): SURGERY_EN, $(3): part, $(4): scenario file, $(5): seeds
define regs_test
TESTS += $(1)
$(1)_TOP := tb_top_regs
$(1)_FILES := $(REGS_TB_FILES)
$(1)_PARAMS := SURGERY_EN=$(2)
$(1)_SEEDS := $(5)
$(1)_DEPS := $(4) $(CSR_REGS_PKG)
$(1)_ARGS := +part=$(3) +scenario=$(4)
endef

# Port of an idle block: access in cycle 1, reset values, access types, strobes on every RW
# register, unmapped words, read and write at one edge, backpressure, random back-to-back access
$(eval $(call regs_test,top_regs_port_a,1,port,dv/tests/cases/regs_idle_a.vec,1 2))
$(eval $(call regs_test,top_regs_port_b,0,port,dv/tests/cases/regs_idle_b.vec,1))

# START in the sweep, ROUND_PERIOD changed while the timer runs, CMD_LEAD and AHEAD_ROUNDS
# against PAST_ROUND, a CMD_LEAD write at the edge of a command, stray and bad-CRC packets,
# COUNTER_CLEAR before, at and after the edge of a counted event
$(eval $(call regs_test,top_regs_timer_a,1,timer,dv/tests/cases/regs_idle_a.vec,1 2))
$(eval $(call regs_test,top_regs_timer_b,0,timer,dv/tests/cases/regs_idle_b.vec,1))

# Four dropped rounds with LINK_TIMING changed in the run, stray, bad-CRC, duplicate and late
# packets, a SOFT_DEADLINE pulse, every counter after the run
$(eval $(call regs_test,top_regs_traffic_a,1,traffic,$(call top_vec,missing_erased_a),1 2))
$(eval $(call regs_test,top_regs_traffic_b,0,traffic,$(call top_vec,missing_erased_b),1 2))

# Fault log: 26 aborted windows with pops while the log is full, overflow and its W1C (A);
# one window aborted by a HARD_DEADLINE of one round written while traffic runs (B)
$(eval $(call regs_test,top_regs_faults_a,1,faults,$(call top_vec,aborts),1))
$(eval $(call regs_test,top_regs_faults_b,0,faults,$(call top_vec,hard_abort_b),1))

# Readout round erased: FAULT_READOUT_ERASED with its tile and round, frame left trusted
$(eval $(call regs_test,top_regs_readout_a,1,faults,$(call top_vec,readout_erased_a),1))
$(eval $(call regs_test,top_regs_readout_b,0,faults,$(call top_vec,readout_erased_b),1))

# Four merges at once on all eight tiles, ZZ split at E and XX from E + 1: no fault record, no
# window abort and no untrusted tile, with every result and commit record against the model
$(eval $(call regs_test,top_regs_merges_a,1,faults,$(call top_vec,review_r7),1))

# A parked window end, whose tile's first six rounds are never sent and whose window is aborted,
# and tiles allocated again in the round after their readout: the fault log and UNTRUSTED hold
# exactly what the scenario gives
$(eval $(call regs_test,top_regs_park_a,1,faults,$(call top_vec,park_end),1))
$(eval $(call regs_test,top_regs_realloc_a,1,faults,$(call top_vec,realloc),1))

# Variant B with all eight tiles at d = 3 to 7 and one erased round on each of tiles 4 to 7: no
# fault record, no window abort and no untrusted tile
$(eval $(call regs_test,top_regs_eight_b,0,faults,$(call top_vec,eight_static_b),1))

# Tests of one variant run one Verilator build
$(foreach t,top_regs_port_a top_regs_timer_a top_regs_traffic_a top_regs_faults_a top_regs_readout_a top_regs_merges_a top_regs_park_a top_regs_realloc_a,$(eval $(t)_VL_BUILD := top_regs_port_a))
$(foreach t,top_regs_port_b top_regs_timer_b top_regs_traffic_b top_regs_faults_b top_regs_readout_b top_regs_eight_b,$(eval $(t)_VL_BUILD := top_regs_port_b))
$(foreach t,top_regs_port_a top_regs_port_b,$(BUILD)/test/verilator/$(t)/sim): $(CSR_REGS_PKG)

REGS_TESTS := top_regs_port_a top_regs_port_b top_regs_timer_a top_regs_timer_b \
  top_regs_traffic_a top_regs_traffic_b top_regs_faults_a top_regs_faults_b top_regs_readout_a \
  top_regs_readout_b top_regs_merges_a top_regs_eight_b top_regs_park_a top_regs_realloc_a

.PHONY: test-regs
test-regs: $(foreach t,$(REGS_TESTS),test-$(t))
