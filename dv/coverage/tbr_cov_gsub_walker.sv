// =============================================================================
// tbr_cov_gsub_walker.sv : cover points of the BER walker
// =============================================================================

module tbr_cov_gsub_walker (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_length_byte,
    input logic [7:0] i_byte,
    input logic       i_finish,
    input logic       i_cut
);

  // ===========================================================================
  // BER long-form lengths
  // ===========================================================================

  c_ber_long_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_length_byte && (i_byte == 8'h81));

  c_ber_long_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_length_byte && (i_byte == 8'h82));

  c_ber_long_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_length_byte && (i_byte == 8'h83));

  c_ber_long_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_length_byte && (i_byte == 8'h84));

  // ===========================================================================
  // Cut-off frame
  // ===========================================================================

  c_sub_frame_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_finish && i_cut);

endmodule

bind tbr_gsub_walker tbr_cov_gsub_walker u_cov_gsub_walker (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_length_byte(state_r == W_LEN && byte_avail),
    .i_byte       (in_byte),
    .i_finish     (state_r == W_FIN && subscribed_r),
    .i_cut        (outcome == OUT_CUT)
);
