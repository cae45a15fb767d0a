`verilator_config
// ============================================================================
// nk_net.vlt : Verilator settings of the test network build
// ============================================================================

// The three chips share one copy of the chip's model instead of three
no_inline -module "nk_top"
