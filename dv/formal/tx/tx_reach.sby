# =============================================================================
# tx_reach.sby : the transmit proof's harness reaches its cases
# =============================================================================
#
# Reachability at the depth of tx_stale.sby: a copy of the old state is
# chosen after the event, its frame started before it; a choice passes a
# stale descriptor at the head; a build is stopped by a cancel; the second
# LAN chooses a copy of the watched publication after an event.

[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D TBR_TX_PROOF_SIZE -D CHECK_REACH --top tx_stale_fv tbr_pkg.sv tbr_tx_pkg.sv tbr_sync.sv tx_stubs.sv tbr_tx_exp_queue.sv tbr_tx_port_state.sv tbr_tx_lane.sv tbr_tx_builder.sv tbr_tx.sv tx_stale_fv.sv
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
