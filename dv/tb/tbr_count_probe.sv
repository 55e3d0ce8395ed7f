// =============================================================================
// tbr_count_probe.sv : time stamps of counter events and clears
// =============================================================================

module tbr_count_probe
  import tbr_tb_pkg::*;
#(
    parameter int UNIT  = 0,
    parameter int WIDTH = 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [WIDTH-1:0] i_event,
    input logic [WIDTH-1:0] i_clear
);

  timeunit 1ns; timeprecision 1fs;

  // the edge sees the values of the cycle that it ends
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int index = 0; index < WIDTH; index++) begin
        if (i_event[index]) probe_event_at[UNIT][index] = $realtime;
        if (i_clear[index]) probe_clear_at[UNIT][index] = $realtime;
        if (i_event[index] && i_clear[index]) probe_meets[UNIT][index]++;
      end
    end
  end

endmodule

// =============================================================================
// Bindings
// =============================================================================

// window 0: index port * 12 + counter
bind tbr_regs_file tbr_count_probe #(
    .UNIT (tbr_tb_pkg::PROBE_REGS),
    .WIDTH(PORT_N * COUNT_N)
) u_count_probe (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_event(i_count),
    .i_clear(count_clear)
);

// the clear of a DD counter is registered and acts in the acknowledge cycle
bind tbr_dd_regs tbr_count_probe #(
    .UNIT (tbr_tb_pkg::PROBE_DD),
    .WIDTH(CNT_N)
) u_count_probe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_event(i_event),
    .i_clear({
      g_count[5].clear_r,
      g_count[4].clear_r,
      g_count[3].clear_r,
      g_count[2].clear_r,
      g_count[1].clear_r,
      g_count[0].clear_r
    })
);

bind tbr_gsub_regs tbr_count_probe #(
    .UNIT (tbr_tb_pkg::PROBE_GSUB),
    .WIDTH(CNT_N)
) u_count_probe (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_event(i_count_inc),
    .i_clear(count_clear)
);

bind tbr_tx_regs tbr_count_probe #(
    .UNIT (tbr_tb_pkg::PROBE_TX),
    .WIDTH(12)
) u_count_probe (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_event(counter_event),
    .i_clear(counter_clear)
);

// DD requests of both ports, the earliest sign of a decision and its counts
bind tbr_dd tbr_count_probe #(
    .UNIT (tbr_tb_pkg::PROBE_DD_REQ),
    .WIDTH(2)
) u_count_probe (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_event({i_req[1].valid, i_req[0].valid}),
    .i_clear(2'b00)
);
