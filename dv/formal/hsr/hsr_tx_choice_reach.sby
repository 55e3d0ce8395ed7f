# =============================================================================
# hsr_tx_choice_reach.sby : the choice proof's harness reaches its cases
# =============================================================================
#
# Reachability, bounded at 16 cycles; each case is reached by cycle 12. A
# forwarded frame chosen third behind one express and one normal frame, an
# express frame chosen after one forwarded frame, and a forwarded frame chosen
# on its turn after a normal one.

[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_REACH --top hsr_tx_choice_fv tbr_pkg.sv tbr_hsr_pkg.sv tbr_tx_pkg.sv tbr_hsr_tx_pkg.sv tbr_sync.sv hsr_tx_stubs.sv tbr_hsr_tx_head.sv tbr_tx_port_state.sv tbr_hsr_tx.sv hsr_tx_choice_fv.sv
prep -top hsr_tx_choice_fv

[files]
rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/tx/tbr_tx_pkg.sv
rtl/hsr_tx/tbr_hsr_tx_pkg.sv
rtl/common/tbr_sync.sv
rtl/hsr_tx/tbr_hsr_tx_head.sv
rtl/tx/tbr_tx_port_state.sv
rtl/hsr_tx/tbr_hsr_tx.sv
dv/formal/hsr/hsr_tx_stubs.sv
dv/formal/hsr/hsr_tx_choice_fv.sv
