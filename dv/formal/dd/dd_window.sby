# =============================================================================
# dd_window.sby : sequence window rules of one node stream
# =============================================================================
#
# Unbounded, k-induction at depth 2, smtbmc yices. The window rules of one
# live node entry take an endless stream of the node's frames, which moves
# the window by up to half the number space at a time and wraps. The
# invariants of tbr_dd_window_fv.sv are proved inductive. A pair in the
# window reaches the host and supervision at most once, its first stored
# copy reaches the host and its first copy supervision, and no frame of the
# stream is taken for a restart.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DTBR_DD_PROOF_SIZE --top tbr_dd_window_fv tbr_pkg.sv tbr_dd_pkg.sv tbr_dd_window.sv tbr_dd_decide.sv tbr_dd_update.sv tbr_dd_frame.sv tbr_dd_window_fv.sv
prep -top tbr_dd_window_fv

[files]
rtl/pkg/tbr_pkg.sv
rtl/dd/tbr_dd_pkg.sv
rtl/dd/tbr_dd_window.sv
rtl/dd/tbr_dd_decide.sv
rtl/dd/tbr_dd_update.sv
dv/formal/dd/tbr_dd_frame.sv
dv/formal/dd/tbr_dd_window_fv.sv
