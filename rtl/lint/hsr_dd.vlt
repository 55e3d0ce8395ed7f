`verilator_config
// =============================================================================
// hsr_dd.vlt : lint waivers of tbr_hsr_dd
// =============================================================================

// The node list takes the package of tbr_dd for its sizes and window rules,
// without the PRP unit that uses its register map.
lint_off -rule UNUSEDPARAM -file "*rtl/dd/tbr_dd_pkg.sv"

// The source numbers are named for every source; port B's frame-end source
// is reached by index only.
lint_off -rule UNUSEDPARAM -file "*rtl/hsr_dd/tbr_hsr_dd_pkg.sv" -match "*'SRC_END_B'*"

// The window rules read only the window fields of an entry.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hsr_dd/tbr_hsr_dd_pkg.sv" -match "*'node'*"

// The access record and the write record travel through every stage; each
// stage reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hsr_dd/tbr_hsr_dd_table.sv" -match "*'i_write'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hsr_dd/tbr_hsr_dd_table.sv" -match "*'i_update_acc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hsr_dd/tbr_hsr_dd_decide.sv" -match "*'i_ahead'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hsr_dd/tbr_hsr_dd_update.sv" -match "*'acc'*"

// The window module of tbr_dd also forms the seen bitmap and the supervision
// verdict of the PRP block, which the HSR node does not use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hsr_dd/tbr_hsr_dd_update.sv" -match "*'win_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hsr_dd/tbr_hsr_dd_update.sv" -match "*'win_sub'*"

// The no-stray-verdict assertions look back over the whole latency.
lint_off -rule TICKCOUNT -file "*rtl/hsr_dd/tbr_hsr_dd.sv"
