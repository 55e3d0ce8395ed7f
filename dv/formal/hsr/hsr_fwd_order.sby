# =============================================================================
# hsr_fwd_order.sby : forward buffer keeps every forwarded frame whole, in order
# =============================================================================
#
# Unbounded proof by k-induction at depth 2, smtbmc yices. Buffer of 8
# entries, frames cut after 12 bytes, every stream, status, verdict, enable
# and ready free within the input rules (hsr_fwd_fv.sv). The invariants of
# the harness make every property inductive.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top hsr_fwd_fv tbr_pkg.sv tbr_hsr_pkg.sv tbr_ram_sp.sv tbr_hsr_fwd.sv hsr_fwd_fv.sv
prep -top hsr_fwd_fv

[files]
rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/common/tbr_ram_sp.sv
rtl/hsr_fwd/tbr_hsr_fwd.sv
dv/formal/hsr/hsr_fwd_fv.sv
