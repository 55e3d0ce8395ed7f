# =============================================================================
# hsr_tx_choice.sby : ring port choice bounds a waiting forwarded frame
# =============================================================================
#
# Unbounded proof by k-induction at depth 2, smtbmc yices. tbr_hsr_tx with
# free shaper, FIFO, transmitter and stamps (hsr_tx_choice_fv.sv): at most one
# express and one normal frame are chosen ahead of a waiting forwarded frame,
# forwarded and normal frames take turns while both wait, and a waiting
# express frame lets at most one forwarded frame go first.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top hsr_tx_choice_fv tbr_pkg.sv tbr_hsr_pkg.sv tbr_tx_pkg.sv tbr_hsr_tx_pkg.sv tbr_sync.sv hsr_tx_stubs.sv tbr_hsr_tx_head.sv tbr_tx_port_state.sv tbr_hsr_tx.sv hsr_tx_choice_fv.sv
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
