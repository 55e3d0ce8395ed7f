rtl/hsr_regs/tbr_hsr_regs_map_pkg.sv
rtl/hsr_regs/tbr_hsr_regs_count.sv
rtl/hsr_regs/tbr_hsr_regs_file.sv
rtl/hsr_regs/tbr_hsr_regs.sv
