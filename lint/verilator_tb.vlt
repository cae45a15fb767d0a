`verilator_config
// ============================================================================
// lint/verilator_tb.vlt : Verilator lint waivers for testbench code
// ============================================================================

// The ASAP7 memory models keep the platform cell names, twelve to a file
lint_off -rule DECLFILENAME -file "*dv/unit/common/tb_macro_models.sv"
