// =============================================================================
// tbr_gpub_tal.sv : TAL in ms from multiplier and interval
// =============================================================================

module tbr_gpub_tal
  import tbr_gpub_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TAL_MULT_W-1:0] i_tal_mult,
    input  logic [    TIME_W-1:0] i_interval,
    output logic [     TAL_W-1:0] o_tal
);

  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned PART_W = TAL_MULT_W + HALF_W;
  localparam int unsigned SUM0_W = PART_W + 1;
  localparam int unsigned X_W = TAL_MULT_W + TIME_W + 1;
  localparam int unsigned QUARTER_W = HALF_W / 2;
  localparam int unsigned PROD_W = TAL_MULT_W + QUARTER_W;

  // ===========================================================================
  // Stage 1: four 8 x 9 products
  // ===========================================================================

  // Each multiplier bit gates one row straight from its register, so no
  // recoding of the multiplier sits between that register and the adders.
  logic [PROD_W-1:0] prod_r[4];

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < 4; q++) begin
      logic [QUARTER_W-1:0] quarter;
      logic [   PROD_W-1:0] sum;
      quarter = i_interval[q*QUARTER_W+:QUARTER_W];
      sum = '0;
      for (int b = 0; b < TAL_MULT_W; b++) begin
        sum = sum + (PROD_W'(quarter & {QUARTER_W{i_tal_mult[b]}}) << b);
      end
      prod_r[q] <= sum;
    end
  end

  // ===========================================================================
  // Stages 2 and 3: x + 999999 in two adds
  // ===========================================================================

  logic [SUM0_W-1:0] sum_lo_r;
  logic [PART_W-1:0] part_hi_r;
  logic [   X_W-1:0] rounded_r;

  always_ff @(posedge i_clk) begin
    sum_lo_r <= SUM0_W'(prod_r[0]) + (SUM0_W'(prod_r[1]) << QUARTER_W) + SUM0_W'(TAL_ROUND);
    part_hi_r <= PART_W'(prod_r[2]) + (PART_W'(prod_r[3]) << QUARTER_W);
    rounded_r <= {
      (X_W - HALF_W)'(part_hi_r) + (X_W - HALF_W)'(sum_lo_r[SUM0_W-1:HALF_W]), sum_lo_r[HALF_W-1:0]
    };
  end

  // ===========================================================================
  // Stages 4 to 8: divide by 15625 through its reciprocal
  // ===========================================================================

  logic [TAL_PRE_W-1:0] scaled;

  assign scaled = rounded_r[6+:TAL_PRE_W];

  tbr_gpub_cmul #(
      .IN_W   (TAL_PRE_W),
      .CONST_W(TAL_RECIP_W),
      .CONST  (TAL_RECIP),
      .SHIFT  (TAL_SHIFT),
      .OUT_W  (TAL_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_value(scaled),
      .o_value(o_tal)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [TAL_MULT_W-1:0] mult_hist    [TAL_LAT];
  logic [    TIME_W-1:0] interval_hist[TAL_LAT];
  logic [           3:0] warm_r;

  always_ff @(posedge i_clk) begin
    mult_hist[0]     <= i_tal_mult;
    interval_hist[0] <= i_interval;
    for (int s = 1; s < TAL_LAT; s++) begin
      mult_hist[s]     <= mult_hist[s-1];
      interval_hist[s] <= interval_hist[s-1];
    end
    if (!i_rst_n) warm_r <= '0;
    else if (warm_r != 4'(TAL_LAT)) warm_r <= warm_r + 1'b1;
  end

  // x + 999999 stays below 2^44 + 2^20, so bits above the scaled value are zero
  a_scaled_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r < 4'd3 || $isunknown(
      rounded_r
  ) || (rounded_r >> (6 + TAL_PRE_W)) == '0);

  // exact ceiling against a plain divide, simulation only
  a_tal_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r != 4'(TAL_LAT) || $isunknown(
      {mult_hist[TAL_LAT-1], interval_hist[TAL_LAT-1]}
  ) || 64'(o_tal) ==
      (64'(mult_hist[TAL_LAT-1]) * 64'(interval_hist[TAL_LAT-1]) + 64'd999_999) / 64'd1_000_000);
`endif

endmodule
