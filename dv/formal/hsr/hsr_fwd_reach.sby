# =============================================================================
# hsr_fwd_reach.sby : the forward buffer proof's harness reaches its cases
# =============================================================================
#
# Reachability, bounded at 20 cycles: a cut frame leaving with its closing
# word after the buffer wrapped, a started bad frame leaving stomped, a good
# frame of three words leaving whole behind an earlier frame, a released
# frame dropped at a bad end, a later frame leaving after the chosen one, and
# a flush cutting the chosen frame after its sof word was taken.

[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_REACH --top hsr_fwd_fv tbr_pkg.sv tbr_hsr_pkg.sv tbr_ram_sp.sv tbr_hsr_fwd.sv hsr_fwd_fv.sv
prep -top hsr_fwd_fv

[files]
rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/common/tbr_ram_sp.sv
rtl/hsr_fwd/tbr_hsr_fwd.sv
dv/formal/hsr/hsr_fwd_fv.sv
