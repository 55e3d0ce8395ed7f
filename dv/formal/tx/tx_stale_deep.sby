# =============================================================================
# tx_stale_deep.sby : tx_stale.sby at depth 34
# =============================================================================
#
# The property and harness of tx_stale.sby, bounded at 34 cycles, which leaves
# room for the first build of the shortest frame to complete and the next
# dispatch to be queued behind it, so that a lane queue holds two descriptors
# and a choice can pass a stale one ahead of an eligible one. No cover was run
# at this depth.

[options]
mode bmc
depth 34

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D TBR_TX_PROOF_SIZE -D CHECK_STALE --top tx_stale_fv tbr_pkg.sv tbr_tx_pkg.sv tbr_sync.sv tx_stubs.sv tbr_tx_exp_queue.sv tbr_tx_port_state.sv tbr_tx_lane.sv tbr_tx_builder.sv tbr_tx.sv tx_stale_fv.sv
prep -top tx_stale_fv
memory_map
opt -fast

[files]
rtl/pkg/tbr_pkg.sv
rtl/tx/tbr_tx_pkg.sv
rtl/common/tbr_sync.sv
rtl/tx/tbr_tx_exp_queue.sv
rtl/tx/tbr_tx_port_state.sv
rtl/tx/tbr_tx_lane.sv
rtl/tx/tbr_tx_builder.sv
rtl/tx/tbr_tx.sv
dv/formal/tx/tx_stubs.sv
dv/formal/tx/tx_stale_fv.sv
