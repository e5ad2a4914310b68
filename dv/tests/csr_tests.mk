# Health and CSR unit tests

CSR_REGS_PKG := $(BUILD)/gen/psc_tb_csr_regs_pkg.sv
CSR_TB_FILES := rtl/psc_health_csr.f $(CSR_REGS_PKG) dv/tb/psc_tb_csr_pkg.sv dv/tb/tb_health_csr.sv

# Write the bench's register constants from the register header
$(CSR_REGS_PKG): sw/psc_regs.h dv/tb/gen_csr_regs.py
	@mkdir -p $(@D)
	@python3 dv/tb/gen_csr_regs.py --header sw/psc_regs.h --out $@

# Directed cases, then random accesses and events with resets, in both variants
TESTS += health_csr_a
health_csr_a_TOP := tb_health_csr
health_csr_a_FILES := $(CSR_TB_FILES)
health_csr_a_PARAMS := SURGERY_EN=1
health_csr_a_ARGS := +accesses=4000 +reset_every=1500
health_csr_a_SEEDS := 1 2 3
health_csr_a_DEPS := $(CSR_REGS_PKG)

TESTS += health_csr_b
health_csr_b_TOP := tb_health_csr
health_csr_b_FILES := $(CSR_TB_FILES)
health_csr_b_PARAMS := SURGERY_EN=0
health_csr_b_ARGS := +accesses=4000 +reset_every=1500
health_csr_b_SEEDS := 1 2 3
health_csr_b_DEPS := $(CSR_REGS_PKG)

# Random accesses only, long and without resets
TESTS += health_csr_soak
health_csr_soak_TOP := tb_health_csr
health_csr_soak_FILES := $(CSR_TB_FILES)
health_csr_soak_PARAMS := SURGERY_EN=1
health_csr_soak_ARGS := +tests=random +accesses=20000 +reset_every=0
health_csr_soak_SEEDS := 4 5
health_csr_soak_DEPS := $(CSR_REGS_PKG)

# The Verilator build compiles the generated package too
$(foreach t,health_csr_a health_csr_b health_csr_soak,$(BUILD)/test/verilator/$(t)/sim): $(CSR_REGS_PKG)
