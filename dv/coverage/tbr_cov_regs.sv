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

  // A ring is busy from a kept frame's end until its commit, so a word refused
  // for room never falls in a commit cycle. The crossing is therefore taken
  // as a commit made while the ring holds all of its words.
  c_ring_full_meets_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_full);

endmodule

bind tbr_regs_ring tbr_cov_regs u_cov_regs (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_commit(commit_go),
    .i_full  (fill_r == DEPTH_P)
);
