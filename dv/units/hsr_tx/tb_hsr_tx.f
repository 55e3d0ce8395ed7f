rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/common/tbr_sync.sv
rtl/common/tbr_async_fifo.sv
rtl/common/tbr_ram_sp.sv
rtl/common/tbr_ram_1r1w.sv
rtl/tx/tbr_tx_pkg.sv
rtl/tx/tbr_tx_mac.sv
rtl/tx/tbr_tx_port_state.sv
rtl/tx/tbr_tx_stamp.sv
-f rtl/hsr_tx/tbr_hsr_tx.f
dv/units/hsr_tx/tb_hsr_tx.sv
