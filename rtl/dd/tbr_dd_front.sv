// =============================================================================
// tbr_dd_front.sv : request intake, PRP test, arbitration and sweep
// =============================================================================

module tbr_dd_front
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_enable,
    input dd_req_t [PORT_N-1:0] i_req,

    output access_t             o_arb,
    output logic                o_clear,
    output logic    [SET_W-1:0] o_clear_set
);

  // ===========================================================================
  // Reset clear of the RAMs
  // ===========================================================================

  logic             ready_r;
  logic [SET_W-1:0] clear_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r     <= 1'b0;
      clear_set_r <= '0;
    end else if (!ready_r) begin
      clear_set_r <= clear_set_r + 1'b1;
      if (clear_set_r == SET_W'(SET_N - 1)) ready_r <= 1'b1;
    end
  end

  assign o_clear     = !ready_r;
  assign o_clear_set = clear_set_r;

  // ===========================================================================
  // Request registers
  // ===========================================================================

  dd_req_t [PORT_N-1:0] req_r;
  logic    [PORT_N-1:0] use_table_r;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      req_r[port] <= i_req[port];
    end
    if (!i_rst_n) begin
      for (int port = 0; port < PORT_N; port++) req_r[port].valid <= 1'b0;
      use_table_r <= '0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        use_table_r[port] <= i_req[port].valid && i_req[port].good && i_enable && ready_r;
      end
    end
  end

  // ===========================================================================
  // PRP test and hashes
  // ===========================================================================

  access_t [PORT_N-1:0] intake;

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      logic [12:0] lsdu;
      logic [12:0] lsdu_expect;
      logic        prp;
      logic [ 3:0] expect_lan;

      lsdu = {1'b0, req_r[port].trailer[27:16]};
      lsdu_expect = 13'(req_r[port].length) - (req_r[port].vlan ? 13'd22 : 13'd18);
      prp = (req_r[port].trailer[15:0] == PRP_SUFFIX) && (lsdu == lsdu_expect);
      expect_lan = (port == PORT_A) ? LAN_ID_A : LAN_ID_B;

      intake[port].valid = req_r[port].valid;
      intake[port].kind = (use_table_r[port] && prp) ? KIND_PORT : KIND_PASS;
      intake[port].port = 1'(port);
      intake[port].lag = '0;
      intake[port].mac = req_r[port].src;
      intake[port].set[0] = mac_hash(req_r[port].src, HASH_POLY0);
      intake[port].set[1] = mac_hash(req_r[port].src, HASH_POLY1);
      intake[port].sweep_stash = '0;
      intake[port].seq = prp ? SEQ_W'(req_r[port].trailer[47:32]) : '0;
      intake[port].stored = req_r[port].stored;
      intake[port].good = req_r[port].good;
      intake[port].prp = prp;
      intake[port].wrong_lan = prp && (req_r[port].trailer[31:28] != expect_lan);
      intake[port].lan_id = prp ? req_r[port].trailer[31:28] : '0;
    end
  end

  // ===========================================================================
  // Waiting requests
  // ===========================================================================

  // The table takes an access at most every second cycle, so that the first
  // decision stage of an access sees the write of the access ahead as a register.
  access_t [PORT_N-1:0] pend_r;
  logic    [PORT_N-1:0] take;
  logic                 busy_r;
  logic                 take_sweep;

  assign take[PORT_A] = pend_r[PORT_A].valid && !busy_r;
  assign take[PORT_B] = pend_r[PORT_B].valid && !busy_r && !take[PORT_A];

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      if (pend_r[port].valid && !take[port]) begin
        pend_r[port].lag <= pend_r[port].lag + 1'b1;
      end else if (intake[port].valid) begin
        pend_r[port] <= intake[port];
      end
    end
    if (!i_rst_n) begin
      for (int port = 0; port < PORT_N; port++) pend_r[port].valid <= 1'b0;
      busy_r <= 1'b0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        pend_r[port].valid <= intake[port].valid || (pend_r[port].valid && !take[port]);
      end
      busy_r <= (|take) || take_sweep;
    end
  end

  // ===========================================================================
  // Aging sweep
  // ===========================================================================

  localparam int unsigned PERIOD_W = $clog2(SWEEP_PERIOD);

  logic [PERIOD_W-1:0] period_r;
  logic                due_r;
  logic [   SET_W-1:0] sweep_set_r;

  // a sweep never delays a request that reaches arbitration in the next cycle
  assign take_sweep = due_r && !busy_r && !pend_r[PORT_A].valid && !pend_r[PORT_B].valid &&
      !intake[PORT_A].valid && !intake[PORT_B].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r    <= '0;
      due_r       <= 1'b0;
      sweep_set_r <= '0;
    end else begin
      period_r <= period_r + 1'b1;
      if (period_r == PERIOD_W'(SWEEP_PERIOD - 1) && ready_r) due_r <= 1'b1;
      else if (take_sweep) due_r <= 1'b0;
      if (take_sweep) sweep_set_r <= sweep_set_r + 1'b1;
    end
  end

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  always_comb begin
    o_arb = '0;
    if (take[PORT_A]) begin
      o_arb = pend_r[PORT_A];
    end else if (take[PORT_B]) begin
      o_arb = pend_r[PORT_B];
    end else if (take_sweep) begin
      o_arb.valid       = 1'b1;
      o_arb.kind        = KIND_SWEEP;
      o_arb.set[0]      = sweep_set_r;
      o_arb.set[1]      = sweep_set_r;
      o_arb.sweep_stash = sweep_set_r[STASH_W-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar port = 0; port < PORT_N; port++) begin : g_port_sva
    // a waiting request never meets a new one of its own port
    a_no_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[port].valid && !take[port] |-> !intake[port].valid);

    // the verdict latency holds the longest wait
    a_lag_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[port].valid && (pend_r[port].lag == LAG_W'(LAG_MAX)) |-> take[port]);
  end

  // port A waits only for an access taken in the cycle before
  a_a_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_r[PORT_A].valid |-> pend_r[PORT_A].lag <= LAG_W'(1));

  // no two accesses in consecutive cycles
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !o_arb.valid);
`endif

endmodule
