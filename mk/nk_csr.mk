# ============================================================================
# nk_csr.mk : register block unit test
# ============================================================================

UNIT_TESTS += test-nk_csr

NK_CSR_BUILD := $(BUILD)/nk_csr
NK_CSR_RTL   := $(shell grep -E '^rtl/(common/nk_ram|common/nk_fifo|nk_pkg|nk_csr)' $(RTL_F))
NK_CSR_TB    := dv/unit/nk_csr/tb_nk_csr.sv

NK_CSR_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                 -Wall -Wno-fatal -Wno-UNUSEDPARAM -O2 -CFLAGS -O1 -j 2

$(NK_CSR_BUILD)/Vtb_nk_csr: $(NK_CSR_RTL) $(NK_CSR_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_CSR_VFLAGS) --top-module tb_nk_csr --Mdir $(@D) \
	  $(NK_CSR_RTL) $(NK_CSR_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; echo "0 passed, 1 failed"; exit 1)

# A run that stops on an assertion prints no count and adds one failure
.PHONY: test-nk_csr
test-nk_csr: $(NK_CSR_BUILD)/Vtb_nk_csr
	@$(NK_CSR_BUILD)/Vtb_nk_csr +verilator+rand+reset+2 +verilator+quiet +seed=1 \
	  > $(NK_CSR_BUILD)/test.log 2>&1; status=$$?; \
	  grep -v '^- .*Verilog \$$finish' $(NK_CSR_BUILD)/test.log > $(NK_CSR_BUILD)/result.log; \
	  cat $(NK_CSR_BUILD)/result.log; \
	  if ! tail -n 1 $(NK_CSR_BUILD)/result.log | grep -q '^[0-9]* passed, [0-9]* failed$$'; then \
	    echo "0 passed, 1 failed"; exit 1; fi; \
	  test $$status -eq 0 && tail -n 1 $(NK_CSR_BUILD)/result.log | grep -q '^[0-9]* passed, 0 failed$$'
