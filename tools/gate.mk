# Simulation of the synthesized psc_top in Poppy (outside CI)

GATE_BUILD = $(BUILD)/gate

# Wall-clock limit of one netlist run, in seconds; a run that reaches it fails
GATE_TIMEOUT ?= 3600

# Behavioural cell models of the platform, read where they lie. Their timing is off
# (-nospecify), so every cell switches in zero time and the run checks logic only.
ASAP7_CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS := asap7sc7p5t_AO_RVT_TT_201020 asap7sc7p5t_INVBUF_RVT_TT_201020 \
  asap7sc7p5t_OA_RVT_TT_201020 asap7sc7p5t_SEQ_RVT_TT_220101 asap7sc7p5t_SIMPLE_RVT_TT_201020
GATE_CELL_FILES = $(foreach m,$(ASAP7_CELL_MODELS),$(ASAP7_CELL_MODEL_DIR)/$(m).v)
GATE_MACRO_FILES := dv/tb/psc_tb_sram_model.sv dv/tb/fakeram7_2048x39.sv dv/tb/fakeram7_256x32.sv \
  dv/tb/fakeram7_128x64.sv

# Netlist of each variant: make synth writes it, or GATE_NETLIST_A and _B name one made elsewhere
GATE_NETLIST_A ?= $(SYNTH_BUILD)/A/psc_top.v
GATE_NETLIST_B ?= $(SYNTH_BUILD)/B/psc_top.v
gate_netlist = $(GATE_NETLIST_$(1))
gate_netlist_dep = $(if $(filter $(SYNTH_BUILD)/$(1)/psc_top.v,$(GATE_NETLIST_$(1))),$(SYNTH_BUILD)/$(1)/summary.txt,$(GATE_NETLIST_$(1)))

# Four states from X, assertions on, the netlist with the bench's packages and the macro models.
# GATE_RANDOM_START=N starts every cell register from a random value of seed N instead, which
# tells an X of the four-state netlist from one that a two-state start would show too.
GATE_RANDOM_START ?=
GATE_POPPY_FLAGS = $(POPPY_FLAGS) -nospecify -DPSC_TB_NETLIST \
  $(if $(GATE_RANDOM_START),-initreg random:$(GATE_RANDOM_START))
gate_stem_suffix = $(if $(GATE_RANDOM_START),.random$(GATE_RANDOM_START))
gate_sources = rtl/psc_pkg.sv $(GATE_CELL_FILES) $(GATE_MACRO_FILES) $(call gate_netlist,$(1))

# Reset bench: cycles of reset and of idle inputs after it, which take in the RAM sweep
# (INIT_DONE by cycle 4,200) and the opening of the ports behind it
GATE_RESET_ARGS ?= +reset_cycles=10 +run_cycles=4500
# Self-test: hold_logical_clock_o forced unknown in cycle 20, which the check must catch
GATE_SELF_TEST_CYCLE := 20
GATE_SELF_TEST_ARGS := +reset_cycles=10 +run_cycles=60 +force_x=$(GATE_SELF_TEST_CYCLE)

# Top-level test on the netlist: tb_top without its taps on RTL names, so the checks of every
# word at the ports run and the commit records, engine times and upsets do not
GATE_TOP_FILES := dv/tb/psc_frontend_model.sv dv/tb/psc_tb_top_pkg.sv dv/tb/psc_top_frontend.sv \
  dv/tb/psc_top_cpu.sv dv/tb/psc_tb_upset.sv dv/tb/psc_tb_top_harness.sv dv/tb/tb_top.sv
GATE_TOP_CASE ?= dv/tests/cases/smoke_a.vec
GATE_TOP_VARIANT ?= A
GATE_TOP_SEED ?= 1

gate_surgery = $(if $(filter A,$(1)),1,0)

# Run one netlist simulation under /usr/bin/time; print its end, time and memory
# $(1): run stem, $(2): label, $(3): simulator arguments
define gate_run
	@mkdir -p $(dir $(1))
	@rm -f $(1).ok
	@echo "$(2): running, log $(1).log"
	@rc=0; timeout -k 10 $(GATE_TIMEOUT) /usr/bin/time -v -o $(1).time \
	  $(POPPY) sim $(GATE_POPPY_FLAGS) $(3) > $(1).log 2>&1 || rc=$$?; \
	wall=$$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' $(1).time 2> /dev/null); \
	memory=$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(1).time 2> /dev/null); \
	echo "$(2): exit $$rc, wall clock $${wall:-unknown}, peak memory $${memory:-unknown} kB"; \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	  tail -n 5 $(1).log; echo "$(2): timeout after $(GATE_TIMEOUT) s, log $(1).log"; exit 1; \
	elif [ $$rc -ne 0 ] || ! grep -Eq '$(TEST_PASS_RE)' $(1).log; then \
	  tail -n 20 $(1).log; \
	  verdict=$$(grep -E '$(TEST_PASS_RE)|^FATAL:.*FAIL' $(1).log | tail -n 1); \
	  echo "$(2): fail, $$(grep -c '^ERROR:' $(1).log) errors reported by the simulator, bench: $${verdict:-no verdict}, log $(1).log"; \
	  exit 1; \
	fi
	@echo "$(2): pass"
	@touch $(1).ok
endef

# Rules of one variant
# $(1): A or B
define gate_rules
$(GATE_BUILD)/reset/$(1)$(gate_stem_suffix).ok: $(call gate_netlist_dep,$(1)) dv/tb/tb_gate_reset.sv $(GATE_MACRO_FILES)
	@[ -f $(ASAP7_CELL_MODEL_DIR)/$(firstword $(ASAP7_CELL_MODELS)).v ] || { echo "cell models not found in $(ASAP7_CELL_MODEL_DIR): set FLOW_HOME"; exit 1; }
	$$(call gate_run,$(GATE_BUILD)/reset/$(1)$(gate_stem_suffix),gate reset $(1)$(gate_stem_suffix),--top tb_gate_reset $(call gate_sources,$(1)) dv/tb/tb_gate_reset.sv --seed 1 $(GATE_RESET_ARGS))

# The self-test passes only when the run fails on the forced output alone, in that cycle
$(GATE_BUILD)/reset/$(1)$(gate_stem_suffix).self_test.ok: $(call gate_netlist_dep,$(1)) dv/tb/tb_gate_reset.sv $(GATE_MACRO_FILES)
	@mkdir -p $(GATE_BUILD)/reset
	@rm -f $$@
	@echo "gate reset self-test $(1): running, log $$(basename $$@).log"
	@rc=0; timeout -k 10 $(GATE_TIMEOUT) $(POPPY) sim $(GATE_POPPY_FLAGS) --top tb_gate_reset \
	  $(call gate_sources,$(1)) dv/tb/tb_gate_reset.sv --seed 1 $(GATE_SELF_TEST_ARGS) \
	  > $$(basename $$@).log 2>&1 || rc=$$$$?; \
	if [ $$$$rc -eq 1 ] && \
	  grep -q 'FAIL: in cycle $(GATE_SELF_TEST_CYCLE) after reset: unknown control outputs: hold_logical_clock_o$$$$' $$(basename $$@).log && \
	  grep -q 'FAIL: 1 cycles with an unknown control output, the first in cycle $(GATE_SELF_TEST_CYCLE) after reset' $$(basename $$@).log; then \
	  echo "gate reset self-test $(1): pass (the forced X in cycle $(GATE_SELF_TEST_CYCLE) failed the run, exit $$$$rc)"; \
	else \
	  tail -n 20 $$(basename $$@).log; \
	  echo "gate reset self-test $(1): fail (exit $$$$rc; the run must fail on the forced X alone)"; exit 1; \
	fi
	@touch $$@

.PHONY: gate-reset-$(1)
gate-reset-$(1): $(GATE_BUILD)/reset/$(1)$(gate_stem_suffix).self_test.ok .WAIT \
  $(GATE_BUILD)/reset/$(1)$(gate_stem_suffix).ok
endef

$(eval $(call gate_rules,A))
$(eval $(call gate_rules,B))

# Variant B first, then A; one netlist run at a time, since each takes gigabytes
.PHONY: gate-reset
gate-reset: gate-reset-B .WAIT gate-reset-A

# One top-level test on the netlist of GATE_TOP_VARIANT
GATE_TOP_STEM = $(GATE_BUILD)/top/$(GATE_TOP_VARIANT)/$(basename $(notdir $(GATE_TOP_CASE))).s$(GATE_TOP_SEED)$(gate_stem_suffix)

$(GATE_TOP_STEM).ok: $(call gate_netlist_dep,$(GATE_TOP_VARIANT)) $(GATE_TOP_FILES) $(GATE_TOP_CASE) $(GATE_MACRO_FILES)
	@[ -f $(ASAP7_CELL_MODEL_DIR)/$(firstword $(ASAP7_CELL_MODELS)).v ] || { echo "cell models not found in $(ASAP7_CELL_MODEL_DIR): set FLOW_HOME"; exit 1; }
	$(call gate_run,$(GATE_TOP_STEM),gate top $(GATE_TOP_VARIANT) $(notdir $(GATE_TOP_CASE)),--top tb_top -GSURGERY_EN=$(call gate_surgery,$(GATE_TOP_VARIANT)) $(call gate_sources,$(GATE_TOP_VARIANT)) $(GATE_TOP_FILES) --seed $(GATE_TOP_SEED) +seed=$(GATE_TOP_SEED) +scenario=$(GATE_TOP_CASE))

.PHONY: gate-top
gate-top: $(GATE_TOP_STEM).ok
