rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
-f rtl/hsr_parse/tbr_hsr_parse.f
+incdir+dv/units/hsr_regs
dv/units/hsr_regs/tb_hsr_parse.sv
