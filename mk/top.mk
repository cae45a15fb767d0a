# ============================================================================
# top.mk : top-level chip tests in both shipped builds
# ============================================================================

BUILD      ?= build
RTL_F      ?= rtl/nk_rtl.f
VERILATOR  ?= verilator
PYTHON     ?= python3
TOP_BUILD  := $(BUILD)/verify
TOP_SEED   ?= 1

TOP_TB_FILES := dv/model/nk_model_pkg.sv \
                dv/tb/nk_tb_pkg.sv \
                dv/model/nk_sched_model.sv \
                dv/tb/nk_tb_sched_mon.sv \
                dv/tb/nk_tb_clock.sv \
                dv/tb/nk_tb_xgmii_phy.sv \
                dv/tb/nk_tb_gmii_phy.sv \
                dv/tb/nk_tb_axil.sv \
                dv/tb/nk_tb_axi_mem.sv \
                dv/tests/nk_tb_test.sv \
                dv/tb/nk_tb_top.sv

TOP_LOOP_FILES := rtl/nk_pkg.sv \
                  dv/model/nk_model_pkg.sv \
                  dv/tb/nk_tb_pkg.sv \
                  dv/tb/nk_tb_clock.sv \
                  dv/tb/nk_tb_xgmii_phy.sv \
                  dv/tb/nk_tb_gmii_phy.sv \
                  dv/tests/nk_tb_phy_loop.sv

TOP_RTL_FILES = $(shell cat $(RTL_F))

# Testbench code is not held to the RTL lint rules
TOP_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
              --timescale 1ns/1fs -j 2 -Wno-fatal -Wno-lint -Wno-style \
              -Wno-TIMESCALEMOD -CFLAGS -O1

TOP_MIN_PARAMS := -GEN_LEARNING=0 -GEN_HOSTPORT=0 -GEN_RC_POLICING=0 \
                  -GEN_RESIDENCE=0 -GEN_STATISTICS=0

TOP_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +SEED=$(TOP_SEED)

TOP_NAMES := smoke full_load drops link_mc reset regmap policing port_enable

TEST_BINARIES += $(TOP_BUILD)/default/Vnk_tb_top $(TOP_BUILD)/min/Vnk_tb_top \
                 $(TOP_BUILD)/loop/Vnk_tb_phy_loop

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

$(TOP_BUILD)/default/Vnk_tb_top: $(RTL_F) $(TOP_RTL_FILES) $(TOP_TB_FILES)
	@mkdir -p $(TOP_BUILD)/default
	$(VERILATOR) $(TOP_VFLAGS) --top-module nk_tb_top -Mdir $(TOP_BUILD)/default/obj \
	  -o ../Vnk_tb_top -f $(RTL_F) $(TOP_TB_FILES) > $(TOP_BUILD)/default/build.log 2>&1 \
	  || (tail -40 $(TOP_BUILD)/default/build.log; exit 1)

$(TOP_BUILD)/min/Vnk_tb_top: $(RTL_F) $(TOP_RTL_FILES) $(TOP_TB_FILES)
	@mkdir -p $(TOP_BUILD)/min
	$(VERILATOR) $(TOP_VFLAGS) $(TOP_MIN_PARAMS) --top-module nk_tb_top \
	  -Mdir $(TOP_BUILD)/min/obj -o ../Vnk_tb_top -f $(RTL_F) $(TOP_TB_FILES) \
	  > $(TOP_BUILD)/min/build.log 2>&1 || (tail -40 $(TOP_BUILD)/min/build.log; exit 1)

$(TOP_BUILD)/loop/Vnk_tb_phy_loop: $(TOP_LOOP_FILES)
	@mkdir -p $(TOP_BUILD)/loop
	$(VERILATOR) $(TOP_VFLAGS) --top-module nk_tb_phy_loop -Mdir $(TOP_BUILD)/loop/obj \
	  -o ../Vnk_tb_phy_loop $(TOP_LOOP_FILES) > $(TOP_BUILD)/loop/build.log 2>&1 \
	  || (tail -40 $(TOP_BUILD)/loop/build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# One run: simulate, then decode the captures, whose count closes the output
define top_run
	@rm -rf $(3) && mkdir -p $(3)
	-$(1) +TEST=$(2) +OUT=$(3) $(TOP_RUN_FLAGS) > $(3)/sim.log 2>&1
	@grep "FAIL" $(3)/sim.log | head -n 20 || true
	@$(PYTHON) scripts/pcap_check.py $(3) --log $(3)/sim.log
endef

.PHONY: test-top-loop
test-top-loop: $(TOP_BUILD)/loop/Vnk_tb_phy_loop
	$(call top_run,$(TOP_BUILD)/loop/Vnk_tb_phy_loop,loop,$(TOP_BUILD)/loop/run)

define top_test_targets
.PHONY: test-top-$(1) test-top-$(1)-min
test-top-$(1): $(TOP_BUILD)/default/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,$(1),$(TOP_BUILD)/default/$(1))

test-top-$(1)-min: $(TOP_BUILD)/min/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/min/Vnk_tb_top,$(1),$(TOP_BUILD)/min/$(1))

TOP_TESTS += test-top-$(1) test-top-$(1)-min
endef

TOP_TESTS += test-top-loop
$(foreach name,$(TOP_NAMES),$(eval $(call top_test_targets,$(name))))

.PHONY: test-top
test-top: $(TOP_TESTS)

# Frame files are generated and committed; this target rewrites them
.PHONY: top-frames
top-frames:
	$(PYTHON) scripts/gen_frames.py --out dv/tests/cases

# Second seeds: other port clock offsets, random initial state and draws
.PHONY: test-top-full_load-s2 test-top-drops-s2
test-top-full_load-s2: TOP_SEED := 2
test-top-full_load-s2: $(TOP_BUILD)/default/Vnk_tb_top
	$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,full_load,$(TOP_BUILD)/default/full_load-s2)

test-top-drops-s2: TOP_SEED := 2
test-top-drops-s2: $(TOP_BUILD)/default/Vnk_tb_top
	$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,drops,$(TOP_BUILD)/default/drops-s2)

TOP_TESTS += test-top-full_load-s2 test-top-drops-s2
