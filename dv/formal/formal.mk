# Formal proofs of the small configuration

SBY ?= sby
FORMAL_PROOFS ?= layout commit frame uf_union uf
FORMAL_TIMEOUT ?= 900
FORMAL_DIR := $(abspath $(BUILD))/formal
FORMAL_FILES := $(wildcard dv/formal/*.sv dv/formal/*.sby)

# Run one proof; only a PASS from every engine counts, and the log keeps the solver's account
$(FORMAL_DIR)/%.ok: $(RTL_FILES) $(FORMAL_FILES)
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$* $@
	@echo "formal $*: running"
	@start=$$(date +%s); rc=0; \
	(cd dv/formal && TMPDIR=/tmp timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f $*.sby -d $(FORMAL_DIR)/$*) \
	  > $(FORMAL_DIR)/$*.log 2>&1 || rc=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	mode=$$(sed -n 's/^mode //p' dv/formal/$*.sby); depth=$$(sed -n 's/^depth //p' dv/formal/$*.sby); \
	engine=$$(sed -n '/^\[engines\]/{n;p}' dv/formal/$*.sby); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$*.log; then \
	  if [ "$$mode" = prove ]; then kind="unbounded proof"; else kind="bounded to $$depth cycles"; fi; \
	  echo "formal $*: pass ($$kind, $$engine, $$elapsed s)"; \
	else \
	  grep -E 'summary|DONE|ERROR' $(FORMAL_DIR)/$*.log | tail -n 12; \
	  if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then what=timeout; else what=fail; fi; \
	  echo "formal $*: $$what (exit $$rc, $$elapsed s, log $(FORMAL_DIR)/$*.log)"; exit 1; \
	fi
	@touch $@

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))
$(foreach p,$(FORMAL_PROOFS),$(eval formal-$(p): $(FORMAL_DIR)/$(p).ok))

# Proofs that fail or do not finish for a listed known issue run alone and stay out of the gate
FORMAL_KNOWN_FAILING ?= uf
FORMAL_GATE := $(filter-out $(FORMAL_KNOWN_FAILING),$(FORMAL_PROOFS))

formal: $(foreach p,$(FORMAL_GATE),$(FORMAL_DIR)/$(p).ok)
	@for p in $(FORMAL_KNOWN_FAILING); do \
	  echo "formal $$p: known failing, not run here (doc/known_issues.rst, make formal-$$p)"; \
	done
	$(call ci_done,$@,$^)
