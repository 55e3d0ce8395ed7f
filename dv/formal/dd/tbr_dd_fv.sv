// =============================================================================
// tbr_dd_fv.sv : proof harness of duplicate discard
// =============================================================================

// The unit runs at its proof size and starts from any state in which no
// access is in flight, the reset clear is done, the unit is enabled and the
// table holds the invariants below. Four nodes with arbitrary distinct MACs
// end frames on both ports with free sequence numbers, LanIds, lengths,
// status, stored flags and PRP trailers or none, with free millisecond ticks
// (NO_TICK holds them low). The register bus stays idle. Requests of one port
// keep the spacing the unit asserts.
//
// Node 0 carries the watched sequence number, chosen freely; the nodes are
// alike apart from their free MACs, so watching node 0 loses nothing. Node 0
// sends one stream as in tbr_dd_window_fv.sv: every PRP frame of the node
// carries a number at most WIN_N - 1 behind the highest number received from
// it, or less than half the number space ahead. A live entry of node 0 starts
// in a state that the window proof shows inductive: its base is the highest
// number received, no trial is open, and the watched number's stored and
// seen bits are its history while it is in the window. Without a live entry
// the history is empty and the stream starts at the next frame. A pass of the
// stream that moves the watched number out of the window ends its history.
module tbr_dd_fv
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input logic                         clk,
    input logic [PORT_N-1:0]            go,
    input logic [PORT_N-1:0][      1:0] node,
    input logic [PORT_N-1:0][SEQ_W-1:0] seq,
    input logic [PORT_N-1:0][      3:0] lan_id,
    input logic [PORT_N-1:0]            prp,
    input logic [PORT_N-1:0]            vlan,
    input logic [PORT_N-1:0][LEN_W-1:0] length,
    input logic [PORT_N-1:0]            good,
    input logic [PORT_N-1:0]            stored,
    input logic                         tick
);

  localparam int unsigned LATENCY = 9;
  localparam int unsigned SPACING = LATENCY + 2;
  localparam int unsigned SLOT_N = BANK_N * SET_N * WAY_N + STASH_N;
  localparam int unsigned HALF = 1 << (SEQ_W - 1);
  localparam int unsigned AGE_SLACK = 1000;  // ticks from expiry to removal

  // ===========================================================================
  // Start cycle and constants of the run
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  // registers without reset or initial value hold a free constant
  logic [     47:0] mac_r   [4];
  logic [SEQ_W-1:0] watch_r;

  always_ff @(posedge clk) begin
    for (int n = 0; n < 4; n++) mac_r[n] <= mac_r[n];
    watch_r <= watch_r;
  end


  always_comb begin
    for (int n = 0; n < 4; n++) begin
      for (int m = 0; m < n; m++) assume (mac_r[n] != mac_r[m]);
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  dd_req_t     [PORT_N-1:0] req;
  dd_verdict_t [PORT_N-1:0] verdict;

  tbr_dd u_dut (
      .i_clk    (clk),
      .i_rst_n  (1'b1),
      .i_cfg    ('0),
      .o_cfg    (),
      .i_tick_ms(tick),
      .i_req    (req),
      .o_verdict(verdict)
  );

`ifdef NO_TICK
  always_comb assume (!tick);
`endif


  // ===========================================================================
  // Start state
  // ===========================================================================

  // This block names the unit's own registers and RAMs, and is the only part
  // of the harness that does.
  entry_t              slot_entry   [SLOT_N];
  logic   [ SET_W-1:0] slot_set     [SLOT_N];
  logic   [       1:0] slot_bank    [SLOT_N];  // 2 for the stash
  logic                start_idle;
  logic   [TIME_W-1:0] start_now;
  logic   [TIME_W-1:0] start_forget;

  for (genvar bank = 0; bank < BANK_N; bank++) begin : g_bank_view
    for (genvar set = 0; set < SET_N; set++) begin : g_set_view
      for (genvar way = 0; way < WAY_N; way++) begin : g_way_view
        localparam int unsigned S = (bank * SET_N + set) * WAY_N + way;
        assign slot_entry[S] = u_dut.u_table.g_bank[bank].g_way[way].u_ram.g_flop.mem_r[set];
        assign slot_set[S]   = SET_W'(set);
        assign slot_bank[S]  = 2'(bank);
      end
    end
  end

  for (genvar slot = 0; slot < STASH_N; slot++) begin : g_stash_view
    localparam int unsigned S = BANK_N * SET_N * WAY_N + slot;
    assign slot_entry[S] = u_dut.u_table.stash_r[slot];
    assign slot_set[S]   = '0;
    assign slot_bank[S]  = 2'd2;
  end

  always_comb begin
    start_idle = u_dut.u_front.ready_r && !u_dut.u_front.busy_r && !u_dut.u_table.rd_acc.valid &&
        !u_dut.u_table.m_acc.valid && !u_dut.u_table.o_acc.valid && !u_dut.judge_r.acc.valid &&
        !u_dut.write_r.valid && u_dut.u_regs.o_enable;
    for (int port = 0; port < PORT_N; port++) begin
      if (u_dut.u_front.req_r[port].valid || u_dut.u_front.pend_r[port].valid) start_idle = 1'b0;
      for (int stage = 0; stage <= LAG_MAX; stage++) begin
        if (u_dut.hold_r[port][stage].valid) start_idle = 1'b0;
      end
    end
  end

  assign start_now = u_dut.now_r;
  assign start_forget = u_dut.u_regs.o_forget;

  // ===========================================================================
  // Table invariants at the start
  // ===========================================================================

  // Every valid entry holds one of the four nodes in a set its MAC hashes to
  // or in the stash, no node has two valid entries, and an open trial lies a
  // window to half the number space behind base. The sweep removes an expired
  // entry long before its age wraps, so no entry is older than the forget
  // time and AGE_SLACK ticks.
  always_comb begin
    if (init) begin
      assume (start_idle);
      assume ((start_forget != '0) && (start_forget <= FORGET_MAX));
      assume (u_dut.oldest_r == start_now - start_forget);
      for (int s = 0; s < SLOT_N; s++) begin
        if (slot_entry[s].valid) begin
          assume ((slot_entry[s].mac == mac_r[0]) || (slot_entry[s].mac == mac_r[1]) ||
                  (slot_entry[s].mac == mac_r[2]) || (slot_entry[s].mac == mac_r[3]));
          if (slot_bank[s] == 2'd0) assume (mac_hash(slot_entry[s].mac, HASH_POLY0) == slot_set[s]);
          if (slot_bank[s] == 2'd1) assume (mac_hash(slot_entry[s].mac, HASH_POLY1) == slot_set[s]);
          assume (TIME_W'(start_now - slot_entry[s].last) <= start_forget + TIME_W'(AGE_SLACK));
          if (slot_entry[s].trial) begin
            assume (SEQ_W'(slot_entry[s].base - slot_entry[s].tbase) >= SEQ_W'(WIN_N));
            assume (SEQ_W'(slot_entry[s].base - slot_entry[s].tbase) <= SEQ_W'(HALF));
          end
          for (int t = 0; t < s; t++) begin
            if (slot_entry[t].valid) assume (slot_entry[s].mac != slot_entry[t].mac);
          end
        end
      end
    end
  end

  // ===========================================================================
  // History of the watched pair, as its node entry records it
  // ===========================================================================

  logic               own_found;
  entry_t             own_entry;
  logic               own_live;
  logic   [SEQ_W-1:0] own_behind;
  logic   [SEQ_W-1:0] own_trial_behind;
  logic               in_main;
  logic               in_trial;
  logic   [POS_W-1:0] watch_pos;
  logic   [WIN_N-1:0] own_tseen;
  logic               host_start;
  logic               sub_start;

  always_comb begin
    own_found = 1'b0;
    own_entry = '0;
    for (int s = 0; s < SLOT_N; s++) begin
      if (slot_entry[s].valid && (slot_entry[s].mac == mac_r[0])) begin
        own_found = 1'b1;
        own_entry = slot_entry[s];
      end
    end
    own_live = own_found && (TIME_W'(start_now - own_entry.last) <= start_forget);
    own_behind = own_entry.base - watch_r;
    own_trial_behind = own_entry.tbase - watch_r;
    watch_pos = watch_r[POS_W-1:0];
    own_tseen = own_entry.tseen_a | own_entry.tseen_b;
    in_main = own_live && (own_behind <= SEQ_W'(WIN_N - 1));
    in_trial = own_live && own_entry.trial && (own_trial_behind <= SEQ_W'(WIN_N - 1));
    host_start       = (in_main && own_entry.stored[watch_pos]) ||
                       (in_trial && own_entry.tstored[watch_pos]);
    sub_start = (in_main && own_entry.seen[watch_pos]) || (in_trial && own_tseen[watch_pos]);
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic [PORT_N-1:0] req_prp;
  logic [PORT_N-1:0] req_own;
  logic [PORT_N-1:0] req_watch;

  // a PRP frame carries the suffix and the LSDUsize of an untagged or a vlan
  // frame of its length; any other frame carries neither
  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      logic [11:0] lsdu;
      lsdu = 12'(length[port]) - (vlan[port] ? 12'd22 : 12'd18);
      req[port].valid = go[port];
      req[port].src = mac_r[node[port]];
      req[port].length = length[port];
      req[port].good = good[port];
      req[port].trailer = prp[port] ? {16'(seq[port]), lan_id[port], lsdu, PRP_SUFFIX} :
                                      {16'(seq[port]), lan_id[port], lsdu, 16'h0000};
      req[port].stored = stored[port];
      req[port].vlan = vlan[port];
      req_prp[port] = good[port] && prp[port];
      req_own[port] = go[port] && req_prp[port] && (node[port] == 2'd0);
      req_watch[port] = req_own[port] && (seq[port] == watch_r);
    end
  end

  // frames of a legal length only, so the trailer rule above is exact
  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      if (go[port]) assume ((length[port] >= LEN_W'(64)) && (length[port] <= LEN_W'(FRAME_MAX)));
    end
  end

  // requests of one port at least SPACING cycles apart, none in flight at the
  // start
  logic [PORT_N-1:0][4:0] since_r;

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      if (go[port]) since_r[port] <= 5'd1;
      else if (since_r[port] != 5'(SPACING)) since_r[port] <= since_r[port] + 1'b1;
    end
  end

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      if (init) assume (since_r[port] == 5'(SPACING));
      if (go[port]) assume (since_r[port] == 5'(SPACING));
    end
  end

  // ===========================================================================
  // Stream of node 0
  // ===========================================================================

  logic              top_valid_r;
  logic [ SEQ_W-1:0] top_r;
  logic [ SEQ_W-1:0] top_mid;  // after port A's frame
  logic [ SEQ_W-1:0] top_nxt;
  logic              valid_mid;
  logic              valid_nxt;
  logic [PORT_N-1:0] ahead;

  always_comb begin
    ahead[PORT_A] = !top_valid_r || ((SEQ_W'(seq[PORT_A] - top_r) != '0) &&
                                     (SEQ_W'(seq[PORT_A] - top_r) < SEQ_W'(HALF)));
    top_mid = (req_own[PORT_A] && ahead[PORT_A]) ? seq[PORT_A] : top_r;
    valid_mid = top_valid_r || req_own[PORT_A];
    ahead[PORT_B] = !valid_mid || ((SEQ_W'(seq[PORT_B] - top_mid) != '0) &&
                                   (SEQ_W'(seq[PORT_B] - top_mid) < SEQ_W'(HALF)));
    top_nxt = (req_own[PORT_B] && ahead[PORT_B]) ? seq[PORT_B] : top_mid;
    valid_nxt = valid_mid || req_own[PORT_B];
  end

  always_ff @(posedge clk) begin
    top_valid_r <= valid_nxt;
    top_r       <= top_nxt;
  end

  // frames of the stream only
  always_comb begin
    if (req_own[PORT_A] && !ahead[PORT_A])
      assume (SEQ_W'(top_r - seq[PORT_A]) <= SEQ_W'(WIN_N - 1));
    if (req_own[PORT_B] && !ahead[PORT_B])
      assume (SEQ_W'(top_mid - seq[PORT_B]) <= SEQ_W'(WIN_N - 1));
  end

  // the entry state of the window proof
  always_comb begin
    if (init) begin
      assume (top_valid_r == own_live);
      if (own_live) begin
        assume (top_r == own_entry.base);
        assume (!own_entry.trial);
      end
    end
  end

  // the watched number is in the window after port A's and after both frames
  logic in_window_mid;
  logic in_window_nxt;

  assign in_window_mid = valid_mid && (SEQ_W'(top_mid - watch_r) <= SEQ_W'(WIN_N - 1));
  assign in_window_nxt = valid_nxt && (SEQ_W'(top_nxt - watch_r) <= SEQ_W'(WIN_N - 1));

  // ===========================================================================
  // Requests as they meet their verdicts
  // ===========================================================================

  logic [PORT_N-1:0][LATENCY-1:0] pend_valid_r;
  logic [PORT_N-1:0][LATENCY-1:0] pend_watch_r;
  logic [PORT_N-1:0][LATENCY-1:0] pend_stored_r;
  logic [PORT_N-1:0][LATENCY-1:0] pend_own_r;
  logic [PORT_N-1:0][LATENCY-1:0] pend_window_r;
  logic [PORT_N-1:0]              req_window;

  assign req_window[PORT_A] = in_window_mid;
  assign req_window[PORT_B] = in_window_nxt;

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      pend_valid_r[port]  <= {pend_valid_r[port][LATENCY-2:0], go[port]};
      pend_watch_r[port]  <= {pend_watch_r[port][LATENCY-2:0], req_watch[port]};
      pend_stored_r[port] <= {pend_stored_r[port][LATENCY-2:0], stored[port]};
      pend_own_r[port]    <= {pend_own_r[port][LATENCY-2:0], req_own[port]};
      pend_window_r[port] <= {pend_window_r[port][LATENCY-2:0], req_window[port]};
    end
  end

  always_comb begin
    if (init) begin
      for (int port = 0; port < PORT_N; port++) assume (pend_valid_r[port] == '0);
    end
  end

  logic [PORT_N-1:0] out_valid;
  logic [PORT_N-1:0] out_watch;
  logic [PORT_N-1:0] out_stored;
  logic [PORT_N-1:0] out_own;
  logic [PORT_N-1:0] out_window;

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      out_valid[port]  = pend_valid_r[port][LATENCY-1];
      out_watch[port]  = pend_watch_r[port][LATENCY-1] && out_valid[port];
      out_stored[port] = pend_stored_r[port][LATENCY-1];
      out_own[port]    = pend_own_r[port][LATENCY-1] && out_valid[port];
      out_window[port] = pend_window_r[port][LATENCY-1];
    end
  end

  // ===========================================================================
  // Deliveries of the watched pair, port A's verdict before port B's
  // ===========================================================================

  // A frame of node 0 that moves the watched number out of the window ends its
  // history.

  logic              host_done_r;
  logic              sub_done_r;
  logic [PORT_N-1:0] host_now;
  logic [PORT_N-1:0] sub_now;
  logic [PORT_N-1:0] host_before;
  logic [PORT_N-1:0] sub_before;
  logic              host_done_nxt;
  logic              sub_done_nxt;

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      host_now[port] = out_watch[port] && verdict[port].host_accept && out_stored[port];
      sub_now[port]  = out_watch[port] && verdict[port].sub_accept;
    end
    host_before[PORT_A] = host_done_r;
    sub_before[PORT_A]  = sub_done_r;
    host_before[PORT_B] = host_done_r;
    sub_before[PORT_B]  = sub_done_r;
    if (out_own[PORT_A]) begin
      host_before[PORT_B] = out_window[PORT_A] && (host_done_r || host_now[PORT_A]);
      sub_before[PORT_B]  = out_window[PORT_A] && (sub_done_r || sub_now[PORT_A]);
    end
    host_done_nxt = host_before[PORT_B];
    sub_done_nxt  = sub_before[PORT_B];
    if (out_own[PORT_B]) begin
      host_done_nxt = out_window[PORT_B] && (host_before[PORT_B] || host_now[PORT_B]);
      sub_done_nxt  = out_window[PORT_B] && (sub_before[PORT_B] || sub_now[PORT_B]);
    end
  end

  always_ff @(posedge clk) begin
    host_done_r <= host_done_nxt;
    sub_done_r  <= sub_done_nxt;
  end

  always_comb begin
    if (init) begin
      assume (host_done_r == host_start);
      assume (sub_done_r == sub_start);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      // one verdict per request, a fixed number of cycles after it
      assert (verdict[port].valid == out_valid[port]);

`ifdef CHECK_ONCE
      // within its window the pair reaches the host and supervision once
      assert (!(host_now[port] && host_before[port]));
      assert (!(sub_now[port] && sub_before[port]));
`else
      // the first stored copy reaches the host, the first copy supervision
      if (out_watch[port] && out_stored[port]) begin
        assert (verdict[port].host_accept || host_before[port]);
      end
      if (out_watch[port]) assert (verdict[port].sub_accept || sub_before[port]);
`endif
    end
  end

endmodule
