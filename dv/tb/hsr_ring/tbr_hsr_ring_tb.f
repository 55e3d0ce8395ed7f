-f rtl/tbr_hsr.f
dv/tb/tbr_gmii_rx_if.sv
dv/tb/tbr_gmii_tx_if.sv
dv/tb/tbr_axil_if.sv
dv/tb/tbr_axis_if.sv
dv/tb/tbr_tb_pkg.sv
+incdir+dv/tb/hsr
+incdir+dv/tb/hsr_ring
dv/tb/hsr_ring/tbr_hsr_ring_tb.sv
