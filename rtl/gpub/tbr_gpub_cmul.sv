// =============================================================================
// tbr_gpub_cmul.sv : pipelined multiply by a constant
// =============================================================================

module tbr_gpub_cmul #(
    parameter int unsigned               IN_W    = 38,
    parameter int unsigned               CONST_W = 36,
    parameter logic        [CONST_W-1:0] CONST   = '1,
    parameter int unsigned               SHIFT   = 49,
    parameter int unsigned               OUT_W   = 25
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [ IN_W-1:0] i_value,
    output logic [OUT_W-1:0] o_value
);

  import tbr_gpub_pkg::*;

  // 10-bit digits, as a 12 x 12 product leaves no margin in one slow-corner stage
  localparam int unsigned DIGIT_W = 10;
  localparam int unsigned IN_DIG = (IN_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned CONST_DIG = (CONST_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned PROD_DIG = IN_DIG + CONST_DIG;
  localparam int unsigned SUM_W = DIGIT_W + 3;
  localparam int unsigned SLICE_W = 32;
  localparam int unsigned SLICE_N = 3;
  localparam int unsigned WIDE_W = SLICE_N * SLICE_W;
  localparam int unsigned PP_N = IN_DIG * CONST_DIG;

  logic [   IN_DIG*DIGIT_W-1:0] value_wide;
  logic [CONST_DIG*DIGIT_W-1:0] const_wide;

  assign value_wide = (IN_DIG * DIGIT_W)'(i_value);
  assign const_wide = (CONST_DIG * DIGIT_W)'(CONST);

  // ===========================================================================
  // Stage 1: partial products
  // ===========================================================================

  logic [2*DIGIT_W-1:0] pp_r[IN_DIG][CONST_DIG];

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < IN_DIG; a++) begin
      for (int c = 0; c < CONST_DIG; c++) begin
        pp_r[a][c] <= value_wide[a*DIGIT_W+:DIGIT_W] * const_wide[c*DIGIT_W+:DIGIT_W];
      end
    end
  end

  // ===========================================================================
  // Stage 2: column sums
  // ===========================================================================

  logic [SUM_W-1:0] column_r[PROD_DIG];

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < PROD_DIG; col++) begin
      logic [SUM_W-1:0] acc;
      acc = '0;
      for (int a = 0; a < IN_DIG; a++) begin
        for (int c = 0; c < CONST_DIG; c++) begin
          if (a + c == col) acc = acc + SUM_W'(pp_r[a][c][DIGIT_W-1:0]);
          if (a + c + 1 == col) acc = acc + SUM_W'(pp_r[a][c][2*DIGIT_W-1:DIGIT_W]);
        end
      end
      column_r[col] <= acc;
    end
  end

  // ===========================================================================
  // Stages 3 to 5: carry propagation in slices
  // ===========================================================================

  // low 16 bits of every column, and the column carries one digit higher
  logic [WIDE_W-1:0] low_bits;
  logic [WIDE_W-1:0] carry_bits;

  always_comb begin
    low_bits   = '0;
    carry_bits = '0;
    for (int col = 0; col < PROD_DIG; col++) begin
      if ((col + 1) * DIGIT_W <= WIDE_W) begin
        low_bits[col*DIGIT_W+:DIGIT_W] = column_r[col][DIGIT_W-1:0];
      end
      if ((col + 2) * DIGIT_W <= WIDE_W) begin
        carry_bits[(col+1)*DIGIT_W+:SUM_W-DIGIT_W] = column_r[col][SUM_W-1:DIGIT_W];
      end
    end
  end

  logic [ WIDE_W-1:0] low_r  [SLICE_N];
  logic [ WIDE_W-1:0] carry_r[SLICE_N];
  logic [SLICE_N-1:0] cin_r;

  always_ff @(posedge i_clk) begin
    logic [SLICE_W:0] sum;

    sum = {1'b0, low_bits[SLICE_W-1:0]} + {1'b0, carry_bits[SLICE_W-1:0]};
    low_r[0]   <= {low_bits[WIDE_W-1:SLICE_W], sum[SLICE_W-1:0]};
    carry_r[0] <= carry_bits;
    cin_r[0]   <= sum[SLICE_W];

    for (int s = 1; s < SLICE_N; s++) begin
      sum = {1'b0, low_r[s-1][s*SLICE_W+:SLICE_W]} + {1'b0, carry_r[s-1][s*SLICE_W+:SLICE_W]}
          + (SLICE_W + 1)'(cin_r[s-1]);
      low_r[s]                     <= low_r[s-1];
      low_r[s][s*SLICE_W+:SLICE_W] <= sum[SLICE_W-1:0];
      carry_r[s]                   <= carry_r[s-1];
      cin_r[s]                     <= sum[SLICE_W];
    end
  end

  assign o_value = low_r[SLICE_N-1][SHIFT+:OUT_W];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (SHIFT + OUT_W <= WIDE_W)
    else $error("tbr_gpub_cmul: result bits beyond the %0d-bit product window", WIDE_W);
    assert (IN_W + CONST_W <= WIDE_W)
    else $error("tbr_gpub_cmul: product wider than %0d bits", WIDE_W);
    assert (2 * ((IN_DIG < CONST_DIG) ? IN_DIG : CONST_DIG) <= 8)
    else $error("tbr_gpub_cmul: too many terms for a %0d-bit column sum", SUM_W);
    assert (2 + SLICE_N == CMUL_LAT)
    else $error("tbr_gpub_cmul: latency differs from CMUL_LAT");
    assert (PP_N > 0);
  end

  // the result is the exact product slice, once the pipeline has refilled after reset
  logic [IN_W-1:0] value_hist[CMUL_LAT];
  logic [     3:0] warm_r;

  always_ff @(posedge i_clk) begin
    value_hist[0] <= i_value;
    for (int s = 1; s < CMUL_LAT; s++) value_hist[s] <= value_hist[s-1];
    if (!i_rst_n) warm_r <= '0;
    else if (warm_r != 4'(CMUL_LAT)) warm_r <= warm_r + 1'b1;
  end

  a_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r != 4'(CMUL_LAT) || $isunknown(
      value_hist[CMUL_LAT-1]
  ) || o_value ==
      OUT_W'(({{WIDE_W{1'b0}}, value_hist[CMUL_LAT-1]} * {{WIDE_W{1'b0}}, CONST}) >> SHIFT));
`endif

endmodule
