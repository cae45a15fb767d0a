`verilator_config
// ============================================================================
// lint/verilator_waivers.vlt : Verilator lint waivers for the RTL
// ============================================================================

// Package constants serve register software and the builds that leave
// features out, so a given build does not read every one of them
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The struct field "queue" only shares its name with a C++ library word, and
// the generated simulation model renames it
lint_off -rule SYMRSVDWORD -file "*" -match "*'queue'"

// Each domain reset is a synchronous reset in its own domain and also the
// asynchronous input of the reset synchronizers that carry it into the
// other domains (nk_reset_sync). The core reset does so from the stage of
// each unit, which the crossings name run_rst_n.
lint_off -rule SYNCASYNCNET -file "*" -match "*.run_rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*'i_rx_rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*'i_tx_rst_n'"
