# =============================================================================
# gpub_core_stale.sby : scheduler core at 4 publications, stale
# =============================================================================
# No dispatch of a state after the cancel of its event: every offered dispatch
# carries the stNum of the latest event of its publication, nothing of a
# publication is offered in the cycle of its cancel, the cancel follows the
# issue cycle of every event or disable by one cycle, and an offer holds until
# it is taken or withdrawn by a cancel of its publication. These are the rules
# that tx_stale.sby takes of the publisher. Bounded, depth 46.
#
# The register block is replaced by free requests under its rules and tbr_tx by
# an environment that holds ready low for at most one frame (3 cycles) while a
# dispatch waits. Monotonic time advances by 1 or 2 ns per cycle. The TAL unit,
# the constant multiplier and the interval generator are free outputs
# (gpub_core_stubs.sv); the interval generator has its own proof.

[options]
mode bmc
depth 46

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D CHECK_STALE --top gpub_core_fv tbr_pkg.sv tbr_ram_1r1w.sv tbr_gpub_pkg.sv gpub_core_stubs.sv tbr_gpub_tree.sv tbr_gpub_sched.sv tbr_gpub_core.sv gpub_core_fv.sv
prep -top gpub_core_fv
memory_map
opt -fast

[files]
rtl/pkg/tbr_pkg.sv
rtl/common/tbr_ram_1r1w.sv
rtl/gpub/tbr_gpub_pkg.sv
rtl/gpub/tbr_gpub_tree.sv
rtl/gpub/tbr_gpub_sched.sv
rtl/gpub/tbr_gpub_core.sv
dv/formal/gpub/gpub_core_stubs.sv
dv/formal/gpub/gpub_core_fv.sv
