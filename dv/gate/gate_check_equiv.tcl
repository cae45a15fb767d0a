# ============================================================================
# gate_check_equiv.tcl : prove the inlined netlist equal to the mapped one
# ============================================================================

yosys -import

# Cells with their liberty functions, flops included
foreach lib $::env(GATE_LIB_FILES) {
  read_liberty -ignore_miss_func $lib
}

read_verilog $::env(GATE_CHECK_NETLIST)
yosys rename nk_gate_check_top gold
read_verilog $::env(GATE_CHECK_SIM)
yosys rename nk_gate_check_top gate
flatten gold gate

# Flops are matched by name. The asynchronous resets are made synchronous on
# both sides, because the SAT engine takes no asynchronous flop.
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
tee -o $::env(GATE_CHECK_DIR)/equiv_status.txt equiv_status -assert
