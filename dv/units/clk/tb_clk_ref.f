-f rtl/common/tbr_common.f
-f rtl/clk/tbr_clk.f
dv/units/clk/clk_ref_pkg.sv
dv/units/clk/tb_clk_ref.sv
