// =============================================================================
// tbr_hsr_tx.sv : HSR ring port transmit, choice and GMII
// =============================================================================

module tbr_hsr_tx
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_tx_pkg::*;
  import tbr_hsr_tx_pkg::*;
#(
    parameter int unsigned PORT = PORT_A
) (
    input logic i_clk,
    input logic i_rst_n,

    // settings and time
    input logic                     i_enable,
    input logic      [NET_ID_W-1:0] i_net_id,
    input ptp_time_t                i_ptp_time,
    input logic      [        15:0] i_phy_delay_ns,

    // forward stream of the other port
    input  logic      i_fwd_queued,
    input  logic      i_fwd_valid,
    input  hsr_word_t i_fwd_word,
    output logic      o_fwd_ready,

    // local express stream
    input  logic            i_exp_queued,
    input  logic            i_exp_valid,
    input  hsr_word_t       i_exp_word,
    input  hsr_local_desc_t i_exp_desc,
    output logic            o_exp_ready,

    // local normal stream
    input  logic            i_nrm_queued,
    input  logic            i_nrm_valid,
    input  hsr_word_t       i_nrm_word,
    input  hsr_local_desc_t i_nrm_desc,
    output logic            o_nrm_ready,

    output logic o_up,

    // egress stamps
    input  logic   i_stamp_pop,
    output logic   o_stamp_valid,
    output logic   o_stamp_lost,
    output stamp_t o_stamp,
    output logic   o_stamp_not_empty,

    output hsr_tx_count_t o_count,

    // GMII transmit
    input  logic       i_tx_clk,
    input  logic       i_tx_rst_n,
    output logic [7:0] o_txd,
    output logic       o_tx_en,
    output logic       o_tx_er
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam logic LAN_ID = (PORT == PORT_B);

  // flags from the transmit side
  logic                           req_toggle;
  logic                           sfd_toggle;
  logic                           underrun_toggle;
  logic                           clk_toggle;

  // port state
  logic                           up;
  logic                           unused_down;
  logic                           flush;
  logic                           unused_clk_alive;
  logic                           request;
  logic                           sfd;
  logic                           underrun;

  // heads
  logic                           exp_fetch_r;
  logic                           nrm_fetch_r;
  logic                           exp_take;
  logic                           nrm_take;
  hsr_local_desc_t                exp_desc_r;
  hsr_local_desc_t                nrm_desc_r;
  logic                           exp_head_valid;
  hsr_word_t                      exp_head_word;
  logic                           exp_head_frame;
  logic                           nrm_head_valid;
  hsr_word_t                      nrm_head_word;
  logic                           nrm_head_frame;
  logic                           fwd_open_r;
  logic                           fwd_started_r;
  logic                           fwd_take;
  logic                           fwd_abandon;
  logic                           fwd_end_taken;
  logic                           abandon_r;
  logic                           fwd_head_valid;
  hsr_word_t                      fwd_head_word;
  logic                           unused_fwd_frame;

  // choice
  logic                           queued_r;
  logic                           req_pending_r;
  logic                           choose;
  logic                           ahead_r;
  logic                           turn_fwd_r;
  logic                           fwd_wait;
  logic                           exp_wait;
  logic                           nrm_wait;
  logic                           exp_blocked;
  src_e                           pick;
  src_e                           src_r;
  hsr_local_desc_t                pick_desc;
  logic                           ts_req_r;
  logic            [TS_TAG_W-1:0] ts_tag_r;

  // shaper and FIFO
  logic                           shaper_idle;
  logic                           shaper_head_valid;
  hsr_word_t                      shaper_head_word;
  logic                           shaper_pop;
  logic                           exp_pop;
  logic                           nrm_pop;
  logic                           fwd_pop;
  logic                           fifo_wr_rst_n;
  logic                           fifo_wr_valid;
  hsr_tx_word_t                   fifo_wr_data;
  logic                           fifo_wr_ready;
  logic                           fifo_wr_flush;
  logic                           fifo_rd_valid;
  hsr_tx_word_t                   fifo_rd_data;
  logic                           fifo_rd_ready;
  logic                           fifo_rd_flush;

  // stamps and events
  logic                           unused_last_valid;
  tstamp_t                        unused_last_stamp;
  logic                           unused_stamp_lost;
  hsr_tx_count_t                  count_r;

  // ===========================================================================
  // Flags and port state
  // ===========================================================================

  tbr_tx_port_state u_state (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_req_toggle     (req_toggle),
      .i_sfd_toggle     (sfd_toggle),
      .i_underrun_toggle(underrun_toggle),
      .i_clk_toggle     (clk_toggle),
      .i_tx_rst_n       (i_tx_rst_n),
      .i_fifo_flush     (fifo_wr_flush),
      .o_fifo_rst_n     (fifo_wr_rst_n),
      .o_up             (up),
      .o_down           (unused_down),
      .o_flush          (flush),
      .o_clk_alive      (unused_clk_alive),
      .o_request        (request),
      .o_sfd            (sfd),
      .o_underrun       (underrun)
  );

  assign o_up = up;

  // ===========================================================================
  // Head buffers
  // ===========================================================================

  // local streams are read ahead of the choice while the host has a frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_fetch_r <= 1'b0;
      nrm_fetch_r <= 1'b0;
    end else begin
      exp_fetch_r <= !flush && i_exp_queued;
      nrm_fetch_r <= !flush && i_nrm_queued;
    end
  end

  tbr_hsr_tx_head u_exp_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_fetch(exp_fetch_r),
      .i_valid(i_exp_valid),
      .i_word (i_exp_word),
      .o_ready(o_exp_ready),
      .o_take (exp_take),
      .o_valid(exp_head_valid),
      .o_word (exp_head_word),
      .o_frame(exp_head_frame),
      .i_pop  (exp_pop)
  );

  tbr_hsr_tx_head u_nrm_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_fetch(nrm_fetch_r),
      .i_valid(i_nrm_valid),
      .i_word (i_nrm_word),
      .o_ready(o_nrm_ready),
      .o_take (nrm_take),
      .o_valid(nrm_head_valid),
      .o_word (nrm_head_word),
      .o_frame(nrm_head_frame),
      .i_pop  (nrm_pop)
  );

  // the descriptor of the frame whose sof word is held
  always_ff @(posedge i_clk) begin
    if (exp_take && i_exp_word.sof) exp_desc_r <= i_exp_desc;
    if (nrm_take && i_nrm_word.sof) nrm_desc_r <= i_nrm_desc;
  end

  // The forward stream is read only from the cycle after its choice up to the
  // frame's eof word, so a frame counts as started at the fwd only once it is
  // chosen.
  tbr_hsr_tx_head u_fwd_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_fetch(fwd_open_r),
      .i_valid(i_fwd_valid),
      .i_word (i_fwd_word),
      .o_ready(o_fwd_ready),
      .o_take (fwd_take),
      .o_valid(fwd_head_valid),
      .o_word (fwd_head_word),
      .o_frame(unused_fwd_frame),
      .i_pop  (fwd_pop)
  );

  // a chosen forwarded frame whose level falls before its sof word was
  // dropped by the fwd, so the preamble is closed without it
  assign fwd_abandon   = fwd_open_r && !fwd_started_r && !fwd_take && !i_fwd_queued;
  assign fwd_end_taken = fwd_take && i_fwd_word.eof && (fwd_started_r || i_fwd_word.sof);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_open_r    <= 1'b0;
      fwd_started_r <= 1'b0;
      abandon_r     <= 1'b0;
    end else if (flush) begin
      fwd_open_r    <= 1'b0;
      fwd_started_r <= 1'b0;
      abandon_r     <= 1'b0;
    end else begin
      abandon_r <= fwd_abandon;
      if (choose) begin
        fwd_open_r    <= (pick == SRC_FWD);
        fwd_started_r <= 1'b0;
      end else if (fwd_abandon || fwd_end_taken) begin
        fwd_open_r <= 1'b0;
      end
      if (fwd_take && i_fwd_word.sof) fwd_started_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Frame-queued level and next-frame request
  // ===========================================================================

  assign fwd_wait = i_fwd_queued;
  assign exp_wait = exp_head_frame;
  assign nrm_wait = nrm_head_frame;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) queued_r <= 1'b0;
    else queued_r <= !flush && (fwd_wait || exp_wait || nrm_wait);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pending_r <= 1'b0;
    end else if (flush || choose) begin
      req_pending_r <= 1'b0;
    end else if (request) begin
      req_pending_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Choice
  // ===========================================================================

  assign choose      = req_pending_r && !flush && shaper_idle;
  assign exp_blocked = fwd_wait && ahead_r;

  always_comb begin
    if (exp_wait && !exp_blocked) pick = SRC_EXP;
    else if (fwd_wait && (exp_wait || !nrm_wait || turn_fwd_r)) pick = SRC_FWD;
    else if (nrm_wait) pick = SRC_NRM;
    else pick = SRC_NONE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      ahead_r    <= 1'b0;
      turn_fwd_r <= 1'b0;
    end else if (choose) begin
      case (pick)
        SRC_EXP: ahead_r <= fwd_wait;
        SRC_FWD: begin
          ahead_r    <= 1'b0;
          turn_fwd_r <= 1'b0;
        end
        SRC_NRM: begin
          ahead_r    <= ahead_r && fwd_wait;
          turn_fwd_r <= 1'b1;
        end
        default: ahead_r <= 1'b0;
      endcase
    end
  end

  assign pick_desc = (pick == SRC_EXP) ? exp_desc_r : nrm_desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      src_r    <= SRC_NONE;
      ts_req_r <= 1'b0;
    end else if (choose) begin
      src_r    <= pick;
      ts_req_r <= ((pick == SRC_EXP) || (pick == SRC_NRM)) && pick_desc.ts_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (choose) ts_tag_r <= pick_desc.ts_tag;
  end

  // ===========================================================================
  // Shaper
  // ===========================================================================

  assign fwd_pop = shaper_pop && (src_r == SRC_FWD);
  assign exp_pop = shaper_pop && (src_r == SRC_EXP);
  assign nrm_pop = shaper_pop && (src_r == SRC_NRM);

  always_comb begin
    case (src_r)
      SRC_FWD: begin
        shaper_head_valid = fwd_head_valid;
        shaper_head_word  = fwd_head_word;
      end
      SRC_EXP: begin
        shaper_head_valid = exp_head_valid;
        shaper_head_word  = exp_head_word;
      end
      SRC_NRM: begin
        shaper_head_valid = nrm_head_valid;
        shaper_head_word  = nrm_head_word;
      end
      default: begin
        shaper_head_valid = 1'b0;
        shaper_head_word  = '0;
      end
    endcase
  end

  tbr_hsr_tx_shaper #(
      .LAN_ID(LAN_ID)
  ) u_shaper (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_start     (choose),
      .i_src       (pick),
      .i_length    (pick_desc.length),
      .i_seq       (pick_desc.seq),
      .i_net_id    (i_net_id),
      .i_abandon   (abandon_r),
      .o_idle      (shaper_idle),
      .i_head_valid(shaper_head_valid),
      .i_head_word (shaper_head_word),
      .o_head_pop  (shaper_pop),
      .o_fifo_valid(fifo_wr_valid),
      .o_fifo_data (fifo_wr_data),
      .i_fifo_ready(fifo_wr_ready)
  );

  // ===========================================================================
  // Transmit FIFO and GMII transmitter
  // ===========================================================================

  tbr_async_fifo #(
      .WIDTH($bits(hsr_tx_word_t)),
      .DEPTH(TX_FIFO_DEPTH)
  ) u_fifo (
      .i_wr_clk  (i_clk),
      .i_wr_rst_n(fifo_wr_rst_n),
      .i_wr_valid(fifo_wr_valid && !flush),
      .i_wr_data (fifo_wr_data),
      .o_wr_ready(fifo_wr_ready),
      .o_wr_flush(fifo_wr_flush),
      .i_rd_clk  (i_tx_clk),
      .i_rd_rst_n(i_tx_rst_n),
      .o_rd_valid(fifo_rd_valid),
      .o_rd_data (fifo_rd_data),
      .i_rd_ready(fifo_rd_ready),
      .o_rd_flush(fifo_rd_flush)
  );

  tbr_tx_mac #(
      .word_t    (hsr_tx_word_t),
      .FRAME_CTRL(1'b1)
  ) u_mac (
      .i_tx_clk         (i_tx_clk),
      .i_tx_rst_n       (i_tx_rst_n),
      .i_fifo_valid     (fifo_rd_valid),
      .i_fifo_data      (fifo_rd_data),
      .o_fifo_ready     (fifo_rd_ready),
      .i_fifo_flush     (fifo_rd_flush),
      .i_queued         (queued_r),
      .o_req_toggle     (req_toggle),
      .o_sfd_toggle     (sfd_toggle),
      .o_underrun_toggle(underrun_toggle),
      .o_clk_toggle     (clk_toggle),
      .o_txd            (o_txd),
      .o_tx_en          (o_tx_en),
      .o_tx_er          (o_tx_er)
  );

  // ===========================================================================
  // Egress stamps
  // ===========================================================================

  tbr_tx_stamp u_stamp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sfd         (sfd),
      .i_ts_req      (ts_req_r),
      .i_tag         (ts_tag_r),
      .i_ptp_time    (i_ptp_time),
      .i_phy_delay_ns(i_phy_delay_ns),
      .o_last_valid  (unused_last_valid),
      .o_last        (unused_last_stamp),
      .i_pop         (i_stamp_pop),
      .o_pop_valid   (o_stamp_valid),
      .o_pop_lost    (o_stamp_lost),
      .o_pop_data    (o_stamp),
      .o_not_empty   (o_stamp_not_empty),
      .o_lost        (unused_stamp_lost)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r.sent_fwd   <= sfd && (src_r == SRC_FWD);
      count_r.sent_local <= sfd && ((src_r == SRC_EXP) || (src_r == SRC_NRM));
      count_r.stomped    <= underrun;
    end
  end

  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a request is served in the cycle after it has passed the synchronizer
  a_req_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_pending_r && !flush) |-> choose);

  // at most one express frame goes ahead of a waiting forwarded frame
  a_one_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && pick == SRC_EXP && fwd_wait) |-> !ahead_r);

  // a waiting forwarded frame is never passed over for a normal frame twice
  a_fwd_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && pick == SRC_NRM && fwd_wait) |-> turn_fwd_r == 1'b0);

  // a local frame starts at a sof word
  a_exp_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && (pick == SRC_EXP)) |-> exp_head_word.sof);

  a_nrm_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && (pick == SRC_NRM)) |-> nrm_head_word.sof);

  // nothing is read while the port is down
  a_no_read_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !up |-> !(o_fwd_ready || o_exp_ready || o_nrm_ready));

  // ---------------------------------------------------------------------------
  // Frames chosen ahead of waiting frames (proof hsr_tx_choice)
  // ---------------------------------------------------------------------------

  // Counted for the forwarded frame that waits since the level last rose, the
  // last forward choice or the port going down, and for the express frame
  // that waits; last_choice_r is the last of the forward and normal choices.
  logic [1:0] exp_ahead_r;
  logic [1:0] nrm_ahead_r;
  logic [1:0] exp_passed_r;
  src_e       last_choice_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      exp_ahead_r   <= '0;
      nrm_ahead_r   <= '0;
      exp_passed_r  <= '0;
      last_choice_r <= SRC_NONE;
    end else begin
      if (!fwd_wait || (choose && (pick == SRC_FWD))) begin
        exp_ahead_r <= '0;
        nrm_ahead_r <= '0;
      end else if (choose && (pick == SRC_EXP)) begin
        exp_ahead_r <= exp_ahead_r + 1'b1;
      end else if (choose && (pick == SRC_NRM)) begin
        nrm_ahead_r <= nrm_ahead_r + 1'b1;
      end
      if (!exp_wait || (choose && (pick == SRC_EXP))) exp_passed_r <= '0;
      else if (choose) exp_passed_r <= exp_passed_r + 1'b1;
      if (choose && ((pick == SRC_FWD) || (pick == SRC_NRM))) last_choice_r <= pick;
    end
  end

  // a waiting forwarded frame lets one express and one normal frame go first
  a_fwd_wait_express :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && (pick == SRC_EXP) && fwd_wait) |-> (exp_ahead_r == '0));

  a_fwd_wait_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && (pick == SRC_NRM) && fwd_wait) |-> (nrm_ahead_r == '0));

  a_fwd_wait_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && fwd_wait) |-> (pick != SRC_NONE));

  // forwarded and normal frames take turns while both wait
  a_turn_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && (pick == SRC_FWD) && nrm_wait && !exp_wait) |-> (last_choice_r == SRC_NRM));

  a_turn_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && (pick == SRC_NRM) && fwd_wait) |-> (last_choice_r != SRC_NRM));

  // a waiting express frame lets at most one forwarded frame go first
  a_exp_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (choose && exp_wait && (pick != SRC_EXP)) |-> ((pick == SRC_FWD) && (exp_passed_r == '0)));
`endif

endmodule
