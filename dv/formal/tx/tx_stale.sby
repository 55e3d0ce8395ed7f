# =============================================================================
# tx_stale.sby : no copy of an old state starts after its successor's event
# =============================================================================
#
# tbr_tx at the proof size of its queues (four express and four normal
# descriptors on each LAN), with both lanes, the builder and the cancel
# register as in the RTL; everything else in the unit is a free output
# (tx_stubs.sv). The publisher keeps the rules that gpub_core_stale.sby proves
# of it. Whenever a LAN chooses an express descriptor of the watched
# publication that carries an older stNum than its latest event, the
# transmitter raised TX_EN for that frame in a cycle before the event that
# replaced the state was issued. A descriptor more than three states old is
# never chosen. Bounded, depth 20: from reset a LAN comes up and takes its first
# descriptor by cycle 8, so every cancel, stop and choice of the first copies
# on both LANs falls within the depth, with a stopped build followed by the
# next dispatch. A build of the shortest frame takes over 20 cycles, so no lane
# holds two descriptors at once within the depth; tx_stale_deep.sby takes the
# same property to depth 34, outside continuous integration.

[options]
mode bmc
depth 20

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
