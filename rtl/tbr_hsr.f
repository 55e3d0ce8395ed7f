rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/common/tbr_sync.sv
rtl/common/tbr_async_fifo.sv
rtl/common/tbr_ram_sp.sv
rtl/common/tbr_ram_1r1w.sv
-f rtl/clk/tbr_clk.f
-f rtl/gmii_rx/tbr_gmii_rx.f
rtl/dd/tbr_dd_pkg.sv
rtl/dd/tbr_dd_window.sv
rtl/tx/tbr_tx_pkg.sv
rtl/tx/tbr_tx_mac.sv
rtl/tx/tbr_tx_port_state.sv
rtl/tx/tbr_tx_stamp.sv
rtl/regs/tbr_regs_map_pkg.sv
rtl/regs/tbr_regs_pkg.sv
rtl/regs/tbr_regs_axil.sv
rtl/regs/tbr_regs_ring.sv
rtl/regs/tbr_regs_reader.sv
-f rtl/hsr_parse/tbr_hsr_parse.f
-f rtl/hsr_dd/tbr_hsr_dd.f
-f rtl/hsr_fwd/tbr_hsr_fwd.f
-f rtl/hsr_tx/tbr_hsr_tx.f
-f rtl/hsr_host/tbr_hsr_host.f
-f rtl/hsr_regs/tbr_hsr_regs.f
rtl/top/tbr_hsr.sv
