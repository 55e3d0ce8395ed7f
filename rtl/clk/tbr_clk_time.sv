// =============================================================================
// tbr_clk_time.sv : carry-split PTP and monotonic time counters
// =============================================================================

// Each part of the time is one stage behind the part below it, so every
// stage holds one addition. Index n below means the n-th rate step: after a
// clock edge the fraction holds index n, the nanoseconds index n-1, the low
// seconds index n-2 and the high seconds index n-3. The outputs take every
// part at index n-3.
module tbr_clk_time
  import tbr_pkg::*;
  import tbr_clk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input rate_t i_rate,

    // step: offsets with the rate added, used once one cycle later
    input logic                       i_step_go,
    input logic signed [NS_SUM_W-1:0] i_step_off[4],

    // set: the nanoseconds load at the end of this cycle, the seconds follow
    input logic             i_set_go,
    input logic [SEC_W-1:0] i_set_sec,
    input logic [ NS_W-1:0] i_set_ns,

    output ptp_time_t  o_ptp_time,
    output mono_time_t o_mono_time,
    output logic       o_tick_us,
    output logic       o_tick_ms
);

  localparam logic signed [NS_SUM_W-1:0] WRAP[4] = '{WRAP_NONE, WRAP_UP, WRAP_DOWN, WRAP_UP2};

  // ===========================================================================
  // Fraction
  // ===========================================================================

  logic [FRAC_W-1:0] frac_r;
  logic              frac_carry_r;
  logic [       7:0] rate_ns_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_r       <= '0;
      frac_carry_r <= 1'b0;
      rate_ns_r    <= '0;
    end else begin
      {frac_carry_r, frac_r} <= {1'b0, frac_r} + {1'b0, i_rate.frac};
      rate_ns_r              <= i_rate.ns;
    end
  end

  // ===========================================================================
  // Wrap offsets, one cycle ahead of the nanoseconds stage
  // ===========================================================================

  logic signed [NS_SUM_W-1:0] offset_r[4];
  logic signed [NS_SUM_W-1:0] rate_ns;

  // The step offsets arrive with the rate already added, so the step flag
  // selects between a register and a sum and reaches no adder.
  assign rate_ns = $signed({25'd0, i_rate.ns});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < 4; k++) offset_r[k] <= WRAP[k];
    end else begin
      for (int k = 0; k < 4; k++) begin
        offset_r[k] <= i_step_go ? i_step_off[k] : rate_ns + WRAP[k];
      end
    end
  end

  // ===========================================================================
  // Nanoseconds
  // ===========================================================================

  // All four wrap candidates are formed in parallel and the sign bits pick
  // one, so the stage holds a single 33-bit addition. The seconds change is
  // passed on decoded, one flag for each of +2, +1 and -1. Each addition is
  // split in two, with the upper half formed for both carries out of the
  // lower half, because a full-width carry chain followed by the selection
  // missed the core clock.
  localparam int unsigned NS_LO_W = 16;
  localparam int unsigned NS_HI_W = NS_SUM_W - NS_LO_W;

  logic        [    NS_W-1:0] ns_r;
  logic                       sec_up2_r;
  logic                       sec_up1_r;
  logic                       sec_down_r;
  logic        [   NS_LO_W:0] ns_lo_sum    [4];
  logic        [ NS_HI_W-1:0] ns_hi_sum    [4] [2];
  logic signed [NS_SUM_W-1:0] ns_cand      [4];
  logic        [    NS_W-1:0] ns_nxt;
  logic                       sec_up2_nxt;
  logic                       sec_up1_nxt;
  logic                       sec_down_nxt;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      ns_lo_sum[k] = {1'b0, ns_r[NS_LO_W-1:0]} + {1'b0, offset_r[k][NS_LO_W-1:0]}
                   + (NS_LO_W + 1)'(frac_carry_r);
      for (int carry = 0; carry < 2; carry++) begin
        ns_hi_sum[k][carry] = NS_HI_W'(ns_r[NS_W-1:NS_LO_W]) + offset_r[k][NS_SUM_W-1:NS_LO_W]
                            + NS_HI_W'(carry);
      end
      ns_cand[k] = {ns_hi_sum[k][ns_lo_sum[k][NS_LO_W]], ns_lo_sum[k][NS_LO_W-1:0]};
    end
    sec_up2_nxt  = 1'b0;
    sec_up1_nxt  = 1'b0;
    sec_down_nxt = 1'b0;
    if (!ns_cand[3][NS_SUM_W-1]) begin
      ns_nxt      = ns_cand[3][NS_W-1:0];
      sec_up2_nxt = 1'b1;
    end else if (!ns_cand[1][NS_SUM_W-1]) begin
      ns_nxt      = ns_cand[1][NS_W-1:0];
      sec_up1_nxt = 1'b1;
    end else if (!ns_cand[0][NS_SUM_W-1]) begin
      ns_nxt = ns_cand[0][NS_W-1:0];
    end else begin
      ns_nxt       = ns_cand[2][NS_W-1:0];
      sec_down_nxt = 1'b1;
    end
  end

  logic set_lo_go_r;
  logic set_hi_go_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ns_r        <= '0;
      sec_up2_r   <= 1'b0;
      sec_up1_r   <= 1'b0;
      sec_down_r  <= 1'b0;
      set_lo_go_r <= 1'b0;
      set_hi_go_r <= 1'b0;
    end else begin
      if (i_set_go) begin
        ns_r       <= i_set_ns;
        sec_up2_r  <= 1'b0;
        sec_up1_r  <= 1'b0;
        sec_down_r <= 1'b0;
      end else begin
        ns_r       <= ns_nxt;
        sec_up2_r  <= sec_up2_nxt;
        sec_up1_r  <= sec_up1_nxt;
        sec_down_r <= sec_down_nxt;
      end
      set_lo_go_r <= i_set_go;
      set_hi_go_r <= set_lo_go_r;
    end
  end

  // ===========================================================================
  // Seconds
  // ===========================================================================

  logic [SEC_LO_W-1:0] sec_lo_r;
  logic [SEC_HI_W-1:0] sec_hi_r;
  logic                sec_inc_r;
  logic                sec_dec_r;
  logic [SEC_LO_W-1:0] sec_lo_up2;
  logic [SEC_LO_W-1:0] sec_lo_up1;
  logic [SEC_LO_W-1:0] sec_lo_down;
  logic [SEC_LO_W-1:0] sec_lo_nxt;
  logic                sec_inc_nxt;

  // The three neighbours and their carries come from sec_lo_r alone, and the
  // decoded flags only pick one of them. A sum with the signed change as an
  // operand put the flags at the head of the carry chain.
  assign sec_lo_up2  = sec_lo_r + SEC_LO_W'(2);
  assign sec_lo_up1  = sec_lo_r + SEC_LO_W'(1);
  assign sec_lo_down = sec_lo_r - SEC_LO_W'(1);

  always_comb begin
    if (sec_up2_r) begin
      sec_lo_nxt  = sec_lo_up2;
      sec_inc_nxt = sec_lo_r[SEC_LO_W-1:1] == '1;
    end else if (sec_up1_r) begin
      sec_lo_nxt  = sec_lo_up1;
      sec_inc_nxt = sec_lo_r == '1;
    end else if (sec_down_r) begin
      sec_lo_nxt  = sec_lo_down;
      sec_inc_nxt = 1'b0;
    end else begin
      sec_lo_nxt  = sec_lo_r;
      sec_inc_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sec_lo_r  <= '0;
      sec_inc_r <= 1'b0;
      sec_dec_r <= 1'b0;
      sec_hi_r  <= '0;
    end else begin
      if (set_lo_go_r) begin
        sec_lo_r  <= i_set_sec[SEC_LO_W-1:0];
        sec_inc_r <= 1'b0;
        sec_dec_r <= 1'b0;
      end else begin
        sec_lo_r  <= sec_lo_nxt;
        sec_inc_r <= sec_inc_nxt;
        sec_dec_r <= sec_down_r && (sec_lo_r == '0);
      end

      if (set_hi_go_r) sec_hi_r <= i_set_sec[SEC_W-1:SEC_LO_W];
      else if (sec_inc_r) sec_hi_r <= sec_hi_r + 1'b1;
      else if (sec_dec_r) sec_hi_r <= sec_hi_r - 1'b1;
    end
  end

  // ===========================================================================
  // Monotonic time and tick residues
  // ===========================================================================

  logic [MONO_LO_W-1:0] mono_lo_r;
  logic                 mono_carry_r;
  logic [MONO_HI_W-1:0] mono_hi_r;
  logic [RESIDUE_W-1:0] residue_r;
  logic [RESIDUE_W-1:0] residue_sum;
  logic                 tick_us_r;
  logic [   TICK_W-1:0] us_count_r;
  logic                 tick_ms_r;

  assign residue_sum = residue_r + RESIDUE_W'(rate_ns_r) + RESIDUE_W'(frac_carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mono_lo_r    <= '0;
      mono_carry_r <= 1'b0;
      mono_hi_r    <= '0;
      residue_r    <= '0;
      tick_us_r    <= 1'b0;
      us_count_r   <= '0;
      tick_ms_r    <= 1'b0;
    end else begin
      {mono_carry_r, mono_lo_r} <= {1'b0, mono_lo_r} + (MONO_LO_W + 1)'(rate_ns_r)
                                 + (MONO_LO_W + 1)'(frac_carry_r);
      mono_hi_r <= mono_hi_r + MONO_HI_W'(mono_carry_r);

      if (residue_sum >= NS_PER_US) begin
        residue_r <= residue_sum - NS_PER_US;
        tick_us_r <= 1'b1;
      end else begin
        residue_r <= residue_sum;
        tick_us_r <= 1'b0;
      end

      if (tick_us_r) us_count_r <= (us_count_r == TICK_LAST) ? '0 : us_count_r + 1'b1;
      tick_ms_r <= tick_us_r && (us_count_r == TICK_LAST);
    end
  end

  // ===========================================================================
  // Alignment to index n-3
  // ===========================================================================

  logic [   FRAC_W-1:0] frac_d_r    [3];
  logic [     NS_W-1:0] ns_d_r      [2];
  logic [ SEC_LO_W-1:0] sec_lo_d_r;
  logic [MONO_LO_W-1:0] mono_lo_d_r [2];
  logic [MONO_HI_W-1:0] mono_hi_d_r;
  logic [          1:0] tick_us_d_r;
  logic                 tick_ms_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_d_r    <= '{default: '0};
      ns_d_r      <= '{default: '0};
      sec_lo_d_r  <= '0;
      mono_lo_d_r <= '{default: '0};
      mono_hi_d_r <= '0;
      tick_us_d_r <= '0;
      tick_ms_d_r <= 1'b0;
    end else begin
      frac_d_r    <= '{frac_r, frac_d_r[0], frac_d_r[1]};
      ns_d_r      <= '{ns_r, ns_d_r[0]};
      sec_lo_d_r  <= sec_lo_r;
      mono_lo_d_r <= '{mono_lo_r, mono_lo_d_r[0]};
      mono_hi_d_r <= mono_hi_r;
      tick_us_d_r <= {tick_us_d_r[0], tick_us_r};
      tick_ms_d_r <= tick_ms_r;
    end
  end

  assign o_ptp_time.sec   = {sec_hi_r, sec_lo_d_r};
  assign o_ptp_time.ns    = ns_d_r[1];
  assign o_ptp_time.frac  = frac_d_r[2];
  assign o_mono_time.ns   = {mono_hi_d_r, mono_lo_d_r[1]};
  assign o_mono_time.frac = frac_d_r[2];
  assign o_tick_us        = tick_us_d_r[1];
  assign o_tick_ms        = tick_ms_d_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // nanoseconds always inside one second, internally and published
  a_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ns_r < NS_PER_SEC) && (o_ptp_time.ns < NS_PER_SEC));

  // the lowest candidate is never negative and the highest never a second or
  // more, so the pick always lands in range
  a_ns_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ns_cand[2][NS_SUM_W-1] && (ns_cand[3] < 33'sd1_000_000_000));

  // at most one seconds change at a time
  a_sec_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sec_up2_r, sec_up1_r, sec_down_r}
  ));

  // a set and a step never meet in the pipeline
  a_set_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_set_go && i_step_go));

  // a millisecond tick is always a microsecond tick
  a_ticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tick_ms |-> o_tick_us);

  // the residue stays below one microsecond
  a_residue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) residue_r < NS_PER_US);
`endif

endmodule
