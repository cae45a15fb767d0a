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

// The core and transmit resets are synchronous resets in their own domains
// and also asynchronous inputs of reset synchronizers (nk_reset_sync), the
// core reset at the port side of every crossing and the transmit reset at
// the port side of the launch crossing. The core reset does so from the
// stage of each unit, which the crossings name run_rst_n.
lint_off -rule SYNCASYNCNET -file "*" -match "*.run_rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*'i_tx_rst_n'"
