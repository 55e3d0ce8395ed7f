rtl/hsr_host/tbr_hsr_host_rx_strip.sv
rtl/hsr_host/tbr_hsr_host_rx.sv
rtl/hsr_host/tbr_hsr_host_tx_intake.sv
rtl/hsr_host/tbr_hsr_host_tx_reader.sv
rtl/hsr_host/tbr_hsr_host_tx_buffer.sv
rtl/hsr_host/tbr_hsr_host_tx.sv
rtl/hsr_host/tbr_hsr_host.sv
