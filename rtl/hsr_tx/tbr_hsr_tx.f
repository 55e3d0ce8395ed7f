rtl/hsr_tx/tbr_hsr_tx_pkg.sv
rtl/hsr_tx/tbr_hsr_tx_head.sv
rtl/hsr_tx/tbr_hsr_tx_shaper.sv
rtl/hsr_tx/tbr_hsr_tx.sv
