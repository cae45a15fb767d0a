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

# gcc's alias walk grows with the square of a function's length, and took 70%
# of the compile time of the model's longest functions. With its queries
# capped, such a file compiled in 17 CPU s instead of 65, into nearly the same
# code (a few register choices differ).
TOP_CFLAGS := -CFLAGS --param=sccvn-max-alias-queries-per-access=50 \
              -CFLAGS --param=dse-max-alias-queries-per-store=32

TOP_MIN_PARAMS := -GEN_LEARNING=0 -GEN_HOSTPORT=0 -GEN_RC_POLICING=0 \
                  -GEN_RESIDENCE=0 -GEN_STATISTICS=0

TOP_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +SEED=$(TOP_SEED)

# Builds of the chip testbench. Every run starts with the free list linked
# one cell per core cycle, which takes 27 us of simulated time at 16,384
# cells. The reduced builds have 4,096 cells, linked in the same 4,096 cycles
# in which the VLAN table is cleared, so smaller tables would start no sooner,
# and they keep every table at full size. A short test took 13 CPU s less
# there, while a build takes about 1,100, so a reduced build pays only where
# it replaces a full-size one. A test moves to one, through the lists of its
# fragment, once it passes there with the same checks.
TOP_REDUCED_PARAMS := -GNUM_CELLS=4096

TOP_CONFIGS := default min reduced reduced-min

TOP_PARAMS_default     :=
TOP_PARAMS_min         := $(TOP_MIN_PARAMS)
TOP_PARAMS_reduced     := $(TOP_REDUCED_PARAMS)
TOP_PARAMS_reduced-min := $(TOP_REDUCED_PARAMS) $(TOP_MIN_PARAMS)

TOP_BINARIES := $(foreach config,$(TOP_CONFIGS),$(TOP_BUILD)/$(config)/Vnk_tb_top)

# TOP_CONFIG_<target> names the build that a top-level target runs on

TEST_BINARIES += $(TOP_BUILD)/loop/Vnk_tb_phy_loop

# Every build follows every test and model include
TOP_INCLUDES = $(wildcard dv/tests/*.svh dv/model/*.svh)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

define top_build
$(TOP_BUILD)/$(1)/Vnk_tb_top: $(RTL_F) $$(TOP_RTL_FILES) $(TOP_TB_FILES) $$(TOP_INCLUDES)
	@mkdir -p $(TOP_BUILD)/$(1)
	$$(VERILATOR) $$(TOP_VFLAGS) $$(TOP_CFLAGS) $(TOP_PARAMS_$(1)) --top-module nk_tb_top \
	  -Mdir $(TOP_BUILD)/$(1)/obj -o ../Vnk_tb_top -f $(RTL_F) $(TOP_TB_FILES) \
	  > $(TOP_BUILD)/$(1)/build.log 2>&1 || (tail -40 $(TOP_BUILD)/$(1)/build.log; exit 1)
endef

$(foreach config,$(TOP_CONFIGS),$(eval $(call top_build,$(config))))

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

# $(1) test name, $(2) build, $(3) target suffix, $(4) seed. The binaries of
# the targets defined here are built by make prebuild.
define top_target
.PHONY: test-top-$(1)$(3)
$(if $(4),test-top-$(1)$(3): TOP_SEED := $(4))
test-top-$(1)$(3): $(TOP_BUILD)/$(2)/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/$(2)/Vnk_tb_top,$(1),$(TOP_BUILD)/$(2)/$(1)$(3))

TOP_TESTS += test-top-$(1)$(3)
TEST_BINARIES += $(TOP_BUILD)/$(2)/Vnk_tb_top
TOP_CONFIG_test-top-$(1)$(3) := $(2)
endef

# $(1) names on the full-size build, $(2) names on the reduced build, $(3)
# and $(4) names on the full-size and reduced builds without the five
# features
define top_targets
$(foreach name,$(1),$(eval $(call top_target,$(name),default,,)))
$(foreach name,$(2),$(eval $(call top_target,$(name),reduced,,)))
$(foreach name,$(3),$(eval $(call top_target,$(name),min,-min,)))
$(foreach name,$(4),$(eval $(call top_target,$(name),reduced-min,-min,)))
endef

TOP_TESTS += test-top-loop

TOP_FULL_NAMES        := smoke full_load drops link_mc reset regmap policing port_enable
TOP_REDUCED_NAMES     :=
TOP_MIN_NAMES         := smoke full_load drops link_mc reset regmap policing port_enable
TOP_REDUCED_MIN_NAMES :=

$(eval $(call top_targets,$(TOP_FULL_NAMES),$(TOP_REDUCED_NAMES),$(TOP_MIN_NAMES),$(TOP_REDUCED_MIN_NAMES)))

# Frame files are generated and committed; this target rewrites them
.PHONY: top-frames
top-frames:
	$(PYTHON) scripts/gen_frames.py --out dv/tests/cases

# Second seeds: other port clock offsets, random initial state and draws
$(eval $(call top_target,full_load,default,-s2,2))
$(eval $(call top_target,drops,default,-s2,2))
