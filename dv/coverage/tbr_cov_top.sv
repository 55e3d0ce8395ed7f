// =============================================================================
// tbr_cov_top.sv : cover points across units of tbr_prp
// =============================================================================

module tbr_cov_top (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_end_a,
    input logic i_end_b,
    input logic i_step,
    input logic i_step_back,
    input logic i_copies_pending
);

  // ===========================================================================
  // Receive
  // ===========================================================================

  c_both_frame_ends :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end_a && i_end_b);

  // ===========================================================================
  // Time
  // ===========================================================================

  c_ptp_step_back_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_step && i_step_back && i_copies_pending);

endmodule

bind tbr_prp tbr_cov_top u_cov_top (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_end_a         (rx_end[0].valid),
    .i_end_b         (rx_end[1].valid),
    .i_step          (u_clk.do_write && !u_clk.bad && u_clk.hit_step),
    .i_step_back     (u_clk.step_value < 0),
    .i_copies_pending(|u_gpub.active)
);
