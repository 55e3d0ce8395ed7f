-f rtl/common/tbr_common.f
rtl/pkg/tbr_hsr_pkg.sv
rtl/dd/tbr_dd_pkg.sv
rtl/dd/tbr_dd_window.sv
-f rtl/hsr_dd/tbr_hsr_dd.f
dv/units/dd/tb_dd_pkg.sv
dv/units/hsr_dd/tb_hsr_dd_pkg.sv
+incdir+dv/units/hsr_dd
dv/units/hsr_dd/tb_hsr_dd.sv
