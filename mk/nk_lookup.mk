# ============================================================================
# nk_lookup.mk : nk_lookup unit test
# ============================================================================

UNIT_TESTS += test-nk_lookup

NK_LOOKUP_BUILD := $(BUILD)/nk_lookup
NK_LOOKUP_RTL   := rtl/common/nk_ram_pkg.sv rtl/common/nk_ram_sp_macro.sv \
                   rtl/common/nk_ram_rf_macro.sv rtl/common/nk_ram_1r1w.sv \
                   rtl/common/nk_ram_2clk.sv \
                   rtl/common/nk_fifo.sv rtl/nk_pkg.sv rtl/nk_classify_pkg.sv \
                   rtl/nk_be_hash.sv rtl/nk_lookup_be.sv rtl/nk_lookup.sv
NK_LOOKUP_TB    := dv/unit/nk_lookup/nk_lookup_model_pkg.sv dv/unit/nk_lookup/nk_lookup_tb.sv
NK_LOOKUP_SEED  ?= 1

NK_LOOKUP_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
                    --x-initial unique --x-assign unique -O2 -j 2

NK_LOOKUP_PARAMS_default :=
NK_LOOKUP_PARAMS_min     := -GEN_LEARNING=0

$(NK_LOOKUP_BUILD)/%/Vnk_lookup_tb: $(NK_LOOKUP_RTL) $(NK_LOOKUP_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_LOOKUP_VFLAGS) $(COVERAGE_UNIT_VFLAGS) \
	  $(NK_LOOKUP_PARAMS_$*) --Mdir $(@D) --top-module nk_lookup_tb \
	  $(NK_LOOKUP_RTL) $(NK_LOOKUP_TB) > $(NK_LOOKUP_BUILD)/$*.build.log 2>&1 \
	  || { tail -40 $(NK_LOOKUP_BUILD)/$*.build.log; exit 1; }

# The default build and the build without learning are run. Verilator closes
# each run with its own $finish line, which is left out, and the last line
# sums the two counts. A run without a count, or a failing run, fails.

.PHONY: test-nk_lookup
test-nk_lookup: $(NK_LOOKUP_BUILD)/default/Vnk_lookup_tb $(NK_LOOKUP_BUILD)/min/Vnk_lookup_tb
	$(call coverage_clear,nk_lookup*)
	@fail=0; for build in default min; do \
	  echo "nk_lookup $$build build:"; \
	  name=nk_lookup; test $$build = min && name=nk_lookup-min; \
	  $(NK_LOOKUP_BUILD)/$$build/Vnk_lookup_tb +verilator+rand+reset+2 +verilator+quiet \
	    +seed=$(NK_LOOKUP_SEED) $(call coverage_file,$$name) \
	    > $(NK_LOOKUP_BUILD)/$$build.log 2>&1 || fail=1; \
	  grep -v '^- .*Verilog \$$finish' $(NK_LOOKUP_BUILD)/$$build.log \
	    > $(NK_LOOKUP_BUILD)/$$build.result; \
	  cat $(NK_LOOKUP_BUILD)/$$build.result; \
	  tail -n 1 $(NK_LOOKUP_BUILD)/$$build.result | grep -q '^[0-9]* passed, [0-9]* failed$$' || fail=1; \
	done; \
	cat $(NK_LOOKUP_BUILD)/default.result $(NK_LOOKUP_BUILD)/min.result \
	  | awk '/^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3; n++ } \
	    END { if (n != 2) f += 2 - n; printf "%d passed, %d failed\n", p, f; exit (f != 0) }' \
	  && test $$fail -eq 0
