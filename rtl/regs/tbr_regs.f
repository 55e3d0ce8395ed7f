rtl/regs/tbr_regs_map_pkg.sv
rtl/regs/tbr_regs_pkg.sv
rtl/regs/tbr_regs_axil.sv
rtl/regs/tbr_regs_file.sv
rtl/regs/tbr_regs_ring.sv
rtl/regs/tbr_regs_reader.sv
rtl/regs/tbr_regs_rxbuf.sv
rtl/regs/tbr_regs.sv
