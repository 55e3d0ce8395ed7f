// =============================================================================
// tb_gmii_rx_hsr.sv : receive port testbench with the HSR node's spacing
// =============================================================================

`timescale 1fs / 1fs

module tb_gmii_rx_hsr;

  import tbr_hsr_pkg::*;

  // header records of one port as far apart as duplicate discard needs
  tb_gmii_rx #(
      .SOF_SPACING(HSR_SOF_SPACING),
      .HDR_SPACING(HSR_HDR_LAT)
  ) u_tb ();

endmodule
