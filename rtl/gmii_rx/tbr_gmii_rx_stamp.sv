// =============================================================================
// tbr_gmii_rx_stamp.sv : SFD toggle capture and ingress stamp
// =============================================================================

module tbr_gmii_rx_stamp
  import tbr_pkg::*;
  import tbr_gmii_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // from the rx domain
    input logic i_sfd_toggle,

    input ptp_time_t                   i_ptp_time,
    input logic      [PHY_DELAY_W-1:0] i_phy_delay_ns,

    // stamp of the toggle value i_tag
    input  logic    i_tag,
    output tstamp_t o_stamp,
    output logic    o_busy
);

  localparam int unsigned DIFF_W = NS_W + 1;
  localparam int unsigned SEC_LO_W = SEC_W / 2;
  localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W;

  // ===========================================================================
  // Toggle synchronizer and edge
  // ===========================================================================

  logic toggle_sync;
  logic toggle_last_r;
  logic toggle_edge;

  tbr_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_toggle_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_sfd_toggle),
      .o_sync (toggle_sync)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) toggle_last_r <= 1'b0;
    else toggle_last_r <= toggle_sync;
  end

  assign toggle_edge = toggle_sync ^ toggle_last_r;

  // ===========================================================================
  // Pipeline valid bits
  // ===========================================================================

  logic cap_valid_r;
  logic s1_valid_r;
  logic s2_valid_r;
  logic s3_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
      s1_valid_r  <= 1'b0;
      s2_valid_r  <= 1'b0;
      s3_valid_r  <= 1'b0;
    end else begin
      cap_valid_r <= toggle_edge;
      s1_valid_r  <= cap_valid_r;
      s2_valid_r  <= s1_valid_r;
      s3_valid_r  <= s2_valid_r;
    end
  end

  assign o_busy = toggle_edge || cap_valid_r || s1_valid_r || s2_valid_r || s3_valid_r;

  // ===========================================================================
  // Capture
  // ===========================================================================

  ptp_time_t cap_time_r;
  logic      cap_tag_r;

  always_ff @(posedge i_clk) begin
    if (toggle_edge) begin
      cap_time_r <= i_ptp_time;
      cap_tag_r  <= toggle_sync;
    end
  end

  // ===========================================================================
  // Stage 1: fraction borrow, seconds low half minus one
  // ===========================================================================

  logic                   s1_tag_r;
  logic [      SEC_W-1:0] s1_sec_r;
  logic [       NS_W-1:0] s1_ns_r;
  logic                   s1_borrow_r;
  logic [PHY_DELAY_W-1:0] s1_phy_r;
  logic [   SEC_LO_W-1:0] s1_sec_lo_m1_r;
  logic                   s1_sec_lo_zero_r;

  always_ff @(posedge i_clk) begin
    if (cap_valid_r) begin
      s1_tag_r         <= cap_tag_r;
      s1_sec_r         <= cap_time_r.sec;
      s1_ns_r          <= cap_time_r.ns;
      s1_borrow_r      <= (cap_time_r.frac < STAMP_OFF_FRAC);
      s1_phy_r         <= i_phy_delay_ns;
      s1_sec_lo_m1_r   <= cap_time_r.sec[SEC_LO_W-1:0] - SEC_LO_W'(1);
      s1_sec_lo_zero_r <= (cap_time_r.sec[SEC_LO_W-1:0] == '0);
    end
  end

  // ===========================================================================
  // Stage 2: amount to subtract, seconds high half
  // ===========================================================================

  logic                   s2_tag_r;
  logic [      SEC_W-1:0] s2_sec_r;
  logic [      SEC_W-1:0] s2_sec_m1_r;
  logic [       NS_W-1:0] s2_ns_r;
  logic [STAMP_SUB_W-1:0] s2_sub_r;

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_tag_r <= s1_tag_r;
      s2_sec_r <= s1_sec_r;
      s2_sec_m1_r <= {s1_sec_r[SEC_W-1:SEC_LO_W] - SEC_HI_W'(s1_sec_lo_zero_r), s1_sec_lo_m1_r};
      s2_ns_r <= s1_ns_r;
      s2_sub_r <= STAMP_SUB_W'(STAMP_OFF_NS) + STAMP_SUB_W'(s1_phy_r) + STAMP_SUB_W'(s1_borrow_r);
    end
  end

  // ===========================================================================
  // Stage 3: nanoseconds difference
  // ===========================================================================

  logic              s3_tag_r;
  logic [ SEC_W-1:0] s3_sec_r;
  logic [ SEC_W-1:0] s3_sec_m1_r;
  logic [DIFF_W-1:0] s3_diff_r;

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_tag_r    <= s2_tag_r;
      s3_sec_r    <= s2_sec_r;
      s3_sec_m1_r <= s2_sec_m1_r;
      s3_diff_r   <= {1'b0, s2_ns_r} - DIFF_W'(s2_sub_r);
    end
  end

  // ===========================================================================
  // Stage 4: borrow from the seconds, store by toggle value
  // ===========================================================================

  tstamp_t stamp_r  [2];
  tstamp_t s3_stamp;
  logic    s3_neg;

  assign s3_neg = s3_diff_r[DIFF_W-1];

  always_comb begin
    if (s3_neg) begin
      s3_stamp.sec = s3_sec_m1_r;
      s3_stamp.ns  = s3_diff_r[NS_W-1:0] + NS_PER_SEC;
    end else begin
      s3_stamp.sec = s3_sec_r;
      s3_stamp.ns  = s3_diff_r[NS_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) stamp_r[s3_tag_r] <= s3_stamp;
  end

  assign o_stamp = stamp_r[i_tag];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // toggle changes are far apart, so each stage holds one stamp at most
  a_edge_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) toggle_edge |-> !cap_valid_r);

  // every stamp leaves the pipeline inside one second of range
  a_stamp_ns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> (s3_stamp.ns < NS_PER_SEC));
`endif

endmodule
