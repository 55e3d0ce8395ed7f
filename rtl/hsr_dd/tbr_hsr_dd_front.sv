// =============================================================================
// tbr_hsr_dd_front.sv : request intake, slot schedule, sweep and clear
// =============================================================================

module tbr_hsr_dd_front
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_hsr_dd_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input hsr_hdr_t     [PORT_N-1:0] i_hdr,
    input logic         [PORT_N-1:0] i_admitted,
    input hsr_end_req_t [PORT_N-1:0] i_end_req,

    output access_t             o_arb,
    output logic                o_clear,
    output logic    [SET_W-1:0] o_clear_set,
    output logic                o_write_slot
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
  // Slot counter
  // ===========================================================================

  logic [SLOT_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_r <= '0;
    else if (slot_r == SLOT_W'(SLOT_N - 1)) slot_r <= '0;
    else slot_r <= slot_r + 1'b1;
  end

  assign o_write_slot = slot_r[0];

  // ===========================================================================
  // Request registers
  // ===========================================================================

  // A request made while the RAMs are cleared is answered without the table.
  access_t [SRC_N-1:0] req_r;
  access_t [SRC_N-1:0] intake;

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      logic candidate;
      candidate = i_hdr[port].accept && i_hdr[port].has_tag && !i_hdr[port].own_src &&
          !i_hdr[port].own_dst;

      intake[SRC_HDR_A+port] = '0;
      intake[SRC_HDR_A+port].valid = i_hdr[port].valid;
      intake[SRC_HDR_A+port].kind = (candidate && ready_r) ? KIND_HDR : KIND_PASS;
      intake[SRC_HDR_A+port].source = SRC_W'(SRC_HDR_A + port);
      intake[SRC_HDR_A+port].port = 1'(port);
      intake[SRC_HDR_A+port].mac = i_hdr[port].src;
      intake[SRC_HDR_A+port].seq = SEQ_W'(i_hdr[port].seq);
      intake[SRC_HDR_A+port].candidate = candidate;
      intake[SRC_HDR_A+port].admitted = i_admitted[port];

      intake[SRC_END_A+port] = '0;
      intake[SRC_END_A+port].valid = i_end_req[port].valid;
      intake[SRC_END_A+port].kind      =
          (i_end_req[port].access && i_end_req[port].good && ready_r) ? KIND_END : KIND_PASS;
      intake[SRC_END_A+port].source = SRC_W'(SRC_END_A + port);
      intake[SRC_END_A+port].port = 1'(port);
      intake[SRC_END_A+port].mac = i_end_req[port].src;
      intake[SRC_END_A+port].seq = SEQ_W'(i_end_req[port].seq);
      intake[SRC_END_A+port].good = i_end_req[port].good;
      intake[SRC_END_A+port].keep = i_end_req[port].to_host && i_end_req[port].stored;
      intake[SRC_END_A+port].forwarded = i_end_req[port].forwarded;
    end
  end

  // only the valid bits are reset; the fields follow them
  always_ff @(posedge i_clk) begin
    req_r <= intake;
    if (!i_rst_n) begin
      for (int source = 0; source < SRC_N; source++) req_r[source].valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Hashes and waiting accesses
  // ===========================================================================

  access_t [SRC_N-1:0] pend_r;
  logic    [SRC_N-1:0] take;

  for (genvar source = 0; source < SRC_N; source++) begin : g_source
    assign take[source] = pend_r[source].valid && (slot_r == SLOT_W'(2 * source));

    always_ff @(posedge i_clk) begin
      if (req_r[source].valid) begin
        pend_r[source]        <= req_r[source];
        pend_r[source].set[0] <= tbr_dd_pkg::mac_hash(req_r[source].mac, tbr_dd_pkg::HASH_POLY0);
        pend_r[source].set[1] <= tbr_dd_pkg::mac_hash(req_r[source].mac, tbr_dd_pkg::HASH_POLY1);
      end
      if (!i_rst_n) pend_r[source].valid <= 1'b0;
      else if (take[source] && !req_r[source].valid) pend_r[source].valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Aging sweep
  // ===========================================================================

  localparam int unsigned PERIOD_W = $clog2(SWEEP_PERIOD);

  logic [PERIOD_W-1:0] period_r;
  logic                due_r;
  logic [   SET_W-1:0] sweep_set_r;
  logic                take_sweep;

  assign take_sweep = due_r && (slot_r == SLOT_W'(SLOT_SWEEP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r    <= '0;
      due_r       <= 1'b0;
      sweep_set_r <= '0;
    end else begin
      period_r <= period_r + 1'b1;
      if ((period_r == PERIOD_W'(SWEEP_PERIOD - 1)) && ready_r) due_r <= 1'b1;
      else if (take_sweep) due_r <= 1'b0;
      if (take_sweep) sweep_set_r <= sweep_set_r + 1'b1;
    end
  end

  // ===========================================================================
  // Slot choice
  // ===========================================================================

  always_comb begin
    o_arb = '0;
    for (int source = 0; source < SRC_N; source++) begin
      if (take[source]) o_arb = pend_r[source];
    end
    if (take_sweep) begin
      o_arb.valid       = 1'b1;
      o_arb.kind        = KIND_SWEEP;
      o_arb.set[0]      = sweep_set_r;
      o_arb.set[1]      = sweep_set_r;
      o_arb.sweep_stash = STASH_W'(sweep_set_r);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar source = 0; source < SRC_N; source++) begin : g_source_sva
    // a waiting access is taken before the next request of its source
    a_no_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[source].valid && !take[source] |-> !req_r[source].valid);

    // a waiting access is taken within one slot period
    logic [SLOT_W-1:0] wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !pend_r[source].valid || take[source]) wait_r <= '0;
      else wait_r <= wait_r + 1'b1;
    end

    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[source].valid |-> (wait_r < SLOT_W'(SLOT_N)));
  end

  // one access per slot, and only in read slots
  a_one_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({take, take_sweep}));

  a_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arb.valid |-> !slot_r[0]);

  // the table is read only after the clear
  a_clear_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arb.valid && (o_arb.kind != KIND_PASS) |-> ready_r);
`endif

endmodule
