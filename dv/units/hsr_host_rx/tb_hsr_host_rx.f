rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/common/tbr_ram_sp.sv
rtl/common/tbr_ram_1r1w.sv
rtl/regs/tbr_regs_pkg.sv
rtl/regs/tbr_regs_ring.sv
rtl/regs/tbr_regs_reader.sv
rtl/hsr_host/tbr_hsr_host_rx_strip.sv
rtl/hsr_host/tbr_hsr_host_rx.sv
dv/units/hsr_host_rx/tb_hsr_host_rx_pkg.sv
dv/units/hsr_host_rx/tb_hsr_host_rx.sv
