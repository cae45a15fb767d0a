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
                dv/tb/nk_tb_edge_check.sv \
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

TOP_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# Builds of the chip testbench. A run costs about the same at any table
# size, because every core and port clock edge evaluates the whole chip,
# samples the values of its assertions and counts coverage. Only the start
# is shorter: the free list is linked one cell per core cycle (27 us at
# 16,384 cells), and at 4,096 cells within the 4,096 cycles of the VLAN
# table clear. A short test saves about 8 CPU s on a reduced build and a
# long one 5 to 12%, while a build costs about 700, so a reduced build pays
# only in place of a full-size one. Reduced-min could replace the min build,
# but every test still runs at shipped sizes.
#
# The reduced builds halve NUM_VLS, because nk_queue copies its count of
# every TT queue for the assertions at every edge (about 5% of a full-size
# run). Every VL that the tests send frames on is below 'h800, and the
# model has no VL count. The BE and schedule tables keep their shipped
# sizes, which some tests take from the package.
TOP_REDUCED_PARAMS := -GNUM_CELLS=4096 -GNUM_VLS=2048

TOP_CONFIGS := default min reduced reduced-min

TOP_PARAMS_default     :=
TOP_PARAMS_min         := $(TOP_MIN_PARAMS)
TOP_PARAMS_reduced     := $(TOP_REDUCED_PARAMS)
TOP_PARAMS_reduced-min := $(TOP_REDUCED_PARAMS) $(TOP_MIN_PARAMS)

TOP_BINARIES := $(foreach config,$(TOP_CONFIGS),$(TOP_BUILD)/$(config)/Vnk_tb_top)

# TOP_CONFIG_<target> names the build that a top-level target runs on

# The four lists of the fragments run on these builds. Any of them can be
# set on the command line, for example TOP_MIN_BUILD=reduced-min to time the
# -min tests at reduced sizes.
TOP_FULL_BUILD        ?= default
TOP_REDUCED_BUILD     ?= reduced
TOP_MIN_BUILD         ?= min
TOP_REDUCED_MIN_BUILD ?= reduced-min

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
$(foreach name,$(1),$(eval $(call top_target,$(name),$(TOP_FULL_BUILD),,)))
$(foreach name,$(2),$(eval $(call top_target,$(name),$(TOP_REDUCED_BUILD),,)))
$(foreach name,$(3),$(eval $(call top_target,$(name),$(TOP_MIN_BUILD),-min,)))
$(foreach name,$(4),$(eval $(call top_target,$(name),$(TOP_REDUCED_MIN_BUILD),-min,)))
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

# Seed 11 draws an initial state whose sweep index starts past the one table
# entry of the host port's queue
$(eval $(call top_target,smoke,default,-s11,11))

# Seed 17 draws a host step of -1 ns, which moves local time by -65,537 ns
$(eval $(call top_target,step_load,default,-s17,17))

# Seed 15 draws a step of +39,331 ns that lands 229 ns before a TT window
# start, and the window's frame is committed after the step
$(eval $(call top_target,step_load,default,-s15,15))

# Seed 20 draws a step of +14,825 ns that passes the staging instants of five
# windows of every XGMII port, whose frames are sent or wait a cycle
$(eval $(call top_target,step_load,default,-s20,20))

# Seed 12 draws an initial state in which the first BE frame of GMII port 7
# reaches an empty queue whose head register already holds that frame's cell
$(eval $(call top_target,guard_margin,default,-s12,12))

# Seed 14 once sent a short RC frame 62 ns into a TT window in the first
# cycle of the schedule, from a stale head length in the guard band
$(eval $(call top_target,rc_long_gap,default,-s14,14))

# Seed 15 of the build without the five features once sent a 9,216-byte BE
# frame across a TT window of XGMII port 1, from a stale head length
$(eval $(call top_target,guard_step,min,-min-s15,15))
