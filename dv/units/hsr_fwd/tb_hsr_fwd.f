rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/common/tbr_ram_sp.sv
-f rtl/hsr_fwd/tbr_hsr_fwd.f
dv/units/hsr_fwd/tb_hsr_fwd_pkg.sv
dv/units/hsr_fwd/tb_hsr_fwd.sv
