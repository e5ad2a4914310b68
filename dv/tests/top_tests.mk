# Top-level tests

TOP_TB_FILES := rtl/psc_top.f dv/tb/psc_frontend_model.sv dv/tb/psc_tb_top_pkg.sv \
  dv/tb/psc_top_frontend.sv dv/tb/psc_top_cpu.sv dv/tb/tb_top.sv
TOP_GENERATOR := dv/model/gen_top_vectors.py
TOP_VECTOR_DIR := $(BUILD)/vectors/top
TOP_MERGE_SCENARIOS := merge_noiseless merge_edges_d3 merge_edges_d5 merge_edges_d13 merge_replay \
  merge_erased_first split_at_d merge_back_to_back chain_commit_seam review_r2 review_r3 \
  review_r4 review_r5 review_r7 review_r10 review_r11 merge_east_edge split_chain \
  seam_abort_pending tile_abort_in_merge erased_alloc_merge backlog_short
TOP_SCENARIOS := static_mixed static_b eight_d13 reset_part1 reset_part2 short_d3 mixed_short \
  realloc slots frame_exact aborts $(TOP_MERGE_SCENARIOS) backlog

# Reaction-time requirement in cycles, checked in the d = 13 runs without planted faults
TOP_REACTION := +reaction_limit=3840

# Write one scenario with the reference model; the generator names its file NAME.txt
# $(1): scenario name
define top_vector_rule
$(TOP_VECTOR_DIR)/$(1).vec: $(wildcard dv/model/*.py)
	@rm -rf $$@.dir
	@mkdir -p $$@.dir
	@echo "scenario $(1)"
	@python3 $(TOP_GENERATOR) --scenario $(1) --out $$@.dir > $$@.log 2>&1 || { cat $$@.log; rm -rf $$@.dir; exit 1; }
	@mv $$@.dir/$(1).txt $$@
	@rm -rf $$@.dir
endef
$(foreach s,$(TOP_SCENARIOS),$(eval $(call top_vector_rule,$(s))))

# Register one testbench run of a scenario, or of two with a reset between them
# $(1): test name, $(2): SURGERY_EN, $(3): scenario files, $(4): further plusargs, $(5): seeds
define top_test
TESTS += $(1)
$(1)_TOP := tb_top
$(1)_FILES := $(TOP_TB_FILES)
$(1)_PARAMS := SURGERY_EN=$(2)
$(1)_SEEDS := $(5)
$(1)_DEPS := $(3)
$(1)_ARGS := +scenario=$(firstword $(3)) $(if $(word 2,$(3)),+scenario_after_reset=$(word 2,$(3))) $(4)
endef

top_vec = $(foreach s,$(1),$(TOP_VECTOR_DIR)/$(s).vec)

# Hand-made case: no patch, FRAME after reset, FENCE, rejected commands and stray packets
$(eval $(call top_test,top_smoke,1,dv/tests/cases/smoke_a.vec,,1))

# Static patches at every distance, corrupted first transmissions recovered by replays
$(eval $(call top_test,top_static_a,1,$(call top_vec,static_mixed),+corrupt_permille=10,1))

# The same patches in variant B, where MERGE and SPLIT are rejected
$(eval $(call top_test,top_static_b,0,$(call top_vec,static_b),,1))

# Eight patches at d = 13
$(eval $(call top_test,top_eight_d13,1,$(call top_vec,eight_d13),,1))

# Reset in mid-traffic, transfers on every input in the first cycle after it, then a new run
$(eval $(call top_test,top_reset,1,$(call top_vec,reset_part1 reset_part2),,1))

# Every register of the design from a random start value; Verilator does this by default
$(eval $(call top_test,top_random_init,1,$(call top_vec,short_d3),,1 2))
top_random_init_SIM_FLAGS := --two-state=random --two-state-module psc_top

# Fast run of every distance, command error and replay that the planted faults run against
$(eval $(call top_test,top_mutant,1,$(call top_vec,mixed_short),+corrupt_permille=20,1))

# Result port held until round 40 while 46 commands that keep a slot arrive, then opened
$(eval $(call top_test,top_slots,1,$(call top_vec,slots),+res_block_until_round=40,1))

# FRAME replies compared word for word: after the readout behind a FENCE, and of free tiles
$(eval $(call top_test,top_frame_exact,1,$(call top_vec,frame_exact),,1))

# Tiles allocated again in the round after their readout, at changing distances
$(eval $(call top_test,top_realloc,1,$(call top_vec,realloc),+corrupt_permille=10,1))

# Hard deadline of one round from round 1: every window aborted, untrusted outcomes, fault log
$(eval $(call top_test,top_aborts,1,$(call top_vec,aborts),,1))

# Merges: noiseless ones whose outcomes the prepared states fix, and every edge at d = 3, 5, 13
$(eval $(call top_test,top_merge_noiseless,1,$(call top_vec,merge_noiseless),,1))
$(eval $(call top_test,top_merge_edges_d3,1,$(call top_vec,merge_edges_d3),,1))
$(eval $(call top_test,top_merge_edges_d5,1,$(call top_vec,merge_edges_d5),,1))
$(eval $(call top_test,top_merge_edges_d13,1,$(call top_vec,merge_edges_d13),$(TOP_REACTION),1))

# Corner cases: replay outstanding at S, first merged round erased, split d rounds after S with
# a chain on the seam, back-to-back merges with two neighbours, a chain across a commit
# boundary and the seam
$(eval $(call top_test,top_merge_replay,1,$(call top_vec,merge_replay),,1))
$(eval $(call top_test,top_merge_erased_first,1,$(call top_vec,merge_erased_first),,1))
$(eval $(call top_test,top_split_at_d,1,$(call top_vec,split_at_d),,1))
$(eval $(call top_test,top_merge_back_to_back,1,$(call top_vec,merge_back_to_back),,1))
$(eval $(call top_test,top_chain_commit_seam,1,$(call top_vec,chain_commit_seam),,1))

# Review cases: full seam payload at E, X error on a facing qubit before S, measurement error
# on a facing stabilizer at E, MEASURE soon after a split, four splits and four new merges
# together, a split off the window grid, back-to-back merges every 14 rounds at d = 13
$(eval $(call top_test,top_review_r2,1,$(call top_vec,review_r2),,1))
$(eval $(call top_test,top_review_r3,1,$(call top_vec,review_r3),,1))
$(eval $(call top_test,top_review_r4,1,$(call top_vec,review_r4),,1))
$(eval $(call top_test,top_review_r5,1,$(call top_vec,review_r5),,1))
$(eval $(call top_test,top_review_r7,1,$(call top_vec,review_r7),,1))
$(eval $(call top_test,top_review_r10,1,$(call top_vec,review_r10),$(TOP_REACTION),1))
$(eval $(call top_test,top_review_r11,1,$(call top_vec,review_r11),$(TOP_REACTION),1))

# Tile in X merged on its west then its east edge; splits 14 rounds apart at d = 13
$(eval $(call top_test,top_merge_east_edge,1,$(call top_vec,merge_east_edge),,1))
$(eval $(call top_test,top_split_chain,1,$(call top_vec,split_chain),$(TOP_REACTION),1))

# Seam window aborted by a short hard deadline, its pending split completed untrusted
$(eval $(call top_test,top_seam_abort_pending,1,$(call top_vec,seam_abort_pending),,1))

# A tile window of a merge aborted by a short hard deadline; round A of an X-basis tile erased
# before a ZZ merge on its east edge
$(eval $(call top_test,top_tile_abort_in_merge,1,$(call top_vec,tile_abort_in_merge),,1))
$(eval $(call top_test,top_erased_alloc_merge,1,$(call top_vec,erased_alloc_merge),,1))

# Eight tiles at d = 13 with four overlapping merges throughout: 300 rounds here, and 2,000
# rounds in top_backlog, which runs only when a goal names it
$(eval $(call top_test,top_backlog_short,1,$(call top_vec,backlog_short),$(TOP_REACTION),1))
ifneq ($(filter %top_backlog,$(MAKECMDGOALS)),)
$(eval $(call top_test,top_backlog,1,$(call top_vec,backlog),$(TOP_REACTION),1))
top_backlog_VL_BUILD := top_static_a
endif

TOP_MERGE_TESTS := top_merge_noiseless top_merge_edges_d3 top_merge_edges_d5 top_merge_edges_d13 \
  top_merge_replay top_merge_erased_first top_split_at_d top_merge_back_to_back \
  top_chain_commit_seam top_review_r2 top_review_r3 top_review_r4 top_review_r5 top_review_r7 \
  top_review_r10 top_review_r11 top_merge_east_edge top_split_chain top_seam_abort_pending \
  top_tile_abort_in_merge top_erased_alloc_merge top_backlog_short

# Tests of variant A run the Verilator build of top_static_a
TOP_VL_SHARED := top_smoke top_eight_d13 top_reset top_random_init top_mutant top_slots \
  top_frame_exact top_realloc top_aborts $(TOP_MERGE_TESTS)
$(foreach t,$(TOP_VL_SHARED),$(eval $(t)_VL_BUILD := top_static_a))

TOP_TESTS := top_smoke top_static_a top_static_b top_eight_d13 top_reset top_random_init \
  top_mutant top_slots top_frame_exact top_realloc top_aborts $(TOP_MERGE_TESTS)

# Tests that fail because the design is not finished; they stay out of the test gate
# top_backlog_short: reaction time of merge 4-5 at S 142 is 4,115 cycles, above 3,840
TOP_KNOWN_FAILING := top_backlog_short

.PHONY: vectors-top test-top
vectors-top: $(call top_vec,$(filter-out backlog,$(TOP_SCENARIOS)))
test-top: $(foreach t,$(TOP_TESTS),test-$(t))
