# ============================================================================
# gate.mk : gate-level test of the reduced top, outside CI
# ============================================================================

IVERILOG ?= iverilog
VVP      ?= vvp

GATE_DIR      := $(BUILD)/gate
GATE_RESULTS  := $(GATE_DIR)/results/asap7/nickeline/reduced
GATE_NETLIST  := $(GATE_DIR)/nk_top_reduced.v
GATE_GENERIC  := $(GATE_DIR)/nk_top_reduced_generic.il
GATE_SIM      := $(GATE_DIR)/nk_top_reduced_sim.v
GATE_VVP      := $(GATE_DIR)/nk_gate_tb.vvp

GATE_TB := dv/gate/nk_gate_tb.sv dv/gate/nk_gate_macros.v dv/gate/nk_gate_seq_cells.v

# Address-space caps of the simulation steps, in KiB
GATE_IVL_LIMIT ?= 12000000
GATE_VVP_LIMIT ?= 6000000
GATE_VL_LIMIT  ?= 9000000

.PHONY: gate gate-synth gate-sim gate-sim-check gate-x gate-traffic gate-rtl gate-rtl-macros gate-vl

gate: gate-x gate-traffic

gate-synth: $(GATE_NETLIST)

# Libraries and excluded cells of the flow's slow corner (syn/config.mk)
GATE_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIB_FILES := $(addprefix $(GATE_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
GATE_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

GATE_ENV = FLOW_HOME=$(FLOW_HOME) GATE_DIR=$(GATE_DIR) GATE_LIB_FILES="$(GATE_LIB_FILES)" \
           GATE_DONT_USE="$(GATE_DONT_USE)" GATE_CANONICAL=$(GATE_RESULTS)/1_1_yosys_canonicalize.rtlil \
           GATE_GENERIC=$(GATE_GENERIC) GATE_NETLIST=$(GATE_NETLIST)

# The flow's own front end at the reduced sizes (NK_REDUCED in
# syn/config.mk), then its passes flat in two steps of our own. ABC of the
# flow's synth step is started once per module, and ran out of memory flat.
$(GATE_RESULTS)/1_1_yosys_canonicalize.rtlil: $(shell cat $(RTL_F)) syn/config.mk syn/units.mk \
                                              syn/keep_copies.tcl
	@mkdir -p $(GATE_DIR)
	$(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(GATE_DIR) NK_REDUCED=1 $(CURDIR)/$@ \
	  > $(GATE_DIR)/canonicalize.log 2>&1 || (tail -20 $(GATE_DIR)/canonicalize.log; exit 1)
	touch $@

# Both Yosys steps are capped, so that a run out of bounds fails by itself
$(GATE_GENERIC): $(GATE_RESULTS)/1_1_yosys_canonicalize.rtlil syn/gate_synth.tcl
	ulimit -v 12000000; $(GATE_ENV) /usr/bin/time -v -o $(GATE_DIR)/generic_time.txt \
	  $(YOSYS) -l $(GATE_DIR)/generic.log -q -c syn/gate_synth.tcl \
	  || (tail -20 $(GATE_DIR)/generic.log; exit 1)

$(GATE_NETLIST): $(GATE_GENERIC) syn/gate_map.tcl
	ulimit -v 12000000; $(GATE_ENV) GATE_CLOCK_PS=$$(cat $(GATE_RESULTS)/clock_period.txt) \
	  /usr/bin/time -v -o $(GATE_DIR)/map_time.txt \
	  $(YOSYS) -l $(GATE_DIR)/map.log -q -c syn/gate_map.tcl \
	  || (tail -20 $(GATE_DIR)/map.log; exit 1)

# ============================================================================
# Netlist simulation in Icarus
# ============================================================================

# Each combinational cell is replaced by an assignment of its liberty
# function, because Icarus needs about twice the memory for a cell instance.
# Flops and macros stay instances of the models in dv/gate. The run is zero
# delay.
gate-sim: $(GATE_VVP)

$(GATE_SIM): $(GATE_NETLIST) scripts/gate_sim_netlist.py
	/usr/bin/time -v -o $(GATE_DIR)/sim_netlist_time.txt \
	  python3 scripts/gate_sim_netlist.py $(GATE_NETLIST) $@.tmp $(GATE_LIB_FILES) \
	  > $(GATE_DIR)/sim_netlist.log 2>&1 || (cat $(GATE_DIR)/sim_netlist.log; rm -f $@.tmp; exit 1)
	cat $(GATE_DIR)/sim_netlist.log
	mv $@.tmp $@

$(GATE_VVP): $(GATE_SIM) $(GATE_TB)
	ulimit -v $(GATE_IVL_LIMIT); /usr/bin/time -v -o $(GATE_DIR)/compile_time.txt \
	  $(IVERILOG) -g2012 -s nk_gate_tb -o $@ $(GATE_TB) $(GATE_SIM) \
	  > $(GATE_DIR)/compile.log 2>&1 || (tail -n 20 $(GATE_DIR)/compile.log; rm -f $@; exit 1)

# The inlining is proved on a small FIFO netlist mapped the same way, with
# its clock fanned out through copies of 50 flops
GATE_CHECK_DIR := $(GATE_DIR)/check
GATE_CHECK_RTL := rtl/common/nk_ram_pkg.sv rtl/common/nk_reset_sync.sv rtl/common/nk_sync_level.sv \
                  rtl/common/nk_ram_2clk.sv \
                  rtl/common/nk_async_fifo.sv rtl/common/nk_fifo.sv dv/gate/nk_gate_check_top.sv

gate-sim-check: scripts/gate_sim_netlist.py $(GATE_CHECK_RTL) dv/gate/gate_check_map.tcl \
                dv/gate/gate_check_equiv.tcl
	@mkdir -p $(GATE_CHECK_DIR)
	$(GATE_ENV) GATE_CHECK_RTL="$(GATE_CHECK_RTL)" GATE_CHECK_NETLIST=$(GATE_CHECK_DIR)/netlist.v \
	  $(YOSYS) -q -l $(GATE_CHECK_DIR)/map.log -c dv/gate/gate_check_map.tcl \
	  || (tail -20 $(GATE_CHECK_DIR)/map.log; exit 1)
	python3 scripts/gate_sim_netlist.py --clock-group 50 $(GATE_CHECK_DIR)/netlist.v \
	  $(GATE_CHECK_DIR)/sim.v $(GATE_LIB_FILES)
	@grep -q nk_clock_copy_1 $(GATE_CHECK_DIR)/sim.v
	$(GATE_ENV) GATE_CHECK_NETLIST=$(GATE_CHECK_DIR)/netlist.v GATE_CHECK_SIM=$(GATE_CHECK_DIR)/sim.v \
	  GATE_CHECK_DIR=$(GATE_CHECK_DIR) $(YOSYS) -q -l $(GATE_CHECK_DIR)/equiv.log \
	  -c dv/gate/gate_check_equiv.tcl || (tail -20 $(GATE_CHECK_DIR)/equiv.log; exit 1)
	@cat $(GATE_CHECK_DIR)/equiv_status.txt

# From unknown state, out of reset, with every control output checked for
# 1,000 core cycles. The PASS line of the log decides.
gate-x: $(GATE_VVP)
	ulimit -v $(GATE_VVP_LIMIT); /usr/bin/time -v -o $(GATE_DIR)/x_time.txt \
	  $(VVP) -n $(GATE_VVP) +x_only > $(GATE_DIR)/nk_gate_tb_x.log 2>&1; \
	  cat $(GATE_DIR)/nk_gate_tb_x.log
	@grep -q '^nk_gate_tb: PASS$$' $(GATE_DIR)/nk_gate_tb_x.log

# The whole test from unknown state: traffic of every class, the host port
# included, with the control outputs checked throughout
gate-traffic: $(GATE_VVP)
	ulimit -v $(GATE_VVP_LIMIT); /usr/bin/time -v -o $(GATE_DIR)/traffic_time.txt \
	  $(VVP) -n $(GATE_VVP) > $(GATE_DIR)/nk_gate_tb.log 2>&1; cat $(GATE_DIR)/nk_gate_tb.log
	@grep -q '^nk_gate_tb: PASS$$' $(GATE_DIR)/nk_gate_tb.log

# The same test on the RTL at the same sizes, in Verilator. An RTL assertion
# may fail on the random state of the first clock edges, before the resets
# have reached every register, so only those reported after 200 ns count.
gate-rtl: $(GATE_DIR)/rtl/Vnk_gate_tb
	$(GATE_DIR)/rtl/Vnk_gate_tb +verilator+rand+reset+2 +verilator+error+limit+1000 \
	  > $(GATE_DIR)/rtl/nk_gate_tb.log 2>&1; cat $(GATE_DIR)/rtl/nk_gate_tb.log
	@! awk -F'[][]' '/%Error/ && $$2 + 0 > 200000000' $(GATE_DIR)/rtl/nk_gate_tb.log | grep -q .
	@grep -q '^nk_gate_tb: PASS$$' $(GATE_DIR)/rtl/nk_gate_tb.log

$(GATE_DIR)/rtl/Vnk_gate_tb: $(RTL_F) $(shell cat $(RTL_F)) dv/gate/nk_gate_tb.sv
	@mkdir -p $(GATE_DIR)/rtl
	$(VERILATOR) $(TOP_VFLAGS) +define+NK_GATE_RTL --top-module nk_gate_tb \
	  -Mdir $(GATE_DIR)/rtl/obj -o ../Vnk_gate_tb -f $(RTL_F) dv/gate/nk_gate_tb.sv \
	  > $(GATE_DIR)/rtl/build.log 2>&1 || (tail -40 $(GATE_DIR)/rtl/build.log; exit 1)

# The RTL again, with the RAM wrappers tiled into the macro models as in the
# netlist
gate-rtl-macros: $(GATE_DIR)/rtl_macros/Vnk_gate_tb
	$< +verilator+rand+reset+2 +verilator+error+limit+1000 \
	  > $(GATE_DIR)/rtl_macros/nk_gate_tb.log 2>&1; cat $(GATE_DIR)/rtl_macros/nk_gate_tb.log
	@! awk -F'[][]' '/%Error/ && $$2 + 0 > 200000000' $(GATE_DIR)/rtl_macros/nk_gate_tb.log | grep -q .
	@grep -q '^nk_gate_tb: PASS$$' $(GATE_DIR)/rtl_macros/nk_gate_tb.log

$(GATE_DIR)/rtl_macros/Vnk_gate_tb: $(RTL_F) $(shell cat $(RTL_F)) dv/gate/nk_gate_tb.sv \
                                    dv/gate/nk_gate_macros.v
	@mkdir -p $(GATE_DIR)/rtl_macros
	$(VERILATOR) $(TOP_VFLAGS) +define+NK_GATE_RTL +define+NK_RAM_TILED \
	  --top-module nk_gate_tb -Mdir $(GATE_DIR)/rtl_macros/obj -o ../Vnk_gate_tb -f $(RTL_F) \
	  dv/gate/nk_gate_tb.sv dv/gate/nk_gate_macros.v \
	  > $(GATE_DIR)/rtl_macros/build.log 2>&1 || (tail -40 $(GATE_DIR)/rtl_macros/build.log; exit 1)

# The same simulation netlist in Verilator, which starts registers at random
# values and so cannot check X. The long functions of the flat netlist are
# compiled at -O1.
GATE_VL_DIR := $(GATE_DIR)/vl

gate-vl: $(GATE_VL_DIR)/Vnk_gate_tb
	/usr/bin/time -v -o $(GATE_VL_DIR)/sim_time.txt $(GATE_VL_DIR)/Vnk_gate_tb \
	  +verilator+rand+reset+2 > $(GATE_VL_DIR)/nk_gate_tb.log 2>&1; cat $(GATE_VL_DIR)/nk_gate_tb.log
	@grep -q '^nk_gate_tb: PASS$$' $(GATE_VL_DIR)/nk_gate_tb.log

$(GATE_VL_DIR)/Vnk_gate_tb: $(GATE_SIM) $(GATE_TB)
	@mkdir -p $(GATE_VL_DIR)
	ulimit -v $(GATE_VL_LIMIT); /usr/bin/time -v -o $(GATE_VL_DIR)/build_time.txt \
	  $(VERILATOR) $(TOP_VFLAGS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" --top-module nk_gate_tb \
	  -Mdir $(GATE_VL_DIR)/obj -o ../Vnk_gate_tb $(GATE_TB) $(GATE_SIM) \
	  > $(GATE_VL_DIR)/build.log 2>&1 || (tail -40 $(GATE_VL_DIR)/build.log; exit 1)
