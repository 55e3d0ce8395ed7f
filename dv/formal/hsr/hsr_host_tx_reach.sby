# =============================================================================
# hsr_host_tx_reach.sby : the host transmit proof's harness reaches its cases
# =============================================================================
#
# Reachability, bounded at 24 cycles: the chosen frame of two words sent on
# both ports, three later frames stored while it waits, a frame dropped for
# its size, and the chosen frame sent on one port after the other went down.

[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D CHECK_REACH --top hsr_host_tx_fv tbr_pkg.sv tbr_hsr_pkg.sv tbr_ram_sp.sv tbr_hsr_host_tx_intake.sv tbr_hsr_host_tx_reader.sv tbr_hsr_host_tx_buffer.sv tbr_hsr_host_tx.sv hsr_host_tx_fv.sv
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
