// =============================================================================
// tbr_hsr_regs_count.sv : saturating event counters, cleared by write
// =============================================================================

module tbr_hsr_regs_count #(
    parameter int unsigned COUNT_N = 34,
    parameter int unsigned INDEX_W = $clog2(COUNT_N)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [COUNT_N-1:0] i_event,

    // access of window 0
    input  logic               i_clear,
    input  logic [INDEX_W-1:0] i_index,
    output logic [       31:0] o_rdata
);

  logic [COUNT_N-1:0][31:0] count_r;
  logic [COUNT_N-1:0][31:0] count_nxt;
  logic [COUNT_N-1:0]       clear;

  // ===========================================================================
  // Count and clear
  // ===========================================================================

  always_comb begin
    for (int idx = 0; idx < COUNT_N; idx++) begin
      clear[idx] = i_clear && (i_index == INDEX_W'(idx));
    end
  end

  // The increment is formed from the counter alone and the clear selects
  // last, so the write decode only drives the final multiplexer.
  always_comb begin
    for (int idx = 0; idx < COUNT_N; idx++) begin
      logic [31:0] counted;
      counted = count_r[idx];
      if (i_event[idx] && (count_r[idx] != '1)) counted = count_r[idx] + 1'b1;
      if (clear[idx]) count_nxt[idx] = 32'(i_event[idx]);
      else count_nxt[idx] = counted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  always_comb begin
    o_rdata = '0;
    for (int idx = 0; idx < COUNT_N; idx++) begin
      if (i_index == INDEX_W'(idx)) o_rdata = count_r[idx];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar idx = 0; idx < COUNT_N; idx++) begin : g_sva
    // an event that meets its clearing write is kept
    a_clear_keeps_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear[idx] |=> (count_r[idx] == 32'($past(
        i_event[idx]
    ))));

    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r[idx] == '1) && !clear[idx] |=> (count_r[idx] == '1));
  end
`endif

endmodule
