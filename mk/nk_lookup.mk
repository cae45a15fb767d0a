# ============================================================================
# nk_lookup.mk : nk_lookup unit test
# ============================================================================

UNIT_TESTS += test-nk_lookup

NK_LOOKUP_BUILD := build/nk_lookup
NK_LOOKUP_RTL   := rtl/common/nk_ram_pkg.sv rtl/common/nk_ram_sp_macro.sv \
                   rtl/common/nk_ram_rf_macro.sv rtl/common/nk_ram_1r1w.sv \
                   rtl/common/nk_fifo.sv rtl/nk_pkg.sv rtl/nk_classify_pkg.sv \
                   rtl/nk_be_hash.sv rtl/nk_lookup_be.sv rtl/nk_lookup.sv
NK_LOOKUP_TB    := dv/unit/nk_lookup/nk_lookup_model_pkg.sv dv/unit/nk_lookup/nk_lookup_tb.sv
NK_LOOKUP_SEED  ?= 1

# Verilator closes the run with its own $finish line, which is left out so
# that the count of checks is the last line; a missing count is a failure

.PHONY: test-nk_lookup
test-nk_lookup:
	mkdir -p $(NK_LOOKUP_BUILD)
	verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
	  --x-initial unique --x-assign unique -O2 -CFLAGS -O1 \
	  --Mdir $(NK_LOOKUP_BUILD)/obj --top-module nk_lookup_tb \
	  $(NK_LOOKUP_RTL) $(NK_LOOKUP_TB) > $(NK_LOOKUP_BUILD)/build.log 2>&1 \
	  || (tail -40 $(NK_LOOKUP_BUILD)/build.log; exit 1)
	@$(NK_LOOKUP_BUILD)/obj/Vnk_lookup_tb +verilator+rand+reset+2 +verilator+quiet \
	  +seed=$(NK_LOOKUP_SEED) > $(NK_LOOKUP_BUILD)/test.log 2>&1; status=$$?; \
	  grep -v '^- .*Verilog \$$finish' $(NK_LOOKUP_BUILD)/test.log > $(NK_LOOKUP_BUILD)/result.log; \
	  cat $(NK_LOOKUP_BUILD)/result.log; test $$status -eq 0 \
	  && tail -n 1 $(NK_LOOKUP_BUILD)/result.log | grep -q '^[0-9]* passed, 0 failed$$'
