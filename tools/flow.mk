# Simulation, lint and elaboration flow

POPPY ?= poppy
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
GATESYN ?= gatesyn

# Wall-clock limits of one run and of one build, in seconds. They only guard against a hung tool:
# a test's own limit is its testbench's cycle watchdog, and these stay far above any normal run.
TEST_TIMEOUT ?= 3600
VL_BUILD_TIMEOUT ?= 3600
TIMESCALE ?= 1ns/1ps

# A run passes when it exits 0 and its log holds this line
TEST_PASS_RE ?= ^PASS: [1-9][0-9]* checks

# Threads stay at one so that a seed replays exactly.
POPPY_FLAGS ?= --threads 1 --timescale $(TIMESCALE)

# Random register start from the seed; timing for testbench delays. Verilator only writes the
# model here, and a recursive make compiles it, so its compile jobs share the slots of make -j.
VL_FLAGS ?= --main --exe --assert --timing --timescale $(TIMESCALE) \
  --x-assign unique --x-initial unique
# Options of the model's C++ compile. -O1 halves the compile of the top-level model against the
# default -Os, and its top-level runs were no slower.
VL_COMPILE_FLAGS ?= OPT_FAST=-O1 OPT_GLOBAL=-O1
# Line, branch and cover-point counts in every test build, so the CI runs also give the coverage
VL_COVERAGE_FLAGS ?= --coverage-line --coverage-user lint/coverage.vlt
VL_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(1) +seed=$(1) \
  +verilator+coverage+file+$(2).coverage.dat

VL_LINT_FLAGS ?= --lint-only -Wall
SLANG_FLAGS ?= -f lint/slang.f

# Dead logic counts too, so loops and drivers are checked where no output depends on them.
ELAB_FLAGS ?= --rules chip --no-latches --portable
# Anything that the reader guesses is an error, but for dropped assertions (GUESS-109), since the
# chip rules drop every assertion on purpose.
ELAB_RUN_FLAGS ?= --no-guess --allow GUESS-109

RTL_FILES := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)
DV_FILES := $(shell find dv -type f -not -path 'dv/mutants/*' -not -path '*/__pycache__/*' 2> /dev/null)

# Tool presence and versions
.PHONY: tools
# yosys-abc prints no version, so it is only looked for
FLOW_TOOLS := $(POPPY) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(GATESYN) sby yosys yices-smt2
tools:
	@for tool in $(FLOW_TOOLS) yosys-abc; do \
	  command -v $$tool > /dev/null || { echo "$$tool not found on PATH: install it before this flow runs"; exit 1; }; \
	done
	@for tool in $(FLOW_TOOLS); do \
	  $$tool --version 2>&1 | sed -n 1p; \
	done

# Variants of a top: A and B where it takes SURGERY_EN, else its default
top_variants = $(if $(shell grep -sqE '^\s*parameter\s.*\bSURGERY_EN\b' rtl/$(1).sv && echo y),A B,default)
variant_gen = $(if $(filter A,$(1)),-GSURGERY_EN=1,$(if $(filter B,$(1)),-GSURGERY_EN=0))

# File list arguments: a .f entry is read relative to its own folder
src_args = $(foreach f,$(1),$(if $(filter %.f,$(f)),-F $(f),$(f)))

# Run a logged command; on failure show the log tail and stop
# $(1): label, $(2): log, $(3): command, $(4): time limit in seconds (default TEST_TIMEOUT)
define logged
	@mkdir -p $(dir $(2))
	@if timeout -k 10 $(or $(4),$(TEST_TIMEOUT)) $(3) > $(2) 2>&1; then \
	  times > $(2).times; echo "$(1): pass (processor $$(tail -n 1 $(2).times))"; \
	else \
	  rc=$$?; tail -n 40 $(2); echo "$(1): fail (exit $$rc, log $(2))"; exit 1; \
	fi
endef

# Lint and elaboration of a top in a variant
# $(1): top, $(2): variant
define top_rules
$(BUILD)/lint/$(1).$(2).verilator.ok: $(RTL_FILES) lint/waivers.vlt
	$$(call logged,lint verilator $(1) $(2),$$(basename $$@).log,$(VERILATOR) $(VL_LINT_FLAGS) --top-module $(1) $(call variant_gen,$(2)) lint/waivers.vlt -F $(call top_flist,$(1)))
	@touch $$@

$(BUILD)/lint/$(1).$(2).slang.ok: $(RTL_FILES) lint/slang.f
	$$(call logged,lint slang $(1) $(2),$$(basename $$@).log,$(SLANG) $(SLANG_FLAGS) --top $(1) $(subst -G,-G ,$(call variant_gen,$(2))) -F $(call top_flist,$(1)))
	@touch $$@

$(BUILD)/elab/$(1).$(2).ok: $(RTL_FILES)
	@rm -f $$(basename $$@).json
	$$(call logged,elab $(1) $(2),$$(basename $$@).log,$(GATESYN) $(ELAB_RUN_FLAGS) --run-record $$(basename $$@).json lint --top $(1) $(ELAB_FLAGS) $(call variant_gen,$(2)) -F $(call top_flist,$(1)))
	@touch $$@
endef

top_stamps = $(foreach t,$(1),$(foreach v,$(call top_variants,$(t)),$(BUILD)/$(2)/$(t).$(v)$(3)))
LINT_STAMPS := $(call top_stamps,$(LINT_TOPS),lint,.verilator.ok) $(call top_stamps,$(LINT_TOPS),lint,.slang.ok)
ELAB_STAMPS := $(call top_stamps,$(ELAB_TOPS),elab,.ok)
$(foreach t,$(sort $(LINT_TOPS) $(ELAB_TOPS)),$(foreach v,$(call top_variants,$(t)),$(eval $(call top_rules,$(t),$(v)))))

# Run one seed: sort its end into pass, fail, nobuild or timeout. The processor time printed is
# the user and system time of the run's processes.
# $(1): run folder and seed stem, $(2): label, $(3): run command, $(4): build check
define seed_run
	@mkdir -p $(dir $(1))
	@rm -f $(1).status
	@start=$$(date +%s); rc=0; \
	timeout -k 10 $(TEST_TIMEOUT) $(3) > $(1).log 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then status=timeout; \
	elif [ $$rc -ne 0 ]; then status=fail; \
	elif grep -Eq '$(TEST_PASS_RE)' $(1).log; then status=pass; \
	else status=fail; echo "no line matching '$(TEST_PASS_RE)'" >> $(1).log; fi; \
	if [ $$status = fail ] && ! timeout -k 10 $(TEST_TIMEOUT) $(4) > $(1).build.log 2>&1; then status=nobuild; fi; \
	echo $$status > $(1).status; times > $(1).times; \
	echo "$(2): $$status ($$(( $$(date +%s) - start )) s, processor $$(tail -n 1 $(1).times))"; \
	if [ $$status != pass ]; then tail -n 20 $(1).log; echo "log $(1).log"; exit 1; fi
	@touch $(1).ok
endef

# Tests of the same top, files and parameters run one Verilator build: the one that NAME_VL_BUILD
# names, else that of the first such test
vl_empty :=
vl_space := $(vl_empty) $(vl_empty)
vl_key = $(subst $(vl_space),:,$(strip $($(1)_TOP) $($(1)_FILES) $($(1)_PARAMS)))
vl_first = $(firstword $(foreach u,$(TESTS),$(if $(filter $(call vl_key,$(1)),$(call vl_key,$(u))),$(u))))
vl_owner = $(or $($(1)_VL_BUILD),$($(call vl_first,$(1))_VL_BUILD),$(call vl_first,$(1)))

# Rules of one test of dv/tests.mk
# $(1): test name
define test_rules
$(1)_SEEDS ?= 1
$(1)_sources = $$(call src_args,$$($(1)_FILES))
$(1)_gen = $$(addprefix -G,$$($(1)_PARAMS))
$(1)_sim = $(POPPY) sim $(POPPY_FLAGS) $$($(1)_SIM_FLAGS) --top $$($(1)_TOP) $$($(1)_gen) $$($(1)_sources)
$(1)_vdir = $(BUILD)/test/verilator/$(1)
$(1)_vbin = $(BUILD)/test/verilator/$$(call vl_owner,$(1))/sim

$(BUILD)/test/sim/$(1)/s%.ok: $(RTL_FILES) $(DV_FILES) $$($(1)_DEPS)
	$$(call seed_run,$(BUILD)/test/sim/$(1)/s$$*,test $(1) sim seed $$*,$$($(1)_sim) --seed $$* +seed=$$* $$($(1)_ARGS),$$($(1)_sim) --lint-only)

$(BUILD)/test/verilator/$(1)/sim: $(RTL_FILES) $(DV_FILES) lint/waivers.vlt lint/coverage.vlt
	@rm -rf $$($(1)_vdir)/obj $$@
	$$(call logged,test $(1) verilator model,$$($(1)_vdir)/build.log,$(VERILATOR) $(VL_FLAGS) $(VL_COVERAGE_FLAGS) -Mdir $$($(1)_vdir)/obj -o ../sim --top-module $$($(1)_TOP) $$($(1)_gen) lint/waivers.vlt $$($(1)_sources),$(VL_BUILD_TIMEOUT))
	$$(call logged,test $(1) verilator compile,$$($(1)_vdir)/compile.log,$$(MAKE) --no-print-directory -C $$($(1)_vdir)/obj -f V$$($(1)_TOP).mk $(VL_COMPILE_FLAGS),$(VL_BUILD_TIMEOUT))

$(BUILD)/test/verilator/$(1)/s%.ok: $$($(1)_vbin) $$($(1)_DEPS)
	@rm -f $$($(1)_vdir)/s$$*.coverage.dat
	$$(call seed_run,$$($(1)_vdir)/s$$*,test $(1) verilator seed $$*,$$($(1)_vbin) $$(call VL_RUN_FLAGS,$$*,$$($(1)_vdir)/s$$*) $$($(1)_ARGS),test -x $$($(1)_vbin))

.PHONY: test-$(1) test-sim-$(1) test-verilator-$(1) mutant-test-$(1) mutant-check-$(1)
test-sim-$(1): $$(foreach s,$$($(1)_SEEDS),$(BUILD)/test/sim/$(1)/s$$(s).ok)
test-verilator-$(1): $$(foreach s,$$($(1)_SEEDS),$(BUILD)/test/verilator/$(1)/s$$(s).ok)
test-$(1): test-sim-$(1) test-verilator-$(1)

# Mutant runs use the simulator alone and leave one status word
mutant-check-$(1): $$($(1)_DEPS)
	$$(call logged,mutant build $(1),$(BUILD)/mutant/$(1).check.log,$$($(1)_sim) --lint-only)

mutant-test-$(1):
	@mkdir -p $(BUILD)/mutant
	@rm -f $(BUILD)/mutant/$(1).status
	@$$(MAKE) --no-print-directory -k test-sim-$(1) || true
	@statuses=$$$$(cat $$(foreach s,$$($(1)_SEEDS),$(BUILD)/test/sim/$(1)/s$$(s).status) 2> /dev/null || true); \
	status=error; \
	if [ $$$$(wc -l <<< "$$$$statuses") -eq $$(words $$($(1)_SEEDS)) ]; then \
	  for word in timeout nobuild fail pass; do \
	    if grep -qx $$$$word <<< "$$$$statuses"; then status=$$$$word; break; fi; \
	  done; \
	fi; \
	echo $$$$status > $(BUILD)/mutant/$(1).status
endef

$(foreach t,$(TESTS),$(eval $(call test_rules,$(t))))
TEST_STAMPS := $(foreach t,$(TESTS),$(foreach s,$($(t)_SEEDS), \
  $(BUILD)/test/sim/$(t)/s$(s).ok $(BUILD)/test/verilator/$(t)/s$(s).ok))

include tools/synth.mk
include tools/gate.mk
include tools/pnr.mk
