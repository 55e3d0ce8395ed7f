# =============================================================================
# dd_table.sby : every decision sees the table that earlier accesses left
# =============================================================================
#
# Unbounded, k-induction at depth 4, smtbmc bitwuzla. The whole unit at its
# proof size runs from reset with any requests of both ports and free ticks.
# Every candidate of a port access in the first decision stage is valid,
# owned and live exactly when the entry that the RAMs and the stash hold,
# with the write of the access ahead applied, is. The read stage holds those
# entries, and the match stage their valid and owned bits and the node entry
# when the node has one. The invariants of tbr_dd_table_fv.sv are proved
# with them.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DTBR_DD_PROOF_SIZE --top tbr_dd_table_fv tbr_pkg.sv tbr_ram_1r1w.sv tbr_dd_pkg.sv tbr_dd_window.sv tbr_dd_front.sv tbr_dd_table.sv tbr_dd_decide.sv tbr_dd_update.sv tbr_dd_regs.sv tbr_dd.sv tbr_dd_table_fv.sv
prep -top tbr_dd_table_fv

[files]
rtl/pkg/tbr_pkg.sv
rtl/common/tbr_ram_1r1w.sv
rtl/dd/tbr_dd_pkg.sv
rtl/dd/tbr_dd_window.sv
rtl/dd/tbr_dd_front.sv
rtl/dd/tbr_dd_table.sv
rtl/dd/tbr_dd_decide.sv
rtl/dd/tbr_dd_update.sv
rtl/dd/tbr_dd_regs.sv
rtl/dd/tbr_dd.sv
dv/formal/dd/tbr_dd_table_fv.sv
