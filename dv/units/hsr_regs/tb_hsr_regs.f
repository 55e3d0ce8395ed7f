rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/tx/tbr_tx_pkg.sv
rtl/regs/tbr_regs_pkg.sv
rtl/regs/tbr_regs_axil.sv
-f rtl/hsr_regs/tbr_hsr_regs.f
+incdir+dv/units/hsr_regs
+incdir+dv/tb/hsr
dv/units/hsr_regs/tb_hsr_regs.sv
