# ============================================================================
# gate.mk : gate-level test of the reduced top, outside CI
# ============================================================================

IVERILOG ?= iverilog
VVP      ?= vvp

GATE_DIR      := $(BUILD)/gate
GATE_RESULTS  := $(GATE_DIR)/results/asap7/nickeline/reduced
GATE_NETLIST  := $(GATE_DIR)/nk_top_reduced.v
GATE_GENERIC  := $(GATE_DIR)/nk_top_reduced_generic.il
GATE_LOG      := $(GATE_DIR)/nk_gate_tb.log

# The PDK's own cell models, read in place
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    := $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
                 asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
                 asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)

GATE_TB := dv/gate/nk_gate_tb.sv dv/gate/nk_gate_macros.v

# The X check runs in Icarus and the traffic in Verilator on the same
# netlist. GATE_X_ARGS= runs the traffic in Icarus as well.
GATE_X_ARGS ?= +x_only

.PHONY: gate gate-synth gate-x gate-rtl gate-vl

gate: gate-x gate-vl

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

# The flow's own front end at the sizes of the test network (NK_REDUCED in
# syn/config.mk), then its passes flat in two steps of our own. ABC of the
# flow's synth step is started once per module, and ran out of memory flat.
$(GATE_RESULTS)/1_1_yosys_canonicalize.rtlil: $(shell cat $(RTL_F)) syn/config.mk syn/units.mk \
                                              syn/keep_copies.tcl
	@mkdir -p $(GATE_DIR)
	$(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(GATE_DIR) NK_REDUCED=1 $(CURDIR)/$@ \
	  > $(GATE_DIR)/canonicalize.log 2>&1 || (tail -20 $(GATE_DIR)/canonicalize.log; exit 1)
	touch $@

$(GATE_GENERIC): $(GATE_RESULTS)/1_1_yosys_canonicalize.rtlil syn/gate_synth.tcl
	$(GATE_ENV) /usr/bin/time -v -o $(GATE_DIR)/generic_time.txt \
	  $(YOSYS) -l $(GATE_DIR)/generic.log -q -c syn/gate_synth.tcl \
	  || (tail -20 $(GATE_DIR)/generic.log; exit 1)

# ABC's memory is capped so that a run out of bounds fails by itself
$(GATE_NETLIST): $(GATE_GENERIC) syn/gate_map.tcl
	ulimit -v 12000000; $(GATE_ENV) GATE_CLOCK_PS=$$(cat $(GATE_RESULTS)/clock_period.txt) \
	  /usr/bin/time -v -o $(GATE_DIR)/map_time.txt \
	  $(YOSYS) -l $(GATE_DIR)/map.log -q -c syn/gate_map.tcl \
	  || (tail -20 $(GATE_DIR)/map.log; exit 1)

# The specify blocks of the cell models are left out, so the run is zero
# delay. The PASS line of the log decides.
gate-x: $(GATE_NETLIST)
	@test -f $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
	  || (echo "gate: ASAP7 cell models not found under FLOW_HOME=$(FLOW_HOME)"; exit 1)
	$(IVERILOG) -g2012 -s nk_gate_tb -o $(GATE_DIR)/nk_gate_tb.vvp $(GATE_TB) $(GATE_CELLS) \
	  $(GATE_NETLIST) > $(GATE_DIR)/compile.log 2>&1 \
	  || (grep -v "sorry: ifnone" $(GATE_DIR)/compile.log | tail -n 20; exit 1)
	/usr/bin/time -v -o $(GATE_DIR)/sim_time.txt $(VVP) -n $(GATE_DIR)/nk_gate_tb.vvp \
	  $(GATE_X_ARGS) > $(GATE_LOG) 2>&1; cat $(GATE_LOG)
	@grep -q '^nk_gate_tb: PASS$$' $(GATE_LOG)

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

# The same netlist in Verilator, for the traffic check when Icarus is too
# slow. The UDP tables are cut out of the PDK cell files, because Verilator
# does not read them, and the flops come from dv/gate/nk_gate_seq_cells.v.
# Registers start at random values here, so only the Icarus run checks X.
# The flat netlist makes long functions, which are compiled at -O1.
GATE_VL_DIR   := $(GATE_DIR)/vl
GATE_VL_CELLS := AO OA SIMPLE INVBUF

gate-vl: $(GATE_VL_DIR)/Vnk_gate_tb
	/usr/bin/time -v -o $(GATE_VL_DIR)/sim_time.txt $(GATE_VL_DIR)/Vnk_gate_tb \
	  +verilator+rand+reset+2 > $(GATE_VL_DIR)/nk_gate_tb.log 2>&1; cat $(GATE_VL_DIR)/nk_gate_tb.log
	@grep -q '^nk_gate_tb: PASS$$' $(GATE_VL_DIR)/nk_gate_tb.log

$(GATE_VL_DIR)/Vnk_gate_tb: $(GATE_NETLIST) $(GATE_TB) dv/gate/nk_gate_seq_cells.v
	@mkdir -p $(GATE_VL_DIR)
	for cells in $(GATE_VL_CELLS); do \
	  awk '/^primitive/ {skip = 1} !skip {print} /^endprimitive/ {skip = 0}' \
	    $(GATE_CELL_DIR)/asap7sc7p5t_$${cells}_RVT_TT_201020.v > $(GATE_VL_DIR)/$${cells}.v; \
	done
	/usr/bin/time -v -o $(GATE_VL_DIR)/build_time.txt \
	  $(VERILATOR) $(TOP_VFLAGS) -Wno-SPECIFYIGN -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  --top-module nk_gate_tb \
	  -Mdir $(GATE_VL_DIR)/obj -o ../Vnk_gate_tb $(GATE_TB) dv/gate/nk_gate_seq_cells.v \
	  $(addprefix $(GATE_VL_DIR)/,$(addsuffix .v,$(GATE_VL_CELLS))) $(GATE_NETLIST) \
	  > $(GATE_VL_DIR)/build.log 2>&1 || (tail -40 $(GATE_VL_DIR)/build.log; exit 1)
