// =============================================================================
// tbr_cov_tx.sv : cover points of dispatch, cancel and choice
// =============================================================================

module tbr_cov_tx
  import tbr_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_accept,
    input logic [PUB_W-1:0] i_dispatch_pub,
    input logic             i_cancel,
    input logic [PUB_W-1:0] i_cancel_pub
);

  logic             accept_r;
  logic [PUB_W-1:0] accept_pub_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) accept_r <= 1'b0;
    else accept_r <= i_accept;
    accept_pub_r <= i_dispatch_pub;
  end

  // ===========================================================================
  // Cancel and dispatch
  // ===========================================================================

  // both in one cycle for one publication
  c_tx_cancel_meets_dispatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel && i_accept && (i_cancel_pub == i_dispatch_pub));

  // the cancel of an event that issued while its old state was accepted
  c_tx_cancel_after_accept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel && accept_r && (i_cancel_pub == accept_pub_r));

endmodule

module tbr_cov_tx_lane (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_choose,
    input logic i_exp_found,
    input logic i_exp_take,
    input logic i_nrm_take
);

  logic normal_r;
  logic waited_r;

  // normal frame chosen and not yet followed by another choice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      normal_r <= 1'b0;
      waited_r <= 1'b0;
    end else if (i_choose) begin
      normal_r <= i_nrm_take;
      waited_r <= 1'b0;
    end else if (normal_r && i_exp_found) begin
      waited_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Choice
  // ===========================================================================

  // an express frame queued while a normal frame was out goes next
  c_tx_express_behind_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_exp_take && normal_r && waited_r);

endmodule

bind tbr_tx tbr_cov_tx u_cov_tx (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_accept      (i_dispatch_valid && o_dispatch_ready),
    .i_dispatch_pub(i_dispatch.pub),
    .i_cancel      (i_cancel.valid),
    .i_cancel_pub  (i_cancel.pub)
);

bind tbr_tx_lane tbr_cov_tx_lane u_cov_tx_lane (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_choose   (choose),
    .i_exp_found(exp_found),
    .i_exp_take (exp_take),
    .i_nrm_take (nrm_take)
);
