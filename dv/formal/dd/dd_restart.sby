# =============================================================================
# dd_restart.sby : a node restart followed through the trial window
# =============================================================================
#
# Unbounded, k-induction at depth 3, smtbmc yices. Both decision stages of
# one live node entry take the rest of the old stream and then the restarted
# stream on both LANs, at any LAN skew up to the window. The invariants of
# tbr_dd_restart_fv.sv are proved inductive. A pair of the new stream in its
# window reaches the host and supervision at most once, its first stored copy
# reaches the host and its first copy supervision.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DTBR_DD_PROOF_SIZE --top tbr_dd_restart_fv tbr_pkg.sv tbr_dd_pkg.sv tbr_dd_window.sv tbr_dd_decide.sv tbr_dd_update.sv tbr_dd_frame.sv tbr_dd_restart_fv.sv
prep -top tbr_dd_restart_fv

[files]
rtl/pkg/tbr_pkg.sv
rtl/dd/tbr_dd_pkg.sv
rtl/dd/tbr_dd_window.sv
rtl/dd/tbr_dd_decide.sv
rtl/dd/tbr_dd_update.sv
dv/formal/dd/tbr_dd_frame.sv
dv/formal/dd/tbr_dd_restart_fv.sv
