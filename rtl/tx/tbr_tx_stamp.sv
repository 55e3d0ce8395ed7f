// =============================================================================
// tbr_tx_stamp.sv : egress SFD stamp, last stamp and stamp FIFO
// =============================================================================

module tbr_tx_stamp
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SFD launch seen by the core, with the frame's request
    input logic                     i_sfd,
    input logic                     i_ts_req,
    input logic      [TS_TAG_W-1:0] i_tag,
    input ptp_time_t                i_ptp_time,
    input logic      [        15:0] i_phy_delay_ns,

    // last stamp
    output logic    o_last_valid,
    output tstamp_t o_last,

    // stamp FIFO
    input  logic   i_pop,
    output logic   o_pop_valid,
    output logic   o_pop_lost,
    output stamp_t o_pop_data,
    output logic   o_not_empty,
    output logic   o_lost
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int unsigned FIFO_W = $clog2(STAMP_FIFO_N);
  localparam logic signed [31:0] NS_SEC = 32'sd1_000_000_000;
  localparam int unsigned NS_LO_W = 18;
  localparam int unsigned NS_HI_W = 32 - NS_LO_W;

  // capture
  logic                       cap_valid_r;
  ptp_time_t                  cap_time_r;
  logic                       cap_req_r;
  logic        [TS_TAG_W-1:0] cap_tag_r;

  // fraction and adjustment
  logic                       s1_valid_r;
  logic        [   SEC_W-1:0] s1_sec_r;
  logic        [    NS_W-1:0] s1_ns_r;
  logic signed [        17:0] s1_adj_r;
  logic        [ NS_HI_W-1:0] s1_ns_hi_inc_r;
  logic        [ NS_HI_W-1:0] s1_ns_hi_dec_r;
  logic                       s1_req_r;
  logic        [TS_TAG_W-1:0] s1_tag_r;
  logic        [    FRAC_W:0] frac_sum;

  // nanosecond sum
  logic        [   NS_LO_W:0] ns_lo_sum;
  logic        [ NS_HI_W-1:0] ns_hi_sum;
  logic                       s2_valid_r;
  logic        [   SEC_W-1:0] s2_sec_r;
  logic signed [        31:0] s2_ns_r;
  logic                       s2_req_r;
  logic        [TS_TAG_W-1:0] s2_tag_r;

  // wrap candidates
  logic                       s3_valid_r;
  logic        [   SEC_W-1:0] s3_sec_r;
  logic        [        32:0] s3_sec_lo_inc_r;
  logic        [        32:0] s3_sec_lo_dec_r;
  logic        [    NS_W-1:0] s3_ns_r;
  logic        [    NS_W-1:0] s3_ns_plus_r;
  logic        [    NS_W-1:0] s3_ns_minus_r;
  logic                       s3_neg_r;
  logic                       s3_over_r;
  logic                       s3_req_r;
  logic        [TS_TAG_W-1:0] s3_tag_r;

  // low seconds
  logic                       s4_valid_r;
  logic        [        15:0] s4_sec_hi_r;
  logic        [        31:0] s4_sec_lo_r;
  logic        [         1:0] s4_carry_r;
  logic        [    NS_W-1:0] s4_ns_r;
  logic                       s4_req_r;
  logic        [TS_TAG_W-1:0] s4_tag_r;

  // result
  logic                       done_valid_r;
  tstamp_t                    done_r;
  logic                       done_req_r;
  logic        [TS_TAG_W-1:0] done_tag_r;

  // stamp FIFO
  logic        [    FIFO_W:0] head_r;
  logic        [    FIFO_W:0] tail_r;
  logic                       full;
  logic                       empty;
  logic                       push;
  logic                       lost_r;
  logic                       pop_lost_r;

  // ===========================================================================
  // Capture
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cap_valid_r <= 1'b0;
    else cap_valid_r <= i_sfd;
  end

  always_ff @(posedge i_clk) begin
    if (i_sfd) begin
      cap_time_r <= i_ptp_time;
      cap_req_r  <= i_ts_req;
      cap_tag_r  <= i_tag;
    end
  end

  // ===========================================================================
  // Latency removal, PHY delay and rounding
  // ===========================================================================

  assign frac_sum  = {1'b0, cap_time_r.frac} + {1'b0, STAMP_FRAC_ADD};

  // The sum of ns and the signed adjustment is split at the adjustment's
  // width: the high part is ns's own high bits, one more or one less, chosen
  // by the low carry and the adjustment's sign, from candidates of stage 1.
  assign ns_lo_sum = {1'b0, s1_ns_r[NS_LO_W-1:0]} + {1'b0, s1_adj_r};

  always_comb begin
    ns_hi_sum = NS_HI_W'(s1_ns_r[NS_W-1:NS_LO_W]);
    if (ns_lo_sum[NS_LO_W] && !s1_adj_r[NS_LO_W-1]) ns_hi_sum = s1_ns_hi_inc_r;
    else if (!ns_lo_sum[NS_LO_W] && s1_adj_r[NS_LO_W-1]) ns_hi_sum = s1_ns_hi_dec_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= cap_valid_r;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_sec_r <= cap_time_r.sec;
    s1_ns_r <= cap_time_r.ns;
    s1_adj_r <= $signed(
        {2'b00, i_phy_delay_ns}
    ) + $signed(
        18'(frac_sum[FRAC_W])
    ) - 18'(STAMP_NS_SUB);
    s1_ns_hi_inc_r <= NS_HI_W'(cap_time_r.ns[NS_W-1:NS_LO_W]) + 1'b1;
    s1_ns_hi_dec_r <= NS_HI_W'(cap_time_r.ns[NS_W-1:NS_LO_W]) - 1'b1;
    s1_req_r <= cap_req_r;
    s1_tag_r <= cap_tag_r;

    s2_sec_r <= s1_sec_r;
    s2_ns_r <= $signed({ns_hi_sum, ns_lo_sum[NS_LO_W-1:0]});
    s2_req_r <= s1_req_r;
    s2_tag_r <= s1_tag_r;

    s3_sec_r <= s2_sec_r;
    s3_sec_lo_inc_r <= {1'b0, s2_sec_r[31:0]} + 33'd1;
    s3_sec_lo_dec_r <= {1'b0, s2_sec_r[31:0]} - 33'd1;
    s3_ns_r <= NS_W'(s2_ns_r);
    s3_ns_plus_r <= NS_W'(s2_ns_r + NS_SEC);
    s3_ns_minus_r <= NS_W'(s2_ns_r - NS_SEC);
    s3_neg_r <= s2_ns_r < 0;
    s3_over_r <= s2_ns_r >= NS_SEC;
    s3_req_r <= s2_req_r;
    s3_tag_r <= s2_tag_r;

    s4_sec_hi_r <= s3_sec_r[SEC_W-1:32];
    s4_req_r <= s3_req_r;
    s4_tag_r <= s3_tag_r;
    if (s3_neg_r) begin
      s4_ns_r     <= s3_ns_plus_r;
      s4_sec_lo_r <= s3_sec_lo_dec_r[31:0];
      s4_carry_r  <= {s3_sec_lo_dec_r[32], 1'b0};
    end else if (s3_over_r) begin
      s4_ns_r     <= s3_ns_minus_r;
      s4_sec_lo_r <= s3_sec_lo_inc_r[31:0];
      s4_carry_r  <= {1'b0, s3_sec_lo_inc_r[32]};
    end else begin
      s4_ns_r     <= s3_ns_r;
      s4_sec_lo_r <= s3_sec_r[31:0];
      s4_carry_r  <= 2'b00;
    end
  end

  // high seconds: bit 1 of the carry is a borrow, bit 0 a carry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      done_r.ns <= s4_ns_r;
      done_r.sec <= {
        s4_sec_hi_r + {{15{s4_carry_r[1]}}, s4_carry_r[1] | s4_carry_r[0]}, s4_sec_lo_r
      };
      done_req_r <= s4_req_r;
      done_tag_r <= s4_tag_r;
    end
  end

  // ===========================================================================
  // Last stamp
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_last_valid <= 1'b0;
      o_last       <= '0;
    end else if (done_valid_r) begin
      o_last_valid <= 1'b1;
      o_last       <= done_r;
    end
  end

  // ===========================================================================
  // Stamp FIFO
  // ===========================================================================


  assign full  = (head_r[FIFO_W-1:0] == tail_r[FIFO_W-1:0]) && (head_r != tail_r);
  assign empty = (head_r == tail_r);
  assign push  = done_valid_r && done_req_r && !full;

  tbr_ram_1r1w #(
      .DEPTH(STAMP_FIFO_N),
      .WIDTH($bits(stamp_t))
  ) u_fifo (
      .i_clk    (i_clk),
      .i_wr_en  (push),
      .i_wr_addr(tail_r[FIFO_W-1:0]),
      .i_wr_data({done_tag_r, done_r}),
      .i_rd_en  (i_pop && !empty),
      .i_rd_addr(head_r[FIFO_W-1:0]),
      .o_rd_data(o_pop_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      tail_r      <= '0;
      lost_r      <= 1'b0;
      o_pop_valid <= 1'b0;
      pop_lost_r  <= 1'b0;
    end else begin
      if (push) tail_r <= tail_r + 1'b1;
      if (i_pop && !empty) head_r <= head_r + 1'b1;
      if (i_pop) begin
        o_pop_valid <= !empty;
        pop_lost_r  <= lost_r && !empty;
      end
      if (done_valid_r && done_req_r && full) lost_r <= 1'b1;
      else if (i_pop && !empty) lost_r <= 1'b0;
    end
  end

  assign o_pop_lost  = pop_lost_r;
  assign o_not_empty = !empty;
  assign o_lost      = done_valid_r && done_req_r && full;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // SFD launches are far apart, so the pipeline never holds two
  a_sfd_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sfd |-> !(cap_valid_r || s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r));

  a_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_valid_r |-> (done_r.ns < NS_PER_SEC));

  // the split sum equals the plain one
  a_ns_split_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> s2_ns_r == $past(
      $signed({2'b00, s1_ns_r}) + 32'(s1_adj_r)
  ));
`endif

endmodule
