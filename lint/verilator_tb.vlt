`verilator_config
// ============================================================================
// lint/verilator_tb.vlt : Verilator lint waivers for testbench code
// ============================================================================

// The ASAP7 memory models keep the platform cell names, twelve to a file
lint_off -rule DECLFILENAME -file "*dv/unit/common/tb_macro_models.sv"

// Each wrapper bench builds only some of the wrappers, so some of the
// package's sizes and limits are unused there
lint_off -rule UNUSEDPARAM -file "*rtl/common/nk_ram_pkg.sv"

// The cover point modules are bound into the RTL from one file
lint_off -rule DECLFILENAME -file "*dv/coverage/nk_cover.sv"
