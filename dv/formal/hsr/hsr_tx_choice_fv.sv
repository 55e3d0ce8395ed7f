// =============================================================================
// hsr_tx_choice_fv.sv : proof harness of the ring port's frame choice
// =============================================================================

// tbr_hsr_tx with its head buffers, port state, request path and choice as in
// the RTL; the shaper, transmit FIFO, transmitter and stamp unit are free
// outputs (hsr_tx_stubs.sv). Every stream, queued level, enable, request
// toggle, FIFO flush and the shaper's idle flag are free, and so is the core
// reset after the first cycle, so choices fall in any cycle and frames wait
// in any pattern.
//
// The harness counts, for the forwarded frame that waits (i_fwd_queued high
// since it last fell, since the last forward choice and since the port went
// down), the express and normal frames chosen ahead of it, and for the
// express frame that waits the other frames chosen ahead of it. It keeps the
// last choice between forward and normal, which is the turn of the rule.
module hsr_tx_choice_fv
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_hsr_tx_pkg::*;
(
    input logic            clk,
    input logic            rst_free,
    input logic            enable,
    input logic            fwd_queued,
    input logic            fwd_valid,
    input hsr_word_t       fwd_word,
    input logic            exp_queued,
    input logic            exp_valid,
    input hsr_word_t       exp_word,
    input hsr_local_desc_t exp_desc,
    input logic            nrm_queued,
    input logic            nrm_valid,
    input hsr_word_t       nrm_word,
    input hsr_local_desc_t nrm_desc
);

  // ===========================================================================
  // Reset: held in the first cycle, free afterwards
  // ===========================================================================

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && rst_free;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  tbr_hsr_tx #(
      .PORT(PORT_A)
  ) u_tx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_enable         (enable),
      .i_net_id         ('0),
      .i_ptp_time       ('0),
      .i_phy_delay_ns   ('0),
      .i_fwd_queued     (fwd_queued),
      .i_fwd_valid      (fwd_valid),
      .i_fwd_word       (fwd_word),
      .o_fwd_ready      (),
      .i_exp_queued     (exp_queued),
      .i_exp_valid      (exp_valid),
      .i_exp_word       (exp_word),
      .i_exp_desc       (exp_desc),
      .o_exp_ready      (),
      .i_nrm_queued     (nrm_queued),
      .i_nrm_valid      (nrm_valid),
      .i_nrm_word       (nrm_word),
      .i_nrm_desc       (nrm_desc),
      .o_nrm_ready      (),
      .o_up             (),
      .i_stamp_pop      (1'b0),
      .o_stamp_valid    (),
      .o_stamp_lost     (),
      .o_stamp          (),
      .o_stamp_not_empty(),
      .o_count          (),
      .i_tx_clk         (clk),
      .i_tx_rst_n       (rst_n),
      .o_txd            (),
      .o_tx_en          (),
      .o_tx_er          ()
  );

  // ===========================================================================
  // Choices and waiting frames
  // ===========================================================================

  logic choose;
  logic flush;
  logic fwd_wait;
  logic exp_wait;
  logic nrm_wait;
  src_e pick;

  assign choose   = u_tx.choose;
  assign flush    = u_tx.flush;
  assign pick     = u_tx.pick;
  assign fwd_wait = fwd_queued;
  assign exp_wait = u_tx.exp_head_frame;
  assign nrm_wait = u_tx.nrm_head_frame;

  logic [1:0] exp_ahead_r = '0;
  logic [1:0] nrm_ahead_r = '0;
  logic [1:0] exp_passed_r = '0;
  src_e       last_r = SRC_NONE;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      exp_ahead_r  <= '0;
      nrm_ahead_r  <= '0;
      exp_passed_r <= '0;
      last_r       <= SRC_NONE;
    end else begin
      // frames chosen ahead of the waiting forwarded frame
      if (!fwd_wait || (choose && (pick == SRC_FWD))) begin
        exp_ahead_r <= '0;
        nrm_ahead_r <= '0;
      end else if (choose && (pick == SRC_EXP)) begin
        exp_ahead_r <= exp_ahead_r + 1'b1;
      end else if (choose && (pick == SRC_NRM)) begin
        nrm_ahead_r <= nrm_ahead_r + 1'b1;
      end

      // frames chosen ahead of the waiting express frame
      if (!exp_wait || (choose && (pick == SRC_EXP))) exp_passed_r <= '0;
      else if (choose) exp_passed_r <= exp_passed_r + 1'b1;

      if (choose && ((pick == SRC_FWD) || (pick == SRC_NRM))) last_r <= pick;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic one_express;
  logic one_normal;
  logic fwd_served;
  logic fwd_turn;
  logic normal_turn;
  logic express_next;

  // a waiting forwarded frame lets at most one express and one normal frame
  // go first, so it is chosen at the third choice at the latest
  assign one_express = !(choose && (pick == SRC_EXP) && fwd_wait) || (exp_ahead_r == '0);
  assign one_normal = !(choose && (pick == SRC_NRM) && fwd_wait) || (nrm_ahead_r == '0);
  assign fwd_served = !(choose && fwd_wait) || (pick != SRC_NONE);

  // forwarded and normal frames take turns while both wait
  assign fwd_turn = !(choose && (pick == SRC_FWD) && nrm_wait && !exp_wait) || (last_r == SRC_NRM);
  assign normal_turn = !(choose && (pick == SRC_NRM) && fwd_wait) || (last_r != SRC_NRM);

  // a waiting express frame lets at most one forwarded frame go first
  assign express_next = !(choose && exp_wait && (pick != SRC_EXP)) ||
      ((pick == SRC_FWD) && (exp_passed_r == '0));

  always_comb begin
    if (rst_n) begin
      assert (one_express);
      assert (one_normal);
      assert (fwd_served);
      assert (fwd_turn);
      assert (normal_turn);
      assert (express_next);
    end
  end

  // ===========================================================================
  // Inductive invariants: the counts against the choice state
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      assert ((exp_ahead_r <= 2'd1) && (nrm_ahead_r <= 2'd1) && (exp_passed_r <= 2'd1));
      assert ((exp_ahead_r == '0) || u_tx.ahead_r);
      assert ((nrm_ahead_r == '0) || u_tx.turn_fwd_r);
      assert ((exp_passed_r == '0) || !u_tx.ahead_r);
      assert (u_tx.turn_fwd_r == (last_r == SRC_NRM));
    end
  end

`ifdef CHECK_REACH
  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // the forwarded frame is chosen third, behind one express and one normal
      cover (choose && (pick == SRC_FWD) && (exp_ahead_r == 2'd1) && (nrm_ahead_r == 2'd1));
      // an express frame waits for one forwarded frame
      cover (choose && (pick == SRC_EXP) && (exp_passed_r == 2'd1));
      // forwarded after normal while both wait
      cover (choose && (pick == SRC_FWD) && nrm_wait && !exp_wait && (last_r == SRC_NRM));
    end
  end
`endif

endmodule
