# =============================================================================
# dd_once.sby : a (node, sequence) pair reaches the host at most once
# =============================================================================
#
# Bounded, depth 10 from the start state, smtbmc bitwuzla. The whole unit
# at its proof size starts from any state that holds the invariants of
# tbr_dd_fv.sv with no access in flight, so the sequence window may start
# anywhere, moved and wrapped by any history. From there both ports may
# request in the same cycle, any of four nodes with any number of the stream,
# with a sweep due or not and no tick. While it is in its window the watched
# pair reaches the host (host_accept with stored) and supervision at most
# once, counting the copies that the start state records, and every request
# gets its verdict exactly 9 cycles later. The window rules alone are proved
# without bound by dd_window.sby and dd_restart.sby.

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DTBR_DD_PROOF_SIZE -DCHECK_ONCE -DNO_TICK --top tbr_dd_fv tbr_pkg.sv tbr_ram_1r1w.sv tbr_dd_pkg.sv tbr_dd_window.sv tbr_dd_front.sv tbr_dd_table.sv tbr_dd_decide.sv tbr_dd_update.sv tbr_dd_regs.sv tbr_dd.sv tbr_dd_fv.sv
prep -top tbr_dd_fv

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
dv/formal/dd/tbr_dd_fv.sv
