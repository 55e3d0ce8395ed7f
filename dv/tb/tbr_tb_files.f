dv/tb/tbr_gmii_rx_if.sv
dv/tb/tbr_gmii_tx_if.sv
dv/tb/tbr_axil_if.sv
dv/tb/tbr_axis_if.sv
dv/tb/tbr_tb_pkg.sv
dv/tb/tbr_tb_model_pkg.sv
dv/tb/tbr_dd_stream_sva.sv
dv/tb/tbr_dd_table_sva.sv
dv/tb/tbr_count_probe.sv
+incdir+dv/tb
dv/tb/tbr_prp_tb.sv
