// =============================================================================
// tbr_cov_gsub_pipe.sv : cover points of subscription sequence rules
// =============================================================================

module tbr_cov_gsub_pipe (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_known_frame,
    input logic i_st_last_max,
    input logic i_st_next,
    input logic i_sq_last_max,
    input logic i_sq_next,
    input logic i_st_same
);

  // ===========================================================================
  // stNum and sqNum wrap
  // ===========================================================================

  c_sub_stnum_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_known_frame && i_st_last_max && i_st_next);

  c_sub_sqnum_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_known_frame && i_st_same && i_sq_last_max && i_sq_next);

endmodule

bind tbr_gsub_pipe tbr_cov_gsub_pipe u_cov_gsub_pipe (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_known_frame(c1_good && known),
    .i_st_last_max(last_st == 32'hFFFF_FFFF),
    .i_st_next    (st_next),
    .i_sq_last_max(last_sq == 32'hFFFF_FFFF),
    .i_sq_next    (sq_next),
    .i_st_same    (st_same)
);
