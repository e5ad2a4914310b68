# Decode core unit tests

DECODER_TB_FILES := rtl/psc_decode_core.f dv/tb/psc_tb_decode_pkg.sv dv/tb/psc_row_store_model.sv \
  dv/tb/psc_tb_table_tap.sv dv/tb/psc_tb_queue_tap.sv dv/tb/tb_tile_decoder.sv
DECODER_GENERATOR := dv/model/gen_decoder_vectors.py
DECODER_VECTOR_DIR := $(BUILD)/vectors/decoder

decoder_comma := ,
decoder_empty :=
decoder_space := $(decoder_empty) $(decoder_empty)

# Write one vector file with the reference model
# $(1): vector set name, $(2): generator options
define decoder_vector_rule
$(DECODER_VECTOR_DIR)/$(1).vec: $(wildcard dv/model/*.py)
	@mkdir -p $$(@D)
	@echo "vectors $(1): $(2)"
	@python3 $(DECODER_GENERATOR) $(2) --out $$@.tmp > $$@.log 2>&1 || { cat $$@.log; rm -f $$@.tmp; exit 1; }
	@mv $$@.tmp $$@
endef

# Register one testbench run over a list of vector sets
# $(1): test name, $(2): vector set names, $(3): further plusargs, $(4): seeds
define decoder_test
TESTS += $(1)
$(1)_TOP := tb_tile_decoder
$(1)_FILES := $(DECODER_TB_FILES)
$(1)_SEEDS := $(4)
$(1)_VECTORS := $(foreach v,$(2),$(DECODER_VECTOR_DIR)/$(v).vec)
$(1)_ARGS := +vectors=$$(subst $$(decoder_space),$$(decoder_comma),$$(strip $$($(1)_VECTORS))) $(3)
$(foreach s,$(4),$(BUILD)/test/sim/$(1)/s$(s).ok $(BUILD)/test/verilator/$(1)/s$(s).ok): $$($(1)_VECTORS)
endef

# Random windows at every odd distance and three error rates
DECODER_DISTANCES := 3 5 7 9 11 13
decoder_windows_3 := 16
decoder_windows_5 := 12
decoder_windows_7 := 10
decoder_windows_9 := 8
decoder_windows_11 := 6
decoder_windows_13 := 5
DECODER_RATES := 0.001 0.01 0.03
decoder_rate_name = $(subst 0.,p,$(1))
decoder_basis = $(if $(filter 5 9 13,$(1)),X,Z)

DECODER_RANDOM_SETS :=
define decoder_random_set
DECODER_RANDOM_SETS += random_d$(1)_$(call decoder_rate_name,$(2))
$$(eval $$(call decoder_vector_rule,random_d$(1)_$(call decoder_rate_name,$(2)),--distance $(1) --p $(2) --windows $(decoder_windows_$(1)) --alloc-basis $(call decoder_basis,$(1)) --seed $(1)))
endef
$(foreach d,$(DECODER_DISTANCES),$(foreach p,$(DECODER_RATES),$(eval $(call decoder_random_set,$(d),$(p)))))

# Heralded erasures and erased rounds at d = 5 and 13
$(eval $(call decoder_vector_rule,erasure_d5,--distance 5 --p 0.01 --erasure 0.02 --erased-rounds 0.05 --windows 10 --seed 51))
$(eval $(call decoder_vector_rule,erasure_d13,--distance 13 --p 0.005 --erasure 0.01 --erased-rounds 0.05 --windows 4 --seed 131))
$(eval $(call decoder_vector_rule,erased_d5,--distance 5 --p 0.01 --erased-rounds 0.3 --windows 10 --alloc-basis X --seed 52))
$(eval $(call decoder_vector_rule,erased_d13,--distance 13 --p 0.003 --erased-rounds 0.2 --windows 4 --seed 132))

# Readout in the final window
$(eval $(call decoder_vector_rule,readout_d3,--distance 3 --p 0.01 --windows 5 --readout --seed 33))
$(eval $(call decoder_vector_rule,readout_d7,--distance 7 --p 0.01 --windows 4 --readout --alloc-basis X --seed 73))
$(eval $(call decoder_vector_rule,readout_d13,--distance 13 --p 0.003 --erasure 0.005 --windows 3 --readout --seed 133))

# Faults: table words, row words, resets and aborts in mid-decode, touched-list entries, and idle
# table words ahead of the scrubber after the last window
$(eval $(call decoder_vector_rule,faults_d3,--distance 3 --p 0.01 --windows 16 --seed 35))
$(eval $(call decoder_vector_rule,faults_d5,--distance 5 --p 0.01 --windows 32 --seed 55))
$(eval $(call decoder_vector_rule,faults_d9,--distance 9 --p 0.01 --windows 10 --alloc-basis X --seed 95))
$(eval $(call decoder_vector_rule,faults_d13,--distance 13 --p 0.005 --erasure 0.005 --erased-rounds 0.05 --windows 5 --seed 135))

# Engine time at d = 13 and p = 0.1 %, without and with 1 % of rounds erased
$(eval $(call decoder_vector_rule,perf_d13,--distance 13 --p 0.001 --windows 1000 --seed 1313))
$(eval $(call decoder_vector_rule,perf_erased_d13,--distance 13 --p 0.001 --erased-rounds 0.01 --windows 1000 --seed 1315))

# Tile windows of merged tiles: both tiles of ZZ and XX merges, with errors planted on the
# facing nodes and qubits around S and E and rounds S and E lost
DECODER_MERGE_SETS :=
define decoder_merge_set
DECODER_MERGE_SETS += merge_$(call decoder_lower,$(2))_d$(1)
$$(eval $$(call decoder_vector_rule,merge_$(call decoder_lower,$(2))_d$(1),--distance $(1) --p $(3) --merge-runs 3 --merge-kind $(2) --seed $(4)))
endef
decoder_lower = $(subst X,x,$(subst Z,z,$(1)))
$(eval $(call decoder_merge_set,3,ZZ,0.01,301))
$(eval $(call decoder_merge_set,3,XX,0.003,302))
$(eval $(call decoder_merge_set,5,ZZ,0.006,501))
$(eval $(call decoder_merge_set,5,XX,0.01,502))
$(eval $(call decoder_merge_set,7,ZZ,0.003,701))
$(eval $(call decoder_merge_set,7,XX,0.006,702))
$(eval $(call decoder_merge_set,13,ZZ,0.003,1301))
$(eval $(call decoder_merge_set,13,XX,0.005,1302))

# Random windows, faults and merged tiles, one test of each
DECODER_COVER := low high timelike crossing erasure erased final readout
DECODER_MERGE_COVER := low high timelike time_boundary crossing erased final readout
$(eval $(call decoder_test,decoder_windows,$(DECODER_RANDOM_SETS) erasure_d5 erasure_d13 erased_d5 erased_d13 readout_d3 readout_d7 readout_d13,+require_cover=$(subst $(decoder_space),$(decoder_comma),$(DECODER_COVER)),1 2))
$(eval $(call decoder_test,decoder_faults,faults_d3 faults_d5 faults_d9 faults_d13,+inject_table=8 +inject_clean=4 +inject_row=4 +inject_single=8 +reset_mid=4 +abort_mid=12 +abort_upset=3 +inject_queue=2 +inject_queue_double=1 +inject_touched=3 +inject_touched_double=2 +inject_det_single=2 +inject_det_double=2 +scrub_upsets=4,1 2))
$(eval $(call decoder_test,decoder_merge,$(DECODER_MERGE_SETS),+require_cover=$(subst $(decoder_space),$(decoder_comma),$(DECODER_MERGE_COVER)),1 2))

# The engine time runs stay outside the test target. With erased rounds the limit is the window
# period at d = 13, 13 rounds of 480 cycles.
ifneq ($(filter perf-decoder,$(MAKECMDGOALS)),)
$(eval $(call decoder_test,decoder_perf,perf_d13,+perf +perf_min_windows=1000,1))
$(eval $(call decoder_test,decoder_perf_erased,perf_erased_d13,+perf +perf_min_windows=1000 +perf_limit=6240,1))
endif

.PHONY: perf-decoder vectors-decoder
perf-decoder: test-decoder_perf test-decoder_perf_erased
	@for t in decoder_perf decoder_perf_erased; do \
	  for s in sim verilator; do \
	    echo "$$t, $$s:"; \
	    grep -h "engine cycles\|dispatch to done" $(BUILD)/test/$$s/$$t/s1.log; \
	  done; \
	done

vectors-decoder: $(foreach t,decoder_windows decoder_faults decoder_merge,$($(t)_VECTORS))

# Every kind of window with every fault, one seed: the test that mutants of the decode core run
$(eval $(call decoder_test,decoder_mutant,$(DECODER_RANDOM_SETS) erasure_d5 erased_d5 readout_d3 readout_d7 faults_d5 faults_d9,+inject_table=8 +inject_row=4 +inject_single=8 +reset_mid=4 +abort_mid=12,1))

# Tests that fail because the design is not finished
DECODER_KNOWN_FAILING :=
