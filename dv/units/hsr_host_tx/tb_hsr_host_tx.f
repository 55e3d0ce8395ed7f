rtl/pkg/tbr_pkg.sv
rtl/pkg/tbr_hsr_pkg.sv
rtl/common/tbr_ram_sp.sv
rtl/hsr_host/tbr_hsr_host_tx_intake.sv
rtl/hsr_host/tbr_hsr_host_tx_reader.sv
rtl/hsr_host/tbr_hsr_host_tx_buffer.sv
rtl/hsr_host/tbr_hsr_host_tx.sv
dv/units/hsr_host_tx/tb_hsr_host_tx.sv
