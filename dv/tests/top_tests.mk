# Top-level tests

TOP_TB_FILES := rtl/psc_top.f dv/tb/psc_frontend_model.sv dv/tb/psc_tb_top_pkg.sv \
  dv/tb/psc_top_frontend.sv dv/tb/psc_top_cpu.sv dv/tb/psc_tb_upset.sv dv/tb/psc_top_cover.sv \
  dv/tb/psc_tb_top_harness.sv dv/tb/tb_top.sv
TOP_GENERATOR := dv/model/gen_top_vectors.py
TOP_VECTOR_DIR := $(BUILD)/vectors/top
TOP_MERGE_SCENARIOS := merge_noiseless merge_edges_d3 merge_edges_d5 merge_edges_d13 merge_replay \
  merge_erased_first split_at_d merge_back_to_back chain_commit_seam review_r2 review_r3 \
  review_r4 review_r5 review_r7 review_r10 review_r11 merge_east_edge split_chain \
  seam_abort_pending tile_abort_in_merge erased_alloc_merge backlog_short merge_no_split \
  seam_late_owner seam_tie_d3
TOP_RECOVERY_SCENARIOS := $(foreach v,a b,replay_erased_$(v) missing_erased_$(v) herald_$(v) \
  readout_erased_$(v) soft_late_$(v) hard_abort_$(v) upset_base_$(v) raw_double_$(v) \
  detector_double_$(v) node_double_$(v) recovery_short_$(v)) upset_merge seam_double split_erased \
  restart_split restart_peel
TOP_ALLOC_ERASED_SCENARIOS := alloc_erased_a alloc_erased_b alloc_erased_long alloc_erased_merge
TOP_LIVE_CHANGE_SCENARIOS := live_change_drop live_change_corrupt
TOP_BLOCKER_SCENARIOS := wait_others late_unstarted seam_soft rebuild_header rebuild_before \
  seam_rebuild rebuild_readout rebuild_pair rebuild_pair_readout seam_pair seam_pair_owner \
  rebuild_alloc_pair rebuild_alloc_erased
TOP_QUEUE_SCENARIOS := replay_full_a queue_double_a restart_all_a restart_all_b eight_static_b \
  rebuild_lanes_a rebuild_lanes_b
TOP_FRAME_SCENARIOS := split_erased_pair later_split_lost kept_range_tail \
  park_backlog park_ring_abort
TOP_SCENARIOS := static_mixed static_b eight_d13 reset_part1 reset_part2 short_d3 mixed_short \
  realloc slots frame_exact alloc_behind_wait park_end aborts $(TOP_MERGE_SCENARIOS) backlog $(TOP_RECOVERY_SCENARIOS) \
  $(TOP_ALLOC_ERASED_SCENARIOS) $(TOP_LIVE_CHANGE_SCENARIOS) \
  $(TOP_BLOCKER_SCENARIOS) $(TOP_QUEUE_SCENARIOS) $(TOP_FRAME_SCENARIOS) recovery_a recovery_b

# Concurrent long merges at d = 3
TOP_LONG_MERGE_SCENARIOS := long_merges_three long_merges_four long_merges_noise
TOP_SCENARIOS += $(TOP_LONG_MERGE_SCENARIOS)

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

# Tile 0 runs a whole second patch while its first patch's final window still decodes, so its
# next ALLOC and readout are parked behind it; tile 5's events must not wait for tile 0, and its
# windows must commit into its own patch
$(eval $(call top_test,top_alloc_behind_wait,1,$(call top_vec,alloc_behind_wait),,1))

# The first window of tile 1, whose six rounds are never sent, aborted by a hard deadline of one
# round: its end comes before the allocation event, which waits for the first round that
# arrives, so the frame unit parks it until the allocation takes effect
$(eval $(call top_test,top_park_end,1,$(call top_vec,park_end),,1))

# Merges whose SPLIT is never sent, closed by the next MERGE or MEASURE after E, and the same
# pair at E + 1 rejected with and without a SPLIT before it
$(eval $(call top_test,top_merge_no_split,1,$(call top_vec,merge_no_split),,1))

# Four ZZ merges split in one round with a long seam backlog, and XX merges at E + 1 whose first
# tile window commits before the seam windows end: the merge unit adds the late byproducts and
# closure parities to both sides of the XX merges' frame samples
$(eval $(call top_test,top_seam_late_owner,1,$(call top_vec,seam_late_owner),,1))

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

# A single Z error at d = 3 next to both a seam edge and a boundary edge of the west tile's X
# graph, which the tile window must root at the seam edge because the facing detector is set
$(eval $(call top_test,top_seam_tie_d3,1,$(call top_vec,seam_tie_d3),,1))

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

# Recovery paths, in variant A (1) and B (0); $(1): a or b, $(2): SURGERY_EN
define top_recovery_tests
# A packet replayed after a corrupted first transmission, and two whose replays are all
# corrupted too, erased at the deadline
$$(eval $$(call top_test,top_replay_erased_$(1),$(2),$$(call top_vec,replay_erased_$(1)),,1))

# Four packets never sent nor replayed, two of them in consecutive rounds: erased rounds with
# zero-weight timelike edges
$$(eval $$(call top_test,top_missing_erased_$(1),$(2),$$(call top_vec,missing_erased_$(1)),,1))

# Heralded erasures of data qubits (1 % per qubit and round) and of readouts
$$(eval $$(call top_test,top_herald_$(1),$(2),$$(call top_vec,herald_$(1)),,1))

# Readout round M erased: untrusted outcome of 0 and FAULT_READOUT_ERASED
$$(eval $$(call top_test,top_readout_erased_$(1),$(2),$$(call top_vec,readout_erased_$(1)),,1))

# SOFT_DEADLINE of one round from round 20 to 40: WINDOW_LATE counted, and from round 22 to
# 39 hold is high whenever a window is surely late and low whenever none can be
$$(eval $$(call top_test,top_soft_late_$(1),$(2),$$(call top_vec,soft_late_$(1)),,1))

# One window past a hard deadline of one round: aborted, untrusted, fault log entry, and the
# later windows, outcomes, FRAME and FENCE replies in order
$$(eval $$(call top_test,top_hard_abort_$(1),$(2),$$(call top_vec,hard_abort_$(1)),,1))

# Single-bit upsets. Raw ring: tile 0 round 32 payload word 2, {0, 32, 2} = 514 of the bank
# map, flipped after the link receiver writes it, so the builder's read of the payload is
# next. Detector ring: the header of tile 1 round 32, {1, 32, 0} = 1536, flipped after the
# builder writes it; every window that holds round 32 reads it first. Decoder RAMs: the first
# word written from round 30 on, flipped again after each write until a read sees it. The node
# test also upsets a detector word and a touched-list word.
$$(eval $$(call top_test,top_upset_raw_$(1),$(2),$$(call top_vec,upset_base_$(1)),+upset=bank:0:514:4:15360:write,1))
$$(eval $$(call top_test,top_upset_det_$(1),$(2),$$(call top_vec,upset_base_$(1)),+upset=bank:1:1536:8:15360:write,1))
$$(eval $$(call top_test,top_upset_node_$(1),$(2),$$(call top_vec,upset_base_$(1)),+upset=node:2:0:1:14400:first +upset1=node:5:0:10:19200:first +upset2=defects:3:0:4:14400:first +upset3=touched:4:0:2:19200:first,1))
$$(eval $$(call top_test,top_upset_peel_$(1),$(2),$$(call top_vec,upset_base_$(1)),+upset=peel:2:0:1:14400:first +upset1=peel:5:0:10:19200:first,1))
$$(eval $$(call top_test,top_upset_queue_$(1),$(2),$$(call top_vec,upset_base_$(1)),+upset=queue:2:0:1:14400:first +upset1=parked:5:0:2:19200:first,1))

# Double-bit upsets: raw ring word (round erased, FAULT_LOG_UNCORRECTABLE), detector ring
# header (window restarted after a rebuild, FAULT_RING_UNCORRECTABLE), node table word
# (window decoded again, FAULT_ENGINE_UNCORRECTABLE)
$$(eval $$(call top_test,top_raw_double_$(1),$(2),$$(call top_vec,raw_double_$(1)),,1))
$$(eval $$(call top_test,top_detector_double_$(1),$(2),$$(call top_vec,detector_double_$(1)),,1))
$$(eval $$(call top_test,top_node_double_$(1),$(2),$$(call top_vec,node_double_$(1)),,1))

# Short recovery target: eight d = 13 tiles for 200 rounds, 1 % of packets corrupted and
# single-bit upsets in every RAM kind
$$(eval $$(call top_test,top_recovery_short_$(1),$(2),$$(call top_vec,recovery_short_$(1)),+corrupt_permille=10 +upset_rate=200,1))
endef
$(eval $(call top_recovery_tests,a,1))
$(eval $(call top_recovery_tests,b,0))

# Variant A only, with X errors at the seam and a seam measurement error planted so that
# crossings reach the seam store and the seam decoder has defects. Single-bit upsets in the
# first seam store word that a crossing writes from round S = 30 on, and in the first words
# that seam decoder 0, which takes the merge's one seam window, writes from round 32 on
$(eval $(call top_test,top_upset_seam,1,$(call top_vec,upset_merge),+upset=seam_store:0:0:1:14400:first +upset1=seam_node:0:0:1:15360:first +upset2=seam_peel:0:0:1:15360:first +upset3=seam_queue:0:0:1:15360:first,1))

# Double-bit upset in that seam store word: the seam window is aborted, the merge outcome
# untrusted, FAULT_SEAM_ABORT logged
$(eval $(call top_test,top_seam_double,1,$(call top_vec,seam_double),,1))

# The seam owner's split round E erased
$(eval $(call top_test,top_split_erased,1,$(call top_vec,split_erased),,1))

# Restarts inside the merge of tiles 0 and 1 (S = 20, E = 25) of merge_edges_d5: double-bit
# upsets in the detector row headers of tile 1 round 22, {1, 22, 0} = 1376, and of the seam
# owner tile 0 round E, {1, 25, 0} = 1424, bits 3 and 17, placed after the builder writes
# them; the first tile window that reads each, which holds S and E, restarts after a rebuild.
# Results and commit records as without the upsets
$(eval $(call top_test,top_restart_split,1,$(call top_vec,restart_split),,1))

# A double-bit upset in entry 1 of tile 1's Z-graph peeling queue after its first write from
# round 25 on, with an X error planted on tile 1 in round 22 so that the window that holds S and
# E peels a tree there: that window decodes again
$(eval $(call top_test,top_restart_peel,1,$(call top_vec,restart_peel),,1))

# Erased allocation rounds. Rounds A and A + 1 of tile 1 dropped in both variants, and rounds A
# to A + 3 of tile 2: the allocation event carries the products of the first round that
# arrived. Every round of tile 1 before a merge start dropped: the event goes out erased at S,
# the frame and both outcomes are untrusted and FAULT_ALLOC_ERASED names the tile and A
$(eval $(call top_test,top_alloc_erased_a,1,$(call top_vec,alloc_erased_a),,1))
$(eval $(call top_test,top_alloc_erased_b,0,$(call top_vec,alloc_erased_b),,1))
$(eval $(call top_test,top_alloc_erased_long,1,$(call top_vec,alloc_erased_long),,1))
$(eval $(call top_test,top_alloc_erased_merge,1,$(call top_vec,alloc_erased_merge),,1))
TOP_ALLOC_ERASED_TESTS := top_alloc_erased_a top_alloc_erased_b top_alloc_erased_long \
  top_alloc_erased_merge
$(foreach t,$(filter-out %_b,$(TOP_ALLOC_ERASED_TESTS)),$(eval $(t)_VL_BUILD := top_static_a))
top_alloc_erased_b_VL_BUILD := top_static_b

# Readouts at M and a new patch of the same tile from M + 1: packet M dropped on two tiles, or
# corrupted once and replayed on tile 0 and corrupted in every transmission on tile 1. The new
# patch's packets that arrive before M is built are accepted: no stray or late packet, no
# further erased round
$(eval $(call top_test,top_live_change_drop,1,$(call top_vec,live_change_drop),,1))
$(eval $(call top_test,top_live_change_corrupt,1,$(call top_vec,live_change_corrupt),,1))
TOP_LIVE_CHANGE_TESTS := top_live_change_drop top_live_change_corrupt
$(foreach t,$(TOP_LIVE_CHANGE_TESTS),$(eval $(t)_VL_BUILD := top_static_a))

# The tile 0 chain of top_alloc_behind_wait, with a slower final window of its first patch,
# beside tiles that need the raw-event port while tile 0 runs ahead: two merges whose reaction
# times are checked against the requirement, ALLOCs, a two-round patch and a readout with a new
# patch after it, each window at the default hard deadline of 8 rounds and none aborted
$(eval $(call top_test,top_wait_others,1,$(call top_vec,wait_others),$(TOP_REACTION),1))

# SOFT_DEADLINE of one round from round 20 to 40 and a two-round patch from A = 28 whose packet
# A is dropped: hold is checked high from round 31, when its window turns late, although the
# patch has not started
$(eval $(call top_test,top_late_unstarted,1,$(call top_vec,late_unstarted),,1))

# The merges of top_seam_late_owner with SOFT_DEADLINE of one round while their seam windows
# queue: hold is checked against each seam window's deadline, counted from the later tile
# window that commits its last round
$(eval $(call top_test,top_seam_soft,1,$(call top_vec,seam_soft),,1))

# Rebuild limits: tile 2's window 19..32 restarts for a double-bit upset in the detector row
# header of round 32, and its rebuild meets a lost raw header of round 28 in the window, or a
# lost payload word of round 18 before it. The window is decoded again with the round erased
# or with round 19 as the reference, FAULT_RING_UNCORRECTABLE and FAULT_LOG_UNCORRECTABLE
$(eval $(call top_test,top_rebuild_header,1,$(call top_vec,rebuild_header),,1))
$(eval $(call top_test,top_rebuild_before,1,$(call top_vec,rebuild_before),,1))

# Double-bit upset in the detector row header of tile 1 round S = 30, placed after the tile
# windows that hold it have read it: the seam window meets it, both tiles' rows are rebuilt and
# the seam window is decoded again, with results and records as without the upset
$(eval $(call top_test,top_seam_rebuild,1,$(call top_vec,seam_rebuild),,1))

# The final window of tile 2 restarted for a double-bit upset in a detector row header, and its
# rebuild meets a raw header of the readout round M lost after the first build read it: M is
# erased and its readout event sent again, which replaces the first in the frame unit
$(eval $(call top_test,top_rebuild_readout,1,$(call top_vec,rebuild_readout),,1))

# Both headers of a round lost when the rebuild reads them: the raw and detector row headers of
# tile 2 round 28 upset at round 31.5, so the first decode of window 19..32 restarts on the
# detector header and its rebuild finds both lost, or the detector header of the readout round M
# upset after its write with the raw header of M upset as in top_rebuild_readout. The round is
# erased with the tag of the round before it, and M with READOUT set and the X graph absent;
# results as in top_rebuild_header and top_rebuild_readout, whose seeds these take
$(eval $(call top_test,top_rebuild_pair,1,$(call top_vec,rebuild_pair),,1))
$(eval $(call top_test,top_rebuild_pair_readout,1,$(call top_vec,rebuild_pair_readout),,1))

# The upset of top_seam_rebuild with tile 1's raw header of S upset too: the seam window's
# rebuild of tile 1, the seam partner, erases S with phase FIRST and the seam fields of S + 1
$(eval $(call top_test,top_seam_pair,1,$(call top_vec,seam_pair),,1))

# The same on tile 0, the seam owner, with a seam measurement error planted in S: the seam-start
# event is sent again erased and the merge outcome takes a seam product of 0
$(eval $(call top_test,top_seam_pair_owner,1,$(call top_vec,seam_pair_owner),,1))

# Both headers of round A of tile 1, an X patch east of a ZZ merge, lost before its first window
# is decoded, with a measurement error planted in A: the rebuild erases A, moves the Z graph's
# reference to A + 1 and sends the allocation event again with the products of A + 1, which the
# merge outcome shows through the tile's Z-graph offset
$(eval $(call top_test,top_rebuild_alloc_pair,1,$(call top_vec,rebuild_alloc_pair),,1))

# Rounds 12 to 24 of tile 2 dropped, so round 25 alone of its first window arrives, and payload
# word 2 of round 25 upset after the builder's first read of it: the restarted window's rebuild
# erases 25, the allocation event is sent again erased, FAULT_ALLOC_ERASED names tile 2 and A,
# and the frame and the readout outcome are untrusted. HARD_DEADLINE is 32 rounds, because at the
# default two of the nearly erased windows are aborted, as Known issues states
$(eval $(call top_test,top_rebuild_alloc_erased,1,$(call top_vec,rebuild_alloc_erased),,1))
TOP_BLOCKER_TESTS := top_wait_others top_late_unstarted top_seam_soft top_rebuild_header \
  top_rebuild_before top_seam_rebuild top_rebuild_readout top_rebuild_pair \
  top_rebuild_pair_readout top_seam_pair top_seam_pair_owner top_rebuild_alloc_pair \
  top_rebuild_alloc_erased
$(foreach t,$(TOP_BLOCKER_TESTS),$(eval $(t)_VL_BUILD := top_static_a))

# Replay queue full: twelve tile-rounds dropped while the replay port is held to round 40, so 8 of
# their 24 requests are dropped. Engine queue: a double-bit upset in tile 2's Z-graph work list
# stops the window, which restarts and logs FAULT_ENGINE_UNCORRECTABLE
$(eval $(call top_test,top_replay_full_a,1,$(call top_vec,replay_full_a),+replay_block_until_round=40,1))
$(eval $(call top_test,top_queue_double_a,1,$(call top_vec,queue_double_a),,1))

# Every builder lane rebuilds one window: a double-bit upset in one detector row header of each
# of the eight tiles, on merged and split rounds in variant A and on static rounds in B
$(eval $(call top_test,top_restart_all_a,1,$(call top_vec,restart_all_a),,1))
$(eval $(call top_test,top_restart_all_b,0,$(call top_vec,restart_all_b),,1))

# Rebuild limits on every lane: the second window of each tile restarts, and its rebuild meets a
# lost raw header in the window (even tiles) or a lost payload word of the round before it (odd)
$(eval $(call top_test,top_rebuild_lanes_a,1,$(call top_vec,rebuild_lanes_a),,1))
$(eval $(call top_test,top_rebuild_lanes_b,0,$(call top_vec,rebuild_lanes_b),,1))
TOP_QUEUE_TESTS := top_replay_full_a top_queue_double_a top_restart_all_a top_restart_all_b \
  top_rebuild_lanes_a top_rebuild_lanes_b
$(foreach t,$(filter-out %_b,$(TOP_QUEUE_TESTS)),$(eval $(t)_VL_BUILD := top_static_a))
$(foreach t,$(filter %_b,$(TOP_QUEUE_TESTS)),$(eval $(t)_VL_BUILD := top_static_b))

# Frame unit paths. Merges of tiles 0 and 1 and of tiles 2 and 3 split at E = 35 with both
# owners' packets of E dropped, and tile 5's rounds from A = 33 to its merge start at 36
# dropped: two FAULT_SPLIT_ERASED records and FAULT_ALLOC_ERASED reach the fault register at
# round 41, and every other window commits
$(eval $(call top_test,top_split_erased_pair,1,$(call top_vec,split_erased_pair),,1))

# Tile 0 read out at M = 37 and allocated again at 38, its first patch's outcome held until
# round 46 by tile 1's dropped rounds 36 to 40, which its seam window of the merge to E = 35
# needs. The new patch's split round E = 43 with tile 4 is lost to a double-bit upset of its
# raw row: the mark waits for the new patch, and the first readout outcome stays trusted
$(eval $(call top_test,top_later_split_lost,1,$(call top_vec,later_split_lost),,1))

# Tile 0 merged with tile 1 to E = 33, read out at M = 37 with packet M dropped and allocated
# again at 38, its new patch merged with tile 4 from 40. HARD_DEADLINE is 5 rounds, so the
# final window 34..37, which holds E + 1, is aborted at 42 while it waits for M, after the
# merge's record has retired: tile 1 is marked from the kept range, and tile 0's new patch,
# tile 4 and their merge stay trusted
$(eval $(call top_test,top_kept_range_tail,1,$(call top_vec,kept_range_tail),,1))

# Tile 0's readout outcome at 25 held until round 74 by its merge's seam window, which waits
# for tile 1's round 26, dropped with REPLAY_DEADLINE at 48 rounds, while tile 0 runs ten
# d = 3 patches behind it: 16 ALLOC and readout events park, and tiles 2, 3, 6 and 7 run
# d = 13 patches beside them
$(eval $(call top_test,top_park_backlog,1,$(call top_vec,park_backlog),,1))

# The same with REPLAY_DEADLINE at 60 rounds, HARD_DEADLINE at 255 and tile 1's round 24
# dropped: the seam window is aborted at its ring limit, round 81, and tile 1's window 20..26
# when round 83 reuses its slot, so tile 0's first readout outcome is untrusted, while the 18
# events of its nine later patches park behind it
$(eval $(call top_test,top_park_ring_abort,1,$(call top_vec,park_ring_abort),,1))
TOP_FRAME_TESTS := top_split_erased_pair top_later_split_lost top_kept_range_tail \
  top_park_backlog top_park_ring_abort
$(foreach t,$(TOP_FRAME_TESTS),$(eval $(t)_VL_BUILD := top_static_a))

# Recovery target of the requirements, 2,000 rounds, only when a goal names it
ifneq ($(filter %top_recovery,$(MAKECMDGOALS)),)
$(eval $(call top_test,top_recovery_a,1,$(call top_vec,recovery_a),+corrupt_permille=10 +upset_rate=200,1))
$(eval $(call top_test,top_recovery_b,0,$(call top_vec,recovery_b),+corrupt_permille=10 +upset_rate=200,1))
endif
.PHONY: test-top_recovery
test-top_recovery: test-sim-top_recovery_a test-sim-top_recovery_b

TOP_RECOVERY_TESTS := $(foreach v,a b,top_replay_erased_$(v) top_missing_erased_$(v) \
  top_herald_$(v) top_readout_erased_$(v) top_soft_late_$(v) top_hard_abort_$(v) \
  top_upset_raw_$(v) top_upset_det_$(v) top_upset_node_$(v) top_upset_peel_$(v) \
  top_upset_queue_$(v) top_raw_double_$(v) top_detector_double_$(v) top_node_double_$(v) \
  top_recovery_short_$(v)) top_upset_seam top_seam_double top_split_erased top_restart_split \
  top_restart_peel
$(foreach t,$(filter %_a top_upset_seam top_seam_double top_split_erased top_restart_split \
  top_restart_peel,$(TOP_RECOVERY_TESTS)),$(eval $(t)_VL_BUILD := top_static_a))
$(foreach t,$(filter %_b,$(TOP_RECOVERY_TESTS)),$(eval $(t)_VL_BUILD := top_static_b))

# Windows behind an undecided window, against the model's plan of every window's late and
# abort rounds. Tile 0's rounds 17 and 20 dropped with HARD_DEADLINE 6: hold high from round 20
# until window 18..23 commits after round 26, window 12..17 aborted at 23. Every packet of tile
# 0 from round 8 on dropped with SOFT 1 and HARD 2: window 6..11 aborted at 13 and FRAME replies
# from round 14 on untrusted through 8. A ZZ merge from S = 20 to E = 29 with tile 1's round 25
# dropped, SOFT 1, HARD 5 and REPLAY_DEADLINE 12: seam window 20..25 aborted at 34 while seam
# window 23..28 has been late since 33
TOP_UNDECIDED_SCENARIOS := undecided_hold undecided_abort undecided_seam
TOP_SCENARIOS += $(TOP_UNDECIDED_SCENARIOS)
$(foreach s,$(TOP_UNDECIDED_SCENARIOS),$(eval $(call top_vector_rule,$(s))))
$(eval $(call top_test,top_undecided_hold,0,$(call top_vec,undecided_hold),,1))
$(eval $(call top_test,top_undecided_abort,0,$(call top_vec,undecided_abort),,1))
$(eval $(call top_test,top_undecided_seam,1,$(call top_vec,undecided_seam),,1))
TOP_UNDECIDED_TESTS := top_undecided_hold top_undecided_abort top_undecided_seam
top_undecided_hold_VL_BUILD := top_static_b
top_undecided_abort_VL_BUILD := top_static_b
top_undecided_seam_VL_BUILD := top_static_a

# Tile 0's first rounds from A = 6 never sent, in variant B at the default deadlines: 11 rounds
# at d = 3, and 17 and 19 rounds at d = 5. The allocation event waits for the erasure of the
# last lost round, and every window must still commit before its hard deadline, with no fault
# record and trusted outcomes
TOP_LOST_START_SCENARIOS := lost_start_d3 lost_start_d5 lost_start_d5_long
TOP_SCENARIOS += $(TOP_LOST_START_SCENARIOS)
$(foreach s,$(TOP_LOST_START_SCENARIOS),$(eval $(call top_vector_rule,$(s))))
$(eval $(call top_test,top_lost_start_d3,0,$(call top_vec,lost_start_d3),,1))
$(eval $(call top_test,top_lost_start_d5,0,$(call top_vec,lost_start_d5),,1))
$(eval $(call top_test,top_lost_start_d5_long,0,$(call top_vec,lost_start_d5_long),,1))
TOP_LOST_START_TESTS := top_lost_start_d3 top_lost_start_d5 top_lost_start_d5_long
$(foreach t,$(TOP_LOST_START_TESTS),$(eval $(t)_VL_BUILD := top_static_b))

# Patches that start while the readout outcome of their tile's previous patch waits for a
# seam window behind a dropped round, in variant A at the default deadlines. Tile 0's second
# patch (d = 3 from A = 23) merged XX with tile 4 from S = 24 while tile 1's round 34 is lost:
# its windows 23..28 and 26..32 must commit without the ALLOC, and seam window 24..29 before
# its hard deadline at 40. A two-round patch of tile 0 from A = 19 while tile 1's round 24 is
# lost: its one window 19..20 must commit before its hard deadline at 28
TOP_HELD_SCENARIOS := held_merge_start held_final_window
TOP_SCENARIOS += $(TOP_HELD_SCENARIOS)
$(foreach s,$(TOP_HELD_SCENARIOS),$(eval $(call top_vector_rule,$(s))))
$(eval $(call top_test,top_held_merge_start,1,$(call top_vec,held_merge_start),,1))
$(eval $(call top_test,top_held_final_window,1,$(call top_vec,held_final_window),,1))
TOP_HELD_TESTS := top_held_merge_start top_held_final_window
$(foreach t,$(TOP_HELD_TESTS),$(eval $(t)_VL_BUILD := top_static_a))

TOP_MERGE_TESTS := top_merge_noiseless top_merge_edges_d3 top_merge_edges_d5 top_merge_edges_d13 \
  top_merge_replay top_merge_erased_first top_split_at_d top_merge_back_to_back \
  top_chain_commit_seam top_review_r2 top_review_r3 top_review_r4 top_review_r5 top_review_r7 \
  top_review_r10 top_review_r11 top_merge_east_edge top_split_chain top_seam_abort_pending \
  top_tile_abort_in_merge top_erased_alloc_merge top_backlog_short top_merge_no_split \
  top_seam_late_owner top_seam_tie_d3

# Tests of variant A run the Verilator build of top_static_a
TOP_VL_SHARED := top_smoke top_eight_d13 top_reset top_random_init top_mutant top_slots \
  top_frame_exact top_realloc top_alloc_behind_wait top_park_end top_aborts $(TOP_MERGE_TESTS)
$(foreach t,$(TOP_VL_SHARED),$(eval $(t)_VL_BUILD := top_static_a))

TOP_TESTS := top_smoke top_static_a top_static_b top_eight_d13 top_reset top_random_init \
  top_mutant top_slots top_frame_exact top_realloc top_alloc_behind_wait top_park_end top_aborts \
  $(TOP_MERGE_TESTS) $(TOP_RECOVERY_TESTS) $(TOP_ALLOC_ERASED_TESTS) $(TOP_LIVE_CHANGE_TESTS) \
  $(TOP_BLOCKER_TESTS) $(TOP_QUEUE_TESTS) $(TOP_FRAME_TESTS)

# Eight d = 3 patches with three, then four MERGEs of 20 rounds from S = 9, sent together,
# noiseless: every seam window decoded in time, no hold, an empty fault log and trusted
# outcomes. The four merges again with noise at 2 %, where a seam window with a carry row in
# must run on the other seam decoder than the window of its merge before it. All three compare
# the seam decoders' carry rows out and committed flips of every seam window with the model
$(eval $(call top_test,top_long_merges_three,1,$(call top_vec,long_merges_three),,1))
$(eval $(call top_test,top_long_merges_four,1,$(call top_vec,long_merges_four),,1))
$(eval $(call top_test,top_long_merges_noise,1,$(call top_vec,long_merges_noise),,1))
TOP_LONG_MERGE_TESTS := top_long_merges_three top_long_merges_four top_long_merges_noise
$(foreach t,$(TOP_LONG_MERGE_TESTS),$(eval $(t)_VL_BUILD := top_static_a))
TOP_TESTS += $(TOP_LONG_MERGE_TESTS)

# Window deadlines against the model's plan. Variant B, SOFT 1 and HARD 2: tile 0's patch 13..15,
# whose MEASURE is queued behind the readout round 12 of its patch before, loses every round,
# so window 13..15 is late from 16 and aborted at 17. Variant B at the reset deadlines: tile 0's
# patch 29..30 behind a d = 5 patch 22..28 loses round 29, so window 29..30 is late from 35.
# Variant A, REPLAY_DEADLINE 12 and HARD 10: tile 0's final window 11..20 is aborted at 30
# while a SPLIT is queued, and window 21..26 of its next patch is late from 29 until it commits
# in 32. Variant A, REPLAY_DEADLINE 59, AHEAD_ROUNDS 4 and HARD 100: an XX merge of tiles 6 and
# 2 from 14 to 17 with tile 6's round 15 lost, so seam window 14..17 is late from 23 and
# aborted at its ring limit 73, and WINDOW_LATE reads 3. Variant A, REPLAY_DEADLINE 15, SOFT 1
# and HARD 2: a ZZ merge of tiles 0 and 1 from 12 to 24 whose owner's round 11 is lost, so the
# owner builds S only at 26. Seam window 12..17 (L = 21) is late in 22 and aborted at 23, and
# 15..20 (L = 24) late in 25 and aborted at 26, each with FAULT_SEAM_ABORT, while hold is low in
# 26 and 27
TOP_WINDOW_DEADLINE_SCENARIOS := queued_measure_b queued_measure_d5 span_end_late \
  seam_unqueued_late seam_owner_wait
TOP_SCENARIOS += $(TOP_WINDOW_DEADLINE_SCENARIOS)
$(foreach s,$(TOP_WINDOW_DEADLINE_SCENARIOS),$(eval $(call top_vector_rule,$(s))))
$(eval $(call top_test,top_queued_measure_b,0,$(call top_vec,queued_measure_b),,1))
$(eval $(call top_test,top_queued_measure_d5,0,$(call top_vec,queued_measure_d5),,1))
$(eval $(call top_test,top_span_end_late,1,$(call top_vec,span_end_late),,1))
$(eval $(call top_test,top_seam_unqueued_late,1,$(call top_vec,seam_unqueued_late),,1))
$(eval $(call top_test,top_seam_owner_wait,1,$(call top_vec,seam_owner_wait),,1))
TOP_WINDOW_DEADLINE_TESTS := top_queued_measure_b top_queued_measure_d5 top_span_end_late \
  top_seam_unqueued_late top_seam_owner_wait
top_queued_measure_b_VL_BUILD := top_static_b
top_queued_measure_d5_VL_BUILD := top_static_b
top_span_end_late_VL_BUILD := top_static_a
top_seam_unqueued_late_VL_BUILD := top_static_a
top_seam_owner_wait_VL_BUILD := top_static_a
TOP_TESTS += $(TOP_WINDOW_DEADLINE_TESTS)

# Tests that fail for a reason in the known issues; they stay out of the test gate
TOP_KNOWN_FAILING := top_park_ring_abort
TOP_TESTS += $(TOP_UNDECIDED_TESTS)
TOP_TESTS += $(TOP_LOST_START_TESTS)
TOP_TESTS += $(TOP_HELD_TESTS)

.PHONY: vectors-top test-top
vectors-top: $(call top_vec,$(filter-out backlog recovery_a recovery_b,$(TOP_SCENARIOS)))
test-top: $(foreach t,$(TOP_TESTS),test-$(t))
