# ============================================================================
# regs.mk : register header check against the packages
# ============================================================================

UNIT_TESTS += test-regs

REGS_HEADER   := sw/nk_regs.h
REGS_PACKAGES := rtl/nk_pkg.sv rtl/nk_csr_pkg.sv

.PHONY: test-regs

test-regs:
	$(PYTHON) scripts/check_regs.py $(REGS_HEADER) $(REGS_PACKAGES)
