# =============================================================================
# hsr_host_tx_once.sby : every stored host frame leaves once on each up port
# =============================================================================
#
# Unbounded proof by k-induction at depth 1, smtbmc bitwuzla. Buffers of 8
# words, host frames of 2 to 8 bytes, a distance limit of 4 frames, a free
# host stream, free up levels and free ready inputs (hsr_host_tx_fv.sv). The
# harness state follows the unit's reset, so one step closes the induction.
# It takes about 161 s of process time, up to 279 s on a loaded machine.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top hsr_host_tx_fv tbr_pkg.sv tbr_hsr_pkg.sv tbr_ram_sp.sv tbr_hsr_host_tx_intake.sv tbr_hsr_host_tx_reader.sv tbr_hsr_host_tx_buffer.sv tbr_hsr_host_tx.sv hsr_host_tx_fv.sv
prep -top hsr_host_tx_fv

[files]
rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/common/tbr_ram_sp.sv
rtl/hsr_host/tbr_hsr_host_tx_intake.sv
rtl/hsr_host/tbr_hsr_host_tx_reader.sv
rtl/hsr_host/tbr_hsr_host_tx_buffer.sv
rtl/hsr_host/tbr_hsr_host_tx.sv
dv/formal/hsr/hsr_host_tx_fv.sv
