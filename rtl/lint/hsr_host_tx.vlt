`verilator_config
// =============================================================================
// hsr_host_tx.vlt : lint waivers of tbr_hsr_host_tx
// =============================================================================

// The two reserved bits of the host transmit user field are ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hsr_host/tbr_hsr_host_tx_intake.sv" -match "*'user'[11:10]*"
