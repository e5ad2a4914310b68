# Layout of the units of psc_top in the stock OpenROAD flow, and their equivalence (outside CI)

LAYPNR ?= laypnr
EQCHECK ?= eqcheck

PNR_BUILD = $(BUILD)/pnr
PNR_CONFIG ?= syn/config.mk
PNR_REPORT_TCL := syn/layout_report.tcl

# Units of psc_top, smallest first, and the one of make pnr-unit
PNR_UNITS ?= psc_health_csr psc_cmd_ctrl psc_link_rx psc_frame_out psc_win_sched psc_det_build \
  psc_win_store psc_seam_decoder psc_tile_decoder
PNR_UNIT ?= psc_health_csr

# Threads of one layout, and wall-clock limits of one layout and one proof, in seconds
PNR_CORES ?= 4
PNR_TIMEOUT ?= 14400
PNR_EQ_TIMEOUT ?= 7200

# Liberty files of a corner, SS or FF, as the platform gives them to the flow
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
pnr_corner_libs = $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_,AO_RVT_$(1)_nldm_211120.lib.gz \
  INVBUF_RVT_$(1)_nldm_220122.lib.gz OA_RVT_$(1)_nldm_211120.lib.gz SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
  SEQ_RVT_$(1)_nldm_220123.lib) $(foreach m,$(ASAP7_MACRO_LIBS),$(ASAP7_DIR)/lib/NLDM/$(m).lib)

# Sources of the unit's reference: the top's list without checkers and bindings, as synthesized
PNR_EQ_SOURCES = $(addprefix $(dir $(SYNTH_FLIST)),$(filter-out %_checker.sv %_bind.sv, \
  $(shell sed -e 's|//.*||' $(SYNTH_FLIST))))

# Unit of the proof's self-test
PNR_EQ_SELF_TEST_UNIT ?= psc_health_csr

define pnr_check_tools
	@[ -n "$(FLOW_HOME)" ] && [ -f $(FLOW_HOME)/Makefile ] || { echo "FLOW_HOME does not name the ORFS flow folder"; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "$(LAYPNR) not found on PATH: layout cannot run"; exit 1; }
endef

# Layout, report and proof of one unit
# $(1): module
define pnr_rules
$(PNR_BUILD)/$(1)/route.ok: $(SYNTH_BUILD)/unit/$(1)/summary.txt $(PNR_CONFIG) $(SYNTH_UNIT_SDC)
	$(pnr_check_tools)
	@rm -rf $(PNR_BUILD)/$(1)/flow $$@
	@mkdir -p $(PNR_BUILD)/$(1)/flow
	@echo "pnr $(1): stock flow to route with laypnr, $(PNR_CORES) threads, log $(PNR_BUILD)/$(1)/flow.log"
	@start=$$$$(date +%s); rc=0; \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout -k 30 $(PNR_TIMEOUT) /usr/bin/time -v -o $(PNR_BUILD)/$(1)/flow.time \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_BUILD)/unit/$(1)/$(1).v) WORK_HOME=$(abspath $(PNR_BUILD)/$(1)/flow) \
	  OPENROAD_EXE=$$$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) route \
	  > $(PNR_BUILD)/$(1)/flow.log 2>&1 || rc=$$$$?; \
	memory=$$$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(PNR_BUILD)/$(1)/flow.time 2> /dev/null); \
	echo "pnr $(1): flow exit $$$$rc after $$$$(( $$$$(date +%s) - start )) s, peak memory $$$${memory:-unknown} kB"; \
	if [ $$$$rc -ne 0 ]; then tail -n 30 $(PNR_BUILD)/$(1)/flow.log; exit 1; fi
	@touch $$@

# Extract the routed wires once and write the routed netlist
$(PNR_BUILD)/$(1)/report/routed.v: $(PNR_BUILD)/$(1)/route.ok $(PNR_REPORT_TCL)
	$(pnr_check_tools)
	@rm -rf $(PNR_BUILD)/$(1)/report
	@mkdir -p $(PNR_BUILD)/$(1)/report
	$$(call pnr_report_step,$(1),extract)

# Time each corner on the extracted wires, then check every figure; the figures stay in the
# report folder when one misses
$(PNR_BUILD)/$(1)/summary.txt: $(PNR_BUILD)/$(1)/report/routed.v tools/pnr_report.py
	$$(call pnr_report_step,$(1),WC,$(call pnr_corner_libs,SS))
	$$(call pnr_report_step,$(1),BC,$(call pnr_corner_libs,FF))
	@python3 tools/pnr_report.py --unit $(1) --flow $(PNR_BUILD)/$(1)/flow --dir $(PNR_BUILD)/$(1)/report \
	  --out $(PNR_BUILD)/$(1)/report/figures.txt
	@cp $(PNR_BUILD)/$(1)/report/figures.txt $$@

# Prove the routed netlist equal to the unit's RTL. eqcheck refuses inputs in its working folder
# and paths through links, so the inputs are copied one folder below it.
$(PNR_BUILD)/$(1)/eq/eq.ok: $(PNR_BUILD)/$(1)/report/routed.v $(RTL_FILES) $(SYNTH_LIBS)
	$$(call pnr_eq_run,$(1),$(PNR_BUILD)/$(1)/eq,$(PNR_BUILD)/$(1)/report/routed.v,0)
	@touch $$@

endef

# One step of the layout report in laypnr
# $(1): module, $(2): step, $(3): Liberty files of a corner
define pnr_report_step
	@echo "pnr $(1): report step $(2), log $(PNR_BUILD)/$(1)/report/$(2).log"
	@PSC_LAYOUT_STEP=$(2) PSC_LAYOUT_LIBS="$(strip $(3))" \
	  PSC_LAYOUT_RESULTS=$(abspath $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base) \
	  PSC_LAYOUT_OUT=$(abspath $(PNR_BUILD)/$(1)/report) PSC_LAYOUT_PLATFORM=$(ASAP7_DIR) \
	  timeout -k 10 $(PNR_TIMEOUT) $(LAYPNR) -exit -threads $(PNR_CORES) $(PNR_REPORT_TCL) \
	  > $(PNR_BUILD)/$(1)/report/$(2).log 2>&1 || \
	  { tail -n 20 $(PNR_BUILD)/$(1)/report/$(2).log; echo "pnr $(1): report step $(2) failed"; exit 1; }
endef

# One proof: reference of the RTL, job and eqcheck, which must end with the given exit code
# $(1): module, $(2): folder, $(3): netlist, $(4): expected exit code
define pnr_eq_run
	@command -v $(EQCHECK) > /dev/null || { echo "$(EQCHECK) not found on PATH: the proof cannot run"; exit 1; }
	@rm -rf $(2)
	@mkdir -p $(2)/in
	@echo "pnr eq $(1): reference of the RTL, log $(2)/ref.log"
	@$(GATESYN) ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) -D PSC_ASAP7_MACROS --ignore-assertions \
	  -o $(2)/in/ref.v --findings $(2)/in/findings.txt $(PNR_EQ_SOURCES) > $(2)/ref.log 2>&1 || \
	  { tail -n 20 $(2)/ref.log; echo "pnr eq $(1): reference failed"; exit 1; }
	@findings=$$(grep -Ev '^(file|module|wire) ' $(2)/in/findings.txt || true); \
	if [ -n "$$findings" ]; then echo "pnr eq $(1): reference findings, proved under golden_x: free all the same:"; \
	  echo "$$findings" | sed 's/^/  /'; fi
	@cp $(3) $(2)/in/net.v
	@cp -r $(SYNTH_BUILD)/unit/$(1)/stages $(2)/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach l,$(SYNTH_LIBS),'$(abspath $(l))'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  echo "budget_wall_s: $(PNR_EQ_TIMEOUT)"; \
	  echo "threads: $(PNR_CORES)"; } > $(2)/job.yaml
	@echo "pnr eq $(1): eqcheck on $(notdir $(3)), log $(2)/eqcheck.log"
	@start=$$(date +%s); rc=0; \
	cd $$(realpath $(2)) && timeout -k 30 $$(( $(PNR_EQ_TIMEOUT) + 300 )) $(EQCHECK) --config job.yaml \
	  > run.log 2>&1 || rc=$$?; \
	verdict=$$(grep -o 'Verdict: [A-Z -]*(exit [0-9]*)' run.log | tail -n 1 || true); \
	echo "pnr eq $(1): exit $$rc after $$(( $$(date +%s) - start )) s, $${verdict:-no verdict}"; \
	if [ $$rc -ne $(4) ]; then tail -n 20 run.log; echo "pnr eq $(1): fail, exit $(4) was needed"; exit 1; fi
endef

comma := ,
space := $(empty) $(empty)

$(foreach u,$(PNR_UNITS),$(eval $(call pnr_rules,$(u))))

# Self-test of the proof: the routed netlist of one unit with its first output buffer turned into an
# inverter, which the check must find unequal
PNR_EQ_SELF_TEST = $(PNR_BUILD)/eq_self_test/$(PNR_EQ_SELF_TEST_UNIT)
$(PNR_EQ_SELF_TEST)/eq.ok: $(PNR_BUILD)/$(PNR_EQ_SELF_TEST_UNIT)/report/routed.v $(RTL_FILES) $(SYNTH_LIBS)
	@mkdir -p $(dir $@)
	@awk 'BEGIN { done = 0 } !done && /^ *BUFx[0-9a-z]*_ASAP7_75t_R output[0-9]* \(/ { sub(/BUFx[0-9a-z]*_ASAP7_75t_R/, "INVx2_ASAP7_75t_R"); done = 1 } { print } END { exit !done }' \
	  $(PNR_BUILD)/$(PNR_EQ_SELF_TEST_UNIT)/report/routed.v > $(dir $@)changed.v || \
	  { echo "pnr eq self-test: no output buffer found to change"; exit 1; }
	$(call pnr_eq_run,$(PNR_EQ_SELF_TEST_UNIT),$(PNR_EQ_SELF_TEST)/eq,$(dir $@)changed.v,1)
	@echo "pnr eq self-test: pass (the inverted output was found unequal)"
	@touch $@

# Stamps of every unit, one layout at a time
PNR_SUMMARIES := $(foreach u,$(PNR_UNITS),$(PNR_BUILD)/$(u)/summary.txt)
PNR_EQ_STAMPS := $(PNR_EQ_SELF_TEST)/eq.ok $(foreach u,$(PNR_UNITS),$(PNR_BUILD)/$(u)/eq/eq.ok)
pnr_one_at_a_time = $(foreach s,$(1),$(s) .WAIT)
