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
  // Nanoseconds
  // ===========================================================================

  // The nanoseconds are held as a low part of NS_LO_W bits and a high part
  // that counts units of 2^NS_LO_W ns. 10^9 is a multiple of 2^9, so a wrap
  // changes the high part alone, and without a step the high part only takes
  // the carry of the low part. The high part of a step is added one cycle
  // ahead. The loop then holds no sum wider than the low part: a full-width
  // sum with the fraction carry at its lowest bit missed the core clock in
  // the node.
  localparam int unsigned NS_LO_W = 9;
  localparam int unsigned NS_HI_W = NS_W - NS_LO_W;
  localparam int unsigned STEP_HI_W = NS_SUM_W - NS_LO_W;
  localparam logic [NS_HI_W-1:0] NS_HI_LAST = NS_HI_W'((NS_PER_SEC >> NS_LO_W) - 1'b1);

  // the seconds flags are copied once per part of the seconds stage
  localparam int unsigned SEC_PART_W = 8;
  localparam int unsigned SEC_PART_N = SEC_LO_W / SEC_PART_W;

  logic        [   NS_LO_W-1:0] ns_lo_r;
  logic        [   NS_HI_W-1:0] ns_hi_r;
  logic        [      NS_W-1:0] ns_r;
  logic        [   NS_LO_W-1:0] offset_lo_r;
  logic                         step_r;
  logic signed [ STEP_HI_W-1:0] step_hi      [4];
  logic signed [ STEP_HI_W-1:0] step_sum     [4] [3];
  logic signed [ STEP_HI_W-1:0] step_cand_r  [2] [4];
  logic        [   NS_HI_W-1:0] step_hi_nxt  [2];
  logic        [           2:0] step_sec_nxt [2];
  logic        [     NS_LO_W:0] ns_lo_sum;
  logic                         ns_lo_carry;
  logic        [   NS_HI_W-1:0] ns_hi_inc;
  logic                         ns_hi_last;
  logic                         ns_hi_wrap;
  logic        [   NS_HI_W-1:0] ns_hi_nxt;
  logic                         sec_up2_nxt;
  logic                         sec_up1_nxt;
  logic                         sec_down_nxt;

  // copies kept apart, each for a share of the readers
  (* keep = "true" *)
  logic        [   NS_HI_W-1:0] ns_hi_copy_r [3];
  (* keep = "true" *)
  logic        [SEC_PART_N-1:0] sec_up2_r;
  (* keep = "true" *)
  logic        [SEC_PART_N-1:0] sec_up1_r;
  (* keep = "true" *)
  logic        [SEC_PART_N-1:0] sec_down_r;

  assign ns_r = {ns_hi_r, ns_lo_r};

  // Low offset, one cycle ahead. The rate has no high bits, and the step
  // offsets arrive with the rate already added.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_lo_r <= '0;
      step_r      <= 1'b0;
    end else begin
      offset_lo_r <= i_step_go ? i_step_off[0][NS_LO_W-1:0] : NS_LO_W'(i_rate.ns);
      step_r      <= i_step_go;
    end
  end

  // low part
  assign ns_lo_sum   = {1'b0, ns_lo_r} + {1'b0, offset_lo_r} + (NS_LO_W + 1)'(frac_carry_r);
  assign ns_lo_carry = ns_lo_sum[NS_LO_W];

  // high part without a step
  assign ns_hi_inc   = ns_hi_r + 1'b1;
  assign ns_hi_last  = ns_hi_r == NS_HI_LAST;
  assign ns_hi_wrap  = ns_lo_carry && ns_hi_last;

  // The four step candidates, one for each wrap offset, are formed one cycle
  // ahead for both low-part carries of the step cycle. The low-part carry of
  // their own cycle is taken at the register input, and a wrap in that cycle
  // starts the step at zero. The sums read copies of the high part, so that
  // no bit of it drives more than four adders. The registers load in every
  // cycle because synthesis folded a load enable into the sums, with a
  // fan-out of over 80.
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      step_hi[k] = i_step_off[k][NS_SUM_W-1:NS_LO_W];
      for (int carry = 0; carry < 3; carry++) begin
        step_sum[k][carry] = $signed({3'b000, ns_hi_copy_r[carry]}) + step_hi[k] +
            STEP_HI_W'(carry);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int carry = 0; carry < 2; carry++) begin
      for (int k = 0; k < 4; k++) begin
        if (!ns_lo_carry) step_cand_r[carry][k] <= step_sum[k][carry];
        else if (!ns_hi_last) step_cand_r[carry][k] <= step_sum[k][carry+1];
        else step_cand_r[carry][k] <= step_hi[k] + STEP_HI_W'(carry);
      end
    end
  end

  // The sign bits pick one candidate for either carry, and the carry of the
  // step cycle selects between the two picks. The seconds change is passed on
  // decoded, one flag for each of +2, +1 and -1.
  always_comb begin
    for (int carry = 0; carry < 2; carry++) begin
      if (!step_cand_r[carry][3][STEP_HI_W-1]) begin
        step_hi_nxt[carry]  = step_cand_r[carry][3][NS_HI_W-1:0];
        step_sec_nxt[carry] = 3'b100;
      end else if (!step_cand_r[carry][1][STEP_HI_W-1]) begin
        step_hi_nxt[carry]  = step_cand_r[carry][1][NS_HI_W-1:0];
        step_sec_nxt[carry] = 3'b010;
      end else if (!step_cand_r[carry][0][STEP_HI_W-1]) begin
        step_hi_nxt[carry]  = step_cand_r[carry][0][NS_HI_W-1:0];
        step_sec_nxt[carry] = 3'b000;
      end else begin
        step_hi_nxt[carry]  = step_cand_r[carry][2][NS_HI_W-1:0];
        step_sec_nxt[carry] = 3'b001;
      end
    end

    if (step_r) begin
      ns_hi_nxt = step_hi_nxt[ns_lo_carry];
      {sec_up2_nxt, sec_up1_nxt, sec_down_nxt} = step_sec_nxt[ns_lo_carry];
    end else begin
      ns_hi_nxt = ns_lo_carry ? (ns_hi_last ? '0 : ns_hi_inc) : ns_hi_r;
      {sec_up2_nxt, sec_up1_nxt, sec_down_nxt} = {1'b0, ns_hi_wrap, 1'b0};
    end
  end

  logic set_lo_go_r;
  logic set_hi_go_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ns_lo_r      <= '0;
      ns_hi_r      <= '0;
      ns_hi_copy_r <= '{default: '0};
      sec_up2_r    <= '0;
      sec_up1_r    <= '0;
      sec_down_r   <= '0;
      set_lo_go_r  <= 1'b0;
      set_hi_go_r  <= 1'b0;
    end else begin
      if (i_set_go) begin
        ns_lo_r      <= i_set_ns[NS_LO_W-1:0];
        ns_hi_r      <= i_set_ns[NS_W-1:NS_LO_W];
        ns_hi_copy_r <= '{default: i_set_ns[NS_W-1:NS_LO_W]};
        sec_up2_r    <= '0;
        sec_up1_r    <= '0;
        sec_down_r   <= '0;
      end else begin
        ns_lo_r      <= ns_lo_sum[NS_LO_W-1:0];
        ns_hi_r      <= ns_hi_nxt;
        ns_hi_copy_r <= '{default: ns_hi_nxt};
        sec_up2_r    <= {SEC_PART_N{sec_up2_nxt}};
        sec_up1_r    <= {SEC_PART_N{sec_up1_nxt}};
        sec_down_r   <= {SEC_PART_N{sec_down_nxt}};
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
  logic [SEC_LO_W-1:0] sec_lo_nxt;
  logic                sec_inc_nxt;

  logic [SEC_LO_W-1:0] sec_lo_up2;
  logic [SEC_LO_W-1:0] sec_lo_up1;
  logic [SEC_LO_W-1:0] sec_lo_down;

  (* keep = "true" *)
  logic [SEC_LO_W-1:1] sec_lo_up2_upper;
  (* keep = "true" *)
  logic [SEC_LO_W-1:1] sec_lo_up1_upper;
  (* keep = "true" *)
  logic [SEC_LO_W-1:1] sec_lo_down_upper;

  // The three neighbours and their carries come from sec_lo_r alone, and the
  // decoded flags only pick one of them, each copy of a flag for its own
  // part of the bits. The neighbours are kept nets because synthesis folded
  // them into one sum with the flags as an operand, which put the flags,
  // unbuffered across all 32 bits, at the head of the carry chain. Bit 0 is
  // left out of the kept nets, as it is the same in two of them.
  assign sec_lo_up2_upper  = sec_lo_r[SEC_LO_W-1:1] + 1'b1;
  assign sec_lo_up1_upper  = sec_lo_r[SEC_LO_W-1:1] + sec_lo_r[0];
  assign sec_lo_down_upper = sec_lo_r[SEC_LO_W-1:1] - !sec_lo_r[0];

  assign sec_lo_up2        = {sec_lo_up2_upper, sec_lo_r[0]};
  assign sec_lo_up1        = {sec_lo_up1_upper, !sec_lo_r[0]};
  assign sec_lo_down       = {sec_lo_down_upper, !sec_lo_r[0]};

  always_comb begin
    for (int part = 0; part < SEC_PART_N; part++) begin
      if (sec_up2_r[part]) begin
        sec_lo_nxt[part*SEC_PART_W+:SEC_PART_W] = sec_lo_up2[part*SEC_PART_W+:SEC_PART_W];
      end else if (sec_up1_r[part]) begin
        sec_lo_nxt[part*SEC_PART_W+:SEC_PART_W] = sec_lo_up1[part*SEC_PART_W+:SEC_PART_W];
      end else if (sec_down_r[part]) begin
        sec_lo_nxt[part*SEC_PART_W+:SEC_PART_W] = sec_lo_down[part*SEC_PART_W+:SEC_PART_W];
      end else begin
        sec_lo_nxt[part*SEC_PART_W+:SEC_PART_W] = sec_lo_r[part*SEC_PART_W+:SEC_PART_W];
      end
    end
    if (sec_up2_r[0]) sec_inc_nxt = sec_lo_r[SEC_LO_W-1:1] == '1;
    else if (sec_up1_r[0]) sec_inc_nxt = sec_lo_r == '1;
    else sec_inc_nxt = 1'b0;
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
        sec_dec_r <= sec_down_r[0] && (sec_lo_r == '0);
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

  // in a step cycle the lowest candidate is never negative and the highest
  // never a second or more, so the pick always lands in range
  a_ns_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_r |-> !step_cand_r[ns_lo_carry][2][STEP_HI_W-1]
      && (step_cand_r[ns_lo_carry][3] <= $signed(
      {3'b000, NS_HI_LAST}
  )));

  // the four step offsets differ by whole seconds, so their low parts agree
  a_step_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_step_go |-> (i_step_off[1][NS_LO_W-1:0] == i_step_off[0][NS_LO_W-1:0])
      && (i_step_off[2][NS_LO_W-1:0] == i_step_off[0][NS_LO_W-1:0])
      && (i_step_off[3][NS_LO_W-1:0] == i_step_off[0][NS_LO_W-1:0]));

  // the copies of the high part follow it
  a_ns_hi_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ns_hi_copy_r[0] == ns_hi_r) && (ns_hi_copy_r[1] == ns_hi_r) && (ns_hi_copy_r[2] == ns_hi_r));

  // at most one seconds change at a time
  a_sec_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sec_up2_r[0], sec_up1_r[0], sec_down_r[0]}
  ));

  // the copies of each seconds flag agree
  a_sec_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((sec_up2_r == '0) || (sec_up2_r == '1)) && ((sec_up1_r == '0) || (sec_up1_r == '1))
      && ((sec_down_r == '0) || (sec_down_r == '1)));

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
