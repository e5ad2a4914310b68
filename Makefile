# Pescara-QEC build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:
MAKEFLAGS += --no-builtin-rules

BUILD ?= build

# Tops linted and elaborated, as A and B where the top takes SURGERY_EN
LINT_TOPS ?= psc_ram_sp psc_reset_sync psc_secded_enc psc_secded_dec psc_tile_decoder \
  psc_cmd_ctrl psc_health_csr psc_win_store psc_link_rx psc_det_build psc_win_sched psc_frame_out \
  psc_seam_decoder psc_top
ELAB_TOPS ?= $(LINT_TOPS)

# File list of a top: FLIST_TOP, else rtl/TOP.f where it exists, else DESIGN_F
DESIGN_F ?= rtl/psc_common.f
FLIST_psc_tile_decoder := rtl/psc_decode_core.f
LINT_TOPS += psc_ram_sp_macro_top
FLIST_psc_ram_sp_macro_top := dv/tests/ram_sp_macro.f
top_flist = $(firstword $(FLIST_$(1)) $(wildcard rtl/$(1).f) $(DESIGN_F))

include dv/tests.mk
include tools/flow.mk
include dv/formal/formal.mk

# Record a finished CI target, refusing one that had nothing to check
define ci_done
	@[ -n "$(strip $(2))" ] || { echo "$(1): nothing to check"; exit 1; }
	@mkdir -p $(BUILD)/ci && touch $(BUILD)/ci/$(1).ok
endef

.PHONY: ci-targets lint test test-all coverage known elab mutants model model-full ler ci clean help

lint: $(LINT_STAMPS)
	$(call ci_done,$@,$^)

# Script tests: NAME_CMD must exit 0
SCRIPT_TESTS := lattice model regs
lattice_CMD := python3 dv/model/check_lattice.py
model_CMD := python3 -m unittest discover -s dv/model -p 'test_*.py'
regs_CMD := python3 dv/tests/check_regs.py
SCRIPT_STAMPS := $(foreach t,$(SCRIPT_TESTS),$(BUILD)/script/$(t).ok)

$(BUILD)/script/%.ok: $(RTL_FILES) $(DV_FILES) sw/psc_regs.h doc/interface.rst
	$(call logged,script test $*,$(BUILD)/script/$*.log,$($*_CMD))
	@touch $@

# Tests that fail for a listed known issue run in their own target and stay out of the test gate
KNOWN_FAILING ?= $(TOP_KNOWN_FAILING) $(DECODER_KNOWN_FAILING)
known_stamps = $(foreach t,$(1),$(BUILD)/test/sim/$(t)/% $(BUILD)/test/verilator/$(t)/%)
gate_stamps = $(filter-out $(call known_stamps,$(KNOWN_FAILING)),$(1))

# Runs of the CI gate: each test in the simulators that dv/tests.mk gives it (CI_SIM_ONLY,
# CI_VERILATOR_ONLY, else both). test-all runs every test in both.
ci_sim = $(if $(filter $(1),$(CI_VERILATOR_ONLY)),,$(foreach s,$($(1)_SEEDS),$(BUILD)/test/sim/$(1)/s$(s).ok))
ci_verilator = $(if $(filter $(1),$(CI_SIM_ONLY)),,$(foreach s,$($(1)_SEEDS),$(BUILD)/test/verilator/$(1)/s$(s).ok))
CI_SIM_STAMPS := $(call gate_stamps,$(foreach t,$(TESTS),$(call ci_sim,$(t))))
CI_VERILATOR_STAMPS := $(call gate_stamps,$(foreach t,$(TESTS),$(call ci_verilator,$(t))))
ALL_STAMPS := $(call gate_stamps,$(TEST_STAMPS))

test: $(SCRIPT_STAMPS) $(CI_SIM_STAMPS) $(CI_VERILATOR_STAMPS)
	$(call ci_done,$@,$^)

test-all: $(SCRIPT_STAMPS) $(ALL_STAMPS)
	@echo "test-all: $(words $(ALL_STAMPS)) runs and $(words $(SCRIPT_STAMPS)) script tests passed"

# Line and branch coverage of the RTL and the test plan's cover points, over the Verilator runs of CI
COVERAGE_DIR := $(BUILD)/coverage
# Set to 1 to report a shortfall of the coverage target without failing
COVERAGE_KNOWN_SHORT ?= 0
coverage: $(CI_VERILATOR_STAMPS) dv/coverage/report.py dv/coverage/plan.txt
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/merged.info
	$(call logged,coverage merge of $(words $(CI_VERILATOR_STAMPS)) runs,$(COVERAGE_DIR)/merge.log,$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat --write-info $(COVERAGE_DIR)/merged.info $(patsubst %.ok,%.coverage.dat,$(CI_VERILATOR_STAMPS)))
	@python3 dv/coverage/report.py --info $(COVERAGE_DIR)/merged.info --data $(COVERAGE_DIR)/merged.dat \
	  --plan dv/coverage/plan.txt $(if $(filter 1,$(COVERAGE_KNOWN_SHORT)),--known-short) | tee $(COVERAGE_DIR)/report.txt
	$(call ci_done,$@,$(CI_VERILATOR_STAMPS))

# Run every known failing test and report each one's result without failing
known:
	@mkdir -p $(BUILD)/known
	@rm -f $(BUILD)/known/report.txt
	@for t in $(KNOWN_FAILING); do \
	  if $(MAKE) --no-print-directory -k test-$$t > $(BUILD)/known/$$t.log 2>&1; then \
	    echo "known failing test $$t: passes now, take it off KNOWN_FAILING"; \
	  else \
	    echo "known failing test $$t: fails, log $(BUILD)/known/$$t.log"; \
	  fi | tee -a $(BUILD)/known/report.txt; \
	done
	@echo "$(words $(KNOWN_FAILING)) known failing tests run (doc/known_issues.rst lists each)"

elab: $(ELAB_STAMPS)
	$(call ci_done,$@,$^)

# Mutants: one make job a row, run after its test passes unchanged, so make -j bounds them too
MUTANT_WORK := $(BUILD)/mutants
MUTANT_ROWS := $(shell python3 dv/mutants/run.py --list 2> /dev/null)
mutant_id = $(word 1,$(subst :, ,$(1)))
mutant_test = $(word 2,$(subst :, ,$(1)))

define mutant_rule
$(MUTANT_WORK)/$(1).verdict: $(foreach s,$($(2)_SEEDS),$(BUILD)/test/sim/$(2)/s$(s).ok) dv/mutants/mutants.tsv
	@python3 dv/mutants/run.py --one $(1) --work $(MUTANT_WORK) --vectors $(BUILD)/vectors
endef
$(foreach r,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(call mutant_id,$(r)),$(call mutant_test,$(r)))))

mutants: $(foreach r,$(MUTANT_ROWS),$(MUTANT_WORK)/$(call mutant_id,$(r)).verdict)
	@python3 dv/mutants/run.py --report --work $(MUTANT_WORK)
	$(call ci_done,$@,$^)

# Equivalence of a waived mutant with the original RTL, sequential from reset, outside CI.
# The gold side reads the repository's rtl/ through a link in the copy
EQY ?= eqy
MUTANT_PROOFS := M024
MUTANT_PROOF_TIMEOUT ?= 3600
MUTANT_PROOF_DIR := $(abspath $(MUTANT_WORK))/proof

$(MUTANT_PROOF_DIR)/%.ok: dv/mutants/%.eqy dv/mutants/psc_eqy_det_lane.sv dv/mutants/mutants.tsv $(RTL_FILES)
	@rm -f $@
	@python3 dv/mutants/run.py --copy $* --work $(MUTANT_PROOF_DIR)
	@ln -sfn $(CURDIR)/rtl $(MUTANT_PROOF_DIR)/$*/gold
	@echo "mutant proof $*: running"
	@start=$$(date +%s); rc=0; \
	(cd $(MUTANT_PROOF_DIR)/$* && TMPDIR=/tmp timeout -k 10 $(MUTANT_PROOF_TIMEOUT) \
	  $(EQY) -f -d eqy dv/mutants/$*.eqy) > $(MUTANT_PROOF_DIR)/$*.log 2>&1 || rc=$$?; \
	status=$$(cat $(MUTANT_PROOF_DIR)/$*/eqy/status 2> /dev/null || echo none); \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then \
	  echo "mutant proof $*: equivalent ($$elapsed s)"; \
	else \
	  tail -n 12 $(MUTANT_PROOF_DIR)/$*.log; \
	  echo "mutant proof $*: not proved (exit $$rc, status $$status, $$elapsed s, log $(MUTANT_PROOF_DIR)/$*.log)"; \
	  exit 1; \
	fi
	@touch $@

.PHONY: mutant-proofs $(addprefix mutant-proof-,$(MUTANT_PROOFS))
$(foreach m,$(MUTANT_PROOFS),$(eval mutant-proof-$(m): $(MUTANT_PROOF_DIR)/$(m).ok))
mutant-proofs: $(foreach m,$(MUTANT_PROOFS),$(MUTANT_PROOF_DIR)/$(m).ok)
	$(call ci_done,$@,$^)

CI_TARGETS := lint test elab mutants coverage formal
ci: $(CI_TARGETS)

ci-targets:
	@echo $(CI_TARGETS)

# Model tests with the full single-fault sweeps of merges (outside CI)
model-full:
	PSC_MODEL_FULL=1 python3 -m unittest discover -s dv/model -p 'test_*.py'

# Logical failure rate of the windowed and whole-history decoders (outside CI)
ler:
	python3 dv/model/ler.py

# Check the replay protocol models with rumur
model:
	bash dv/protocol/run_models.sh $(BUILD)/model

# Synthesis and timing of both variants on ASAP7 (outside CI)
.PHONY: synth
synth: $(SYNTH_STAMPS)
	@cat $^

.PHONY: synth-unit
synth-unit: $(SYNTH_UNIT_STAMP)
	@cat $^

# Layout of each unit of psc_top to routed wires, one at a time, the proof of each routed
# netlist, then the netlist runs of the top (outside CI)
.PHONY: pnr pnr-unit pnr-eq pnr-eq-unit
pnr: $(call pnr_one_at_a_time,$(PNR_SUMMARIES)) $(call pnr_one_at_a_time,$(PNR_EQ_STAMPS)) gate-reset .WAIT gate-top
	@cat $(PNR_SUMMARIES)

pnr-unit: $(PNR_BUILD)/$(PNR_UNIT)/summary.txt

pnr-eq: $(call pnr_one_at_a_time,$(PNR_EQ_STAMPS))

pnr-eq-unit: $(PNR_BUILD)/$(PNR_UNIT)/eq/eq.ok

clean:
	rm -rf $(BUILD)

help:
	@echo "make lint       Verilator -Wall and slang on each top of LINT_TOPS, as A and B"
	@echo "make test       each test of dv/tests.mk in the simulator and in Verilator"
	@echo "make known      known failing tests of doc/known_issues.rst, reported without failing"
	@echo "make elab       synthesis read of each top of ELAB_TOPS, as A and B"
	@echo "make mutants    enabled rows of dv/mutants/mutants.tsv against their tests"
	@echo "make model      Murphi models of dv/protocol (outside CI)"
	@echo "make model-full single-fault sweeps of merges in the reference model (outside CI)"
	@echo "make ler        logical failure rates of the reference decoders (outside CI)"
	@echo "make synth      synthesis and timing of psc_top on ASAP7, as A and B (outside CI)"
	@echo "make synth-unit synthesis and timing of SYNTH_UNIT alone (psc_tile_decoder by default)"
	@echo "make gate-reset netlists of B, then A, from X: control outputs known after reset (outside CI)"
	@echo "make gate-top   top_smoke's case on the netlist of A (outside CI)"
	@echo "make pnr        layout of every unit, proofs of the routed netlists, gate-reset and gate-top (outside CI)"
	@echo "make pnr-unit   layout of PNR_UNIT to routed wires, with its figures (outside CI)"
	@echo "make pnr-eq     proof of each routed netlist against its RTL, after a self-test (outside CI)"
	@echo "make perf-decoder  engine time at d = 13, p = 0.1 % over 1,000 windows (outside CI)"
	@echo "make ci         lint, test, elab and mutants"
	@echo "make tools      tool versions"
	@echo "make clean      remove $(BUILD)/"
	@echo "make test-NAME, test-sim-NAME, test-verilator-NAME for one test of: $(TESTS)"
