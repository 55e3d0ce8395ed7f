-f dv/units/gmii_rx/tb_gmii_rx.f
rtl/pkg/tbr_hsr_pkg.sv
dv/units/gmii_rx/tb_gmii_rx_hsr.sv
