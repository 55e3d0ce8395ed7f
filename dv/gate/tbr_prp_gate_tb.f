+incdir+dv/tb
rtl/pkg/tbr_pkg.sv
dv/tb/tbr_gmii_rx_if.sv
dv/tb/tbr_gmii_tx_if.sv
dv/tb/tbr_axil_if.sv
dv/tb/tbr_axis_if.sv
dv/tb/tbr_tb_pkg.sv
dv/tb/tbr_tb_model_pkg.sv
dv/tb/tbr_prp_tb.sv
