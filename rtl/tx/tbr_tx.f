rtl/tx/tbr_tx_pkg.sv
rtl/tx/tbr_tx_exp_queue.sv
rtl/tx/tbr_tx_port_state.sv
rtl/tx/tbr_tx_lane.sv
rtl/tx/tbr_tx_mac.sv
rtl/tx/tbr_tx_stamp.sv
rtl/tx/tbr_tx_template.sv
rtl/tx/tbr_tx_builder.sv
rtl/tx/tbr_tx_host.sv
rtl/tx/tbr_tx_regs.sv
rtl/tx/tbr_tx.sv
