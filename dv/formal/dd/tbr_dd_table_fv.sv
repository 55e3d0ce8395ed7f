// =============================================================================
// tbr_dd_table_fv.sv : proof harness of the table view of each decision
// =============================================================================

// The unit runs at its proof size after a reset in the first cycle. Both
// ports end frames of any source MAC with free trailers, lengths, status and
// stored flags, with free millisecond ticks; the register bus stays idle and
// requests of one port keep the spacing the unit asserts. Whenever a port
// access reaches the first decision stage, every candidate it sees must be
// valid, owned by the access's MAC and live at the table time of the decision
// exactly when the entry that the RAMs and the stash hold, with the write of
// the access ahead applied, is. The decision then acts on the table that
// every earlier access left, however close they came.
module tbr_dd_table_fv
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input logic                 clk,
    input dd_req_t [PORT_N-1:0] req_in,
    input logic                 tick
);

  localparam int unsigned LATENCY = 9;
  localparam int unsigned SPACING = LATENCY + 2;
  localparam int unsigned BANK_ENTRY_N = BANK_N * WAY_N;

  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  // ===========================================================================
  // Unit
  // ===========================================================================

  dd_req_t     [PORT_N-1:0] req;
  dd_verdict_t [PORT_N-1:0] verdict;

  tbr_dd u_dut (
      .i_clk    (clk),
      .i_rst_n  (!init),
      .i_cfg    ('0),
      .o_cfg    (),
      .i_tick_ms(tick),
      .i_req    (req),
      .o_verdict(verdict)
  );

  // requests of one port at least SPACING cycles apart
  logic [PORT_N-1:0][4:0] since_r;

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      req[port]       = req_in[port];
      req[port].valid = req_in[port].valid && !init;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      if (init) since_r[port] <= 5'(SPACING);
      else if (req[port].valid) since_r[port] <= 5'd1;
      else if (since_r[port] != 5'(SPACING)) since_r[port] <= since_r[port] + 1'b1;
    end
  end

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      if (req[port].valid) assume (since_r[port] == 5'(SPACING));
    end
  end

  // ===========================================================================
  // Table as the RAMs and the stash hold it, and the write in flight
  // ===========================================================================

  // This block names the unit's own registers and RAMs, and is the only part
  // of the harness that does.
  access_t               acc;
  write_t                ahead;
  logic    [ TIME_W-1:0] now;
  logic    [ TIME_W-1:0] forget;
  entry_t  [ENTRY_N-1:0] held;
  logic    [ENTRY_N-1:0] seen_valid;
  logic    [ENTRY_N-1:0] seen_own;
  logic    [ENTRY_N-1:0] seen_live;

  assign acc        = u_dut.dec_acc;
  assign ahead      = u_dut.write_r;
  assign now        = u_dut.dec_now;
  assign forget     = u_dut.forget;
  assign seen_valid = u_dut.u_decide.valid;
  assign seen_own   = u_dut.u_decide.own;
  assign seen_live  = u_dut.u_decide.live;

  for (genvar bank = 0; bank < BANK_N; bank++) begin : g_bank_view
    for (genvar way = 0; way < WAY_N; way++) begin : g_way_view
      localparam int unsigned E = bank * WAY_N + way;
      always_comb begin
        held[E] = u_dut.u_table.g_bank[bank].g_way[way].u_ram.g_flop.mem_r[acc.set[bank]];
        if (ahead.valid && (ahead.set[bank] == acc.set[bank])) begin
          if (ahead.put[E]) held[E] = ahead.data;
          else if (ahead.kill[E]) held[E].valid = 1'b0;
        end
      end
    end
  end

  for (genvar slot = 0; slot < STASH_N; slot++) begin : g_stash_view
    localparam int unsigned E = BANK_ENTRY_N + slot;
    always_comb begin
      held[E] = u_dut.u_table.stash_r[slot];
      if (ahead.valid) begin
        if (ahead.put[E]) held[E] = ahead.data;
        else if (ahead.kill[E]) held[E].valid = 1'b0;
      end
    end
  end

  // the table as the read and match stages see it, with the write in flight
  access_t                    rd_acc;
  access_t                    m_acc;
  entry_t  [BANK_ENTRY_N-1:0] rd_held;
  entry_t  [     ENTRY_N-1:0] m_held;

  assign rd_acc = u_dut.u_table.rd_acc;
  assign m_acc  = u_dut.u_table.m_acc;

  for (genvar bank = 0; bank < BANK_N; bank++) begin : g_bank_stage
    for (genvar way = 0; way < WAY_N; way++) begin : g_way_stage
      localparam int unsigned E = bank * WAY_N + way;
      always_comb begin
        rd_held[E] = u_dut.u_table.g_bank[bank].g_way[way].u_ram.g_flop.mem_r[rd_acc.set[bank]];
        m_held[E]  = u_dut.u_table.g_bank[bank].g_way[way].u_ram.g_flop.mem_r[m_acc.set[bank]];
        if (ahead.valid && (ahead.set[bank] == rd_acc.set[bank])) begin
          if (ahead.put[E]) rd_held[E] = ahead.data;
          else if (ahead.kill[E]) rd_held[E].valid = 1'b0;
        end
        if (ahead.valid && (ahead.set[bank] == m_acc.set[bank])) begin
          if (ahead.put[E]) m_held[E] = ahead.data;
          else if (ahead.kill[E]) m_held[E].valid = 1'b0;
        end
      end
    end
  end

  for (genvar slot = 0; slot < STASH_N; slot++) begin : g_stash_stage
    localparam int unsigned E = BANK_ENTRY_N + slot;
    assign m_held[E] = held[E];
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // The read and match stages hold the table as it is, so that the decision
  // stage does. An invalid entry may differ in its other fields.
  always_comb begin
    if (!init && rd_acc.valid && (rd_acc.kind != KIND_PASS)) begin
      for (int e = 0; e < BANK_ENTRY_N; e++) begin
        assert (u_dut.u_table.rd_view[e].valid == rd_held[e].valid);
        if (rd_held[e].valid) assert (u_dut.u_table.rd_view[e] == rd_held[e]);
      end
    end
    if (!init && m_acc.valid && (m_acc.kind == KIND_PORT)) begin
      for (int e = 0; e < ENTRY_N; e++) begin
        assert (u_dut.u_table.m_valid[e] == m_held[e].valid);
        assert (u_dut.u_table.m_own[e] == (m_held[e].valid && (m_held[e].mac == m_acc.mac)));
        if (u_dut.u_table.m_own[e] && ((u_dut.u_table.m_own & (u_dut.u_table.m_own - 1'b1)) == '0)) begin
          assert (u_dut.u_table.m_own_entry == m_held[e]);
        end
      end
    end
  end

  // Accesses enter the table at most every second cycle, and only port
  // requests that pass it by run during the reset clear.
  always_comb begin
    if (!init && !u_dut.u_front.ready_r) begin
      assert (!rd_acc.valid || (rd_acc.kind == KIND_PASS));
      assert (!m_acc.valid || (m_acc.kind == KIND_PASS));
      assert (!acc.valid || (acc.kind == KIND_PASS));
      assert (!u_dut.judge_r.acc.valid || (u_dut.judge_r.acc.kind == KIND_PASS));
      assert (!ahead.valid);
    end
    if (!init) begin
      assert (u_dut.oldest_r == TIME_W'(u_dut.now_r - forget));
      if (acc.valid) assert (u_dut.dec_oldest == TIME_W'(now - forget));
      assert (u_dut.u_front.busy_r == rd_acc.valid);
      assert (!(rd_acc.valid && m_acc.valid));
      assert (!(m_acc.valid && acc.valid));
      assert (!(acc.valid && u_dut.judge_r.acc.valid));
    end
  end

  // every port access in flight carries the sets of its MAC
  function automatic logic sets_ok(input access_t access);
    return !access.valid || (access.kind != KIND_PORT) ||
        ((access.set[0] == mac_hash(access.mac, HASH_POLY0)) &&
         (access.set[1] == mac_hash(access.mac, HASH_POLY1)));
  endfunction

  always_comb begin
    if (!init) begin
      for (int port = 0; port < PORT_N; port++) assert (sets_ok(u_dut.u_front.pend_r[port]));
      assert (sets_ok(u_dut.u_table.rd_acc));
      assert (sets_ok(u_dut.u_table.m_acc));
      assert (sets_ok(acc));
      assert (sets_ok(u_dut.judge_r.acc));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (!init && acc.valid && (acc.kind == KIND_PORT)) begin
      for (int e = 0; e < ENTRY_N; e++) begin
        assert (seen_valid[e] == held[e].valid);
        assert (seen_own[e] == (held[e].valid && (held[e].mac == acc.mac)));
        assert (seen_live[e] == (held[e].valid && (TIME_W'(now - held[e].last) <= forget)));
      end
    end
  end

endmodule
