// =============================================================================
// tbr_cov_gpub.sv : cover points of publication state numbers
// =============================================================================

module tbr_cov_gpub (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_event,
    input logic i_dispatch,
    input logic i_st_max,
    input logic i_sq_max
);

  // ===========================================================================
  // stNum and sqNum wrap
  // ===========================================================================

  c_pub_stnum_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_event && i_st_max);

  c_pub_sqnum_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dispatch && i_sq_max);

endmodule

bind tbr_gpub_sched tbr_cov_gpub u_cov_gpub (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_event   (stage_r[1].valid && !nop_1 && op_1 == OP_EVENT),
    .i_dispatch(stage_r[1].valid && !nop_1 && op_1 == OP_DISPATCH),
    .i_st_max  (state_rd.stnum == 32'hFFFF_FFFF),
    .i_sq_max  (state_rd.sqnum == 32'hFFFF_FFFF)
);
