# Synthesis and timing of psc_top on ASAP7

SYNTH_BUILD = $(BUILD)/synth
SYNTH_FLIST ?= rtl/psc_top.f
SYNTH_SDC ?= syn/psc_top.sdc
SYNTH_SETTINGS ?= syn/psc_cells.tcl
SYNTH_TIMEOUT ?= 1800

# Slow corner, regular threshold voltage
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_LIBS := asap7sc7p5t_SEQ_RVT_SS_nldm_220123 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_OA_RVT_SS_nldm_211120 \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120
ASAP7_MACRO_LIBS := fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64

# Cell libraries first, because the first sets the time unit (ps); the macros' is in ns
SYNTH_LIBS = $(foreach l,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS),$(SYNTH_BUILD)/lib/$(l).lib)

SYNTH_VARIANTS := A B
SYNTH_STAMPS := $(foreach v,$(SYNTH_VARIANTS),$(SYNTH_BUILD)/$(v)/summary.txt)

# Copy a platform Liberty file, unpacked where it comes packed
$(SYNTH_BUILD)/lib/%.lib:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set: it names the ORFS flow folder that holds the ASAP7 platform"; exit 1; }
	@mkdir -p $(dir $@)
	@if [ -f $(ASAP7_LIB_DIR)/$*.lib.gz ]; then gunzip -c $(ASAP7_LIB_DIR)/$*.lib.gz > $@.tmp; \
	elif [ -f $(ASAP7_LIB_DIR)/$*.lib ]; then cp $(ASAP7_LIB_DIR)/$*.lib $@.tmp; \
	else echo "Liberty file $* not found in $(ASAP7_LIB_DIR)"; exit 1; fi
	@mv $@.tmp $@

# Synthesize one variant, then check its log and reports and print the summary
# $(1): variant, $(2): SURGERY_EN
define synth_rules
$(SYNTH_BUILD)/$(1)/summary.txt: $(RTL_FILES) $(SYNTH_SDC) $(SYNTH_SETTINGS) tools/psc_synth.tcl tools/psc_file_list.tcl \
  tools/synth_report.py $(SYNTH_LIBS)
	@command -v $(GATESYN) > /dev/null || { echo "$(GATESYN) not found on PATH: synthesis cannot run"; exit 1; }
	@rm -rf $(SYNTH_BUILD)/$(1)
	@mkdir -p $(SYNTH_BUILD)/$(1)
	@echo "synth $(1): gatesyn on psc_top, SURGERY_EN=$(2), log $(SYNTH_BUILD)/$(1)/synth.log"
	@start=$$$$(date +%s); rc=0; \
	timeout -k 10 $(SYNTH_TIMEOUT) $(GATESYN) tools/psc_synth.tcl $(SYNTH_BUILD)/$(1) $(2) $(SYNTH_FLIST) \
	  $(SYNTH_SDC) $(SYNTH_SETTINGS) $(SYNTH_LIBS) > $(SYNTH_BUILD)/$(1)/synth.log 2>&1 || rc=$$$$?; \
	echo "synth $(1): gatesyn exit $$$$rc after $$$$(( $$$$(date +%s) - start )) s"; \
	if [ $$$$rc -ne 0 ]; then tail -n 30 $(SYNTH_BUILD)/$(1)/synth.log; exit 1; fi
	@python3 tools/synth_report.py --variant $(1) --surgery $(2) --dir $(SYNTH_BUILD)/$(1) \
	  --out $$@.tmp
	@mv $$@.tmp $$@
endef

$(eval $(call synth_rules,A,1))
$(eval $(call synth_rules,B,0))

# Synthesis of one unit alone, with the settings of the top and four threads; the folder of a
# unit is named by its module
SYNTH_UNIT ?= psc_tile_decoder
SYNTH_UNIT_SDC ?= syn/psc_unit.sdc
# Parameters of the unit's top as NAME=VALUE words, such as SURGERY_EN=0 for variant B; a run
# with other parameters than the last one needs a build folder of its own
SYNTH_UNIT_PARAMS ?=
SYNTH_UNIT_STAMP = $(SYNTH_BUILD)/unit/$(SYNTH_UNIT)/summary.txt

$(SYNTH_BUILD)/unit/%/summary.txt: $(RTL_FILES) $(SYNTH_UNIT_SDC) $(SYNTH_SETTINGS) tools/psc_synth_unit.tcl tools/psc_file_list.tcl \
  tools/synth_report.py $(SYNTH_LIBS)
	@command -v $(GATESYN) > /dev/null || { echo "$(GATESYN) not found on PATH: synthesis cannot run"; exit 1; }
	@rm -rf $(dir $@)
	@mkdir -p $(dir $@)
	@echo "synth $*: gatesyn on $* alone, log $(dir $@)synth.log"
	@start=$$(date +%s); rc=0; \
	PSC_SYNTH_UNIT_PARAMS="$(SYNTH_UNIT_PARAMS)" timeout -k 10 $(SYNTH_TIMEOUT) $(GATESYN) tools/psc_synth_unit.tcl $(dir $@) $* $(SYNTH_FLIST) \
	  $(SYNTH_UNIT_SDC) $(SYNTH_SETTINGS) $(SYNTH_LIBS) > $(dir $@)synth.log 2>&1 || rc=$$?; \
	echo "synth $*: gatesyn exit $$rc after $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -ne 0 ]; then tail -n 30 $(dir $@)synth.log; exit 1; fi
	@python3 tools/synth_report.py --unit $* --dir $(dir $@) --out $@.tmp
	@mv $@.tmp $@
