rtl/hsr_dd/tbr_hsr_dd_pkg.sv
rtl/hsr_dd/tbr_hsr_dd_front.sv
rtl/hsr_dd/tbr_hsr_dd_table.sv
rtl/hsr_dd/tbr_hsr_dd_decide.sv
rtl/hsr_dd/tbr_hsr_dd_update.sv
rtl/hsr_dd/tbr_hsr_dd_ahead.sv
rtl/hsr_dd/tbr_hsr_dd_regs.sv
rtl/hsr_dd/tbr_hsr_dd.sv
