`verilator_config
// =============================================================================
// dd.vlt : lint waivers of tbr_dd
// =============================================================================

// The shared receive status names a field 'abort', a C library word; the
// package is linted with every unit and its names are fixed.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/tbr_pkg.sv" -match "*abort*"

// The access record and the write record travel through every stage; the
// decision stages take the set match from the match stage and do not read
// the sweep's stash index or the wait count, and the match stage compares
// only the set and MAC of the access in the update stage.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/tbr_dd_decide.sv" -match "*'i_acc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/tbr_dd_decide.sv" -match "*'i_ahead'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/tbr_dd_update.sv" -match "*'acc'*"

// The window row of an entry reads only its window fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/tbr_dd_pkg.sv" -match "*'entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/tbr_dd_table.sv" -match "*'i_write'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dd/tbr_dd_table.sv" -match "*'i_update_acc'*"
