// =============================================================================
// tbr_cov_regs.sv : cover points of the host receive ring
// =============================================================================

module tbr_cov_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_commit,
    input logic i_full
);

  // ===========================================================================
  // Ring full
  // ===========================================================================

  c_ring_full_meets_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_full);

endmodule

bind tbr_regs_ring tbr_cov_regs u_cov_regs (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_commit(commit_go),
    .i_full  ((i_word.valid && cand_now && has_data && !fits) || (end_now && drop_room))
);
