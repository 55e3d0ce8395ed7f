rtl/dd/tbr_dd_pkg.sv
rtl/dd/tbr_dd_window.sv
rtl/dd/tbr_dd_front.sv
rtl/dd/tbr_dd_table.sv
rtl/dd/tbr_dd_decide.sv
rtl/dd/tbr_dd_update.sv
rtl/dd/tbr_dd_regs.sv
rtl/dd/tbr_dd.sv
rtl/dd/tbr_dd_tag.sv
