`verilator_config
// =============================================================================
// hsr_tx.vlt : lint waivers of tbr_hsr_tx
// =============================================================================

// The HSR node takes the transmitter and stamp logic of the PRP transmit path
// and with them its package, whose buffer, template and queue sizes only the
// PRP path uses.
lint_off -rule UNUSEDPARAM -file "*rtl/tx/tbr_tx_pkg.sv"
