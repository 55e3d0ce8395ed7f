// =============================================================================
// tbr_dd.sv : PRP duplicate discard
// =============================================================================

module tbr_dd
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_req_t                 i_cfg,
    output cfg_rsp_t                 o_cfg,
    input  logic                     i_tick_ms,
    input  dd_req_t     [PORT_N-1:0] i_req,
    output dd_verdict_t [PORT_N-1:0] o_verdict
);

  localparam int unsigned LATENCY = 9;

  // ===========================================================================
  // Settings, counters and table time
  // ===========================================================================

  logic                  enable;
  logic [    TIME_W-1:0] forget;
  logic [    TIME_W-1:0] now_r;
  logic [     CNT_N-1:0] event_r;
  logic [AGED_INC_W-1:0] aged_r;
  logic [     STASH_W:0] stash_used;

  tbr_dd_regs u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .o_cfg       (o_cfg),
      .i_event     (event_r),
      .i_aged      (aged_r),
      .i_stash_used(stash_used),
      .o_enable    (enable),
      .o_forget    (forget)
  );

  // The oldest last-seen time that is still live, the oldest that is still
  // recent (not quiet) and the oldest trial time that is still fresh, all in
  // step with now_r.
  logic [TIME_W-1:0] now_next;
  logic [TIME_W-1:0] oldest_r;
  logic [TIME_W-1:0] recent_r;
  logic [TIME_W-1:0] fresh_r;

  assign now_next = i_tick_ms ? now_r + 1'b1 : now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r    <= '0;
      oldest_r <= '0 - FORGET_RESET;
      recent_r <= '0 - QUIET_TIME + 1'b1;
      fresh_r  <= '0 - TRIAL_LIFE;
    end else begin
      now_r    <= now_next;
      oldest_r <= now_next - forget;
      recent_r <= now_next - QUIET_TIME + 1'b1;
      fresh_r  <= now_next - TRIAL_LIFE;
    end
  end

  // ===========================================================================
  // Intake and arbitration
  // ===========================================================================

  access_t             arb;
  logic                clear;
  logic    [SET_W-1:0] clear_set;

  tbr_dd_front u_front (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (enable),
      .i_req      (i_req),
      .o_arb      (arb),
      .o_clear    (clear),
      .o_clear_set(clear_set)
  );

  // ===========================================================================
  // Table: read, bypass and match
  // ===========================================================================

  write_t                write_r;
  judge_t                judge_r;
  access_t               dec_acc;
  logic    [ENTRY_N-1:0] dec_cand;
  logic    [ENTRY_N-1:0] dec_valid;
  logic    [ENTRY_N-1:0] dec_own;
  logic    [ENTRY_N-1:0] dec_live;
  entry_t                dec_own_entry;
  logic    [ TIME_W-1:0] dec_now;
  logic    [ TIME_W-1:0] dec_oldest;
  logic    [ TIME_W-1:0] dec_recent;
  logic    [ TIME_W-1:0] dec_fresh;
  logic    [ BANK_N-1:0] dec_ahead_set_eq;
  logic                  dec_ahead_mac_eq;
  logic    [  SEQ_W-1:0] match_seq;
  logic                  match_port;

  tbr_dd_table u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arb         (arb),
      .i_clear       (clear),
      .i_clear_set   (clear_set),
      .i_write       (write_r),
      .i_update_acc  (judge_r.acc),
      .i_now         (now_r),
      .i_oldest      (oldest_r),
      .i_recent      (recent_r),
      .i_fresh       (fresh_r),
      .o_acc         (dec_acc),
      .o_cand        (dec_cand),
      .o_valid       (dec_valid),
      .o_own         (dec_own),
      .o_live        (dec_live),
      .o_own_entry   (dec_own_entry),
      .o_now         (dec_now),
      .o_oldest      (dec_oldest),
      .o_recent      (dec_recent),
      .o_fresh       (dec_fresh),
      .o_ahead_set_eq(dec_ahead_set_eq),
      .o_ahead_mac_eq(dec_ahead_mac_eq),
      .o_match_seq   (match_seq),
      .o_match_port  (match_port),
      .o_stash_used  (stash_used)
  );

  // ===========================================================================
  // Decision: hit and row, then update
  // ===========================================================================

  // The decision takes two cycles and accesses come at most every second
  // cycle, so the write of the access ahead reaches the first stage as a
  // register and no state loops back within one cycle.
  judge_t dec_judge;
  rule_t  ahead_rule_r;

  tbr_dd_decide u_decide (
      .i_acc         (dec_acc),
      .i_cand        (dec_cand),
      .i_valid       (dec_valid),
      .i_own         (dec_own),
      .i_live        (dec_live),
      .i_own_entry   (dec_own_entry),
      .i_recent      (dec_recent),
      .i_fresh       (dec_fresh),
      .i_now         (dec_now),
      .i_oldest      (dec_oldest),
      .i_ahead_set_eq(dec_ahead_set_eq),
      .i_ahead_mac_eq(dec_ahead_mac_eq),
      .i_ahead       (write_r),
      .i_ahead_rule  (ahead_rule_r),
      .o_judge       (dec_judge)
  );

  // only the valid bit is reset; the fields follow it
  always_ff @(posedge i_clk) begin
    judge_r <= dec_judge;
    if (!i_rst_n) judge_r.acc.valid <= 1'b0;
  end

  write_t                       upd_write;
  dd_verdict_t                  upd_verdict;
  logic        [     CNT_N-1:0] upd_event;
  logic        [AGED_INC_W-1:0] upd_aged;

  tbr_dd_update u_update (
      .i_judge  (judge_r),
      .o_write  (upd_write),
      .o_verdict(upd_verdict),
      .o_event  (upd_event),
      .o_aged   (upd_aged)
  );

  // ===========================================================================
  // Write stage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r.valid <= 1'b0;
      event_r       <= '0;
      aged_r        <= '0;
    end else begin
      write_r.valid <= upd_write.valid;
      event_r       <= upd_event;
      aged_r        <= upd_aged;
    end
  end

  always_ff @(posedge i_clk) begin
    write_r.set  <= upd_write.set;
    write_r.put  <= upd_write.put;
    write_r.kill <= upd_write.kill;
    write_r.data <= upd_write.data;
    write_r.now  <= upd_write.now;
  end

  // The access in the match stage decides next, against this write, so the
  // row of the written entry is formed here for its number and port. Only the
  // access right behind uses it, and that is the access in the match stage.
  logic ahead_quiet;
  logic ahead_fresh;

  assign ahead_quiet = !time_live(upd_write.data.last, recent_r, now_r);
  assign ahead_fresh = time_live(upd_write.data.tlast, fresh_r, now_r);

  always_ff @(posedge i_clk) begin
    ahead_rule_r <= window_rule(upd_write.data, match_seq, match_port, ahead_quiet, ahead_fresh);
  end

  // ===========================================================================
  // Verdicts
  // ===========================================================================

  // A verdict enters its port's delay line at the stage of its wait for the
  // table, so every verdict leaves LATENCY cycles after its request.
  dd_verdict_t [PORT_N-1:0][LAG_MAX:0] hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        hold_r[port][0] <= '0;
        for (int stage = 1; stage <= LAG_MAX; stage++) hold_r[port][stage] <= hold_r[port][stage-1];
        if (upd_verdict.valid && (judge_r.acc.port == 1'(port))) begin
          hold_r[port][judge_r.acc.lag] <= upd_verdict;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < PORT_N; port++) o_verdict[port] = hold_r[port][LAG_MAX];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // one verdict per request, LATENCY cycles later, on the same port
  for (genvar port = 0; port < PORT_N; port++) begin : g_port_sva
    a_fixed_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[port].valid |-> ##LATENCY o_verdict[port].valid);

    a_no_stray_verdict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict[port].valid |-> $past(
        i_req[port].valid, LATENCY
    ));

    a_bad_rejected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[port].valid && !i_req[port].good |->
        ##LATENCY !o_verdict[port].host_accept && !o_verdict[port].sub_accept);

    // requests of one port keep the spacing the pipeline relies on
    a_req_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[port].valid |=> !i_req[port].valid [* (LATENCY + 1)]);
  end

  // a verdict never enters a delay stage that holds one
  for (genvar port = 0; port < PORT_N; port++) begin : g_hold_sva
    a_hold_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_verdict.valid && (judge_r.acc.port == 1'(port)) && (judge_r.acc.lag != '0) |->
        !hold_r[port][judge_r.acc.lag-1].valid);
  end

  // no write is in flight that the update stage would miss
  a_update_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) judge_r.acc.valid |-> !dec_acc.valid);

  // the access ahead and this one never both take one free entry
  a_bypass_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_acc.valid && (dec_acc.kind == KIND_PORT) && !dec_judge.hit && write_r.valid &&
    !dec_ahead_mac_eq && (write_r.now == dec_now) |->
      ((dec_judge.place & write_r.put & {{STASH_N{1'b1}},
        {WAY_N{dec_ahead_set_eq[1]}}, {WAY_N{dec_ahead_set_eq[0]}}}) == '0));

  // an open trial stays a window to 32,768 behind the main window
  a_trial_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_r.valid && (write_r.put != '0) && write_r.data.trial |->
      (SEQ_W'(write_r.data.base - write_r.data.tbase) >= SEQ_W'(WIN_N)) &&
      (SEQ_W'(write_r.data.base - write_r.data.tbase) <= SEQ_W'(1 << (SEQ_W - 1))));

  // a trial confirms only for a node quiet for QUIET_TIME, and only a trial
  // with a decision within TRIAL_LIFE is used
  a_confirm_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    judge_r.acc.valid && (judge_r.acc.kind == KIND_PORT) && judge_r.hit &&
    (judge_r.rule.row == ROW_C2) |->
      (TIME_W'(judge_r.now - judge_r.entry.last) >= QUIET_TIME));

  a_trial_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    judge_r.acc.valid && (judge_r.acc.kind == KIND_PORT) && judge_r.hit &&
    ((judge_r.rule.row == ROW_C2) || (judge_r.rule.row == ROW_C3)) |->
      judge_r.entry.trial && (TIME_W'(judge_r.now - judge_r.entry.tlast) <= TRIAL_LIFE));

  // a sweep only removes entries, a port access writes one entry
  a_write_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r.valid |-> $onehot0(
      write_r.put
  ) && ((write_r.put & write_r.kill) == '0));

  // ---------------------------------------------------------------------------
  // Delivery of one watched (node, sequence number) pair
  // ---------------------------------------------------------------------------

  // The first good PRP frame after reset picks the pair. Its first stored copy
  // must reach the host and its first copy supervision. While every later PRP
  // frame of its node stays within the window from it, the table is in use, no
  // node has found the table full and no tick could have aged the node out,
  // the pair reaches the host and supervision at most once. These are the
  // properties of the proof, for a pair picked at run time.
  typedef struct packed {
    logic        valid;
    logic        prp;
    logic        stored;
    logic [47:0] src;
    logic [15:0] seq;
  } watch_req_t;

  watch_req_t [PORT_N-1:0][LATENCY-1:0] watch_req_r;
  watch_req_t [PORT_N-1:0]              watch_out;
  logic                                 watch_valid_r;
  logic       [      47:0]              watch_src_r;
  logic       [      15:0]              watch_seq_r;
  logic                                 watch_armed_r;
  logic       [TIME_W-1:0]              watch_ticks_r;
  logic                                 host_done_r;
  logic                                 sub_done_r;
  logic       [PORT_N-1:0]              watch_pick;
  logic       [      47:0]              watch_src;
  logic       [      15:0]              watch_seq;
  logic       [PORT_N-1:0]              watch_hit;
  logic       [PORT_N-1:0]              watch_node;
  logic       [PORT_N-1:0]              watch_far;
  logic       [PORT_N-1:0]              host_now;
  logic       [PORT_N-1:0]              sub_now;
  logic       [PORT_N-1:0]              host_before;
  logic       [PORT_N-1:0]              sub_before;
  logic       [PORT_N-1:0]              armed_before;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      watch_req_r[port][0].valid <= i_rst_n && i_req[port].valid;
      watch_req_r[port][0].prp    <= i_req[port].good &&
          (i_req[port].trailer[15:0] == PRP_SUFFIX) &&
          (13'(i_req[port].trailer[27:16]) ==
           13'(i_req[port].length) - (i_req[port].vlan ? 13'd22 : 13'd18));
      watch_req_r[port][0].stored <= i_req[port].stored;
      watch_req_r[port][0].src <= i_req[port].src;
      watch_req_r[port][0].seq <= i_req[port].trailer[47:32];
      for (int stage = 1; stage < LATENCY; stage++) begin
        watch_req_r[port][stage] <= watch_req_r[port][stage-1];
      end
    end
  end

  // port A's verdict is decided first when both come in one cycle
  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      watch_out[port]       = watch_req_r[port][LATENCY-1];
      watch_out[port].valid = watch_out[port].valid && o_verdict[port].valid;
    end
    watch_pick[PORT_A] = !watch_valid_r && watch_out[PORT_A].valid && watch_out[PORT_A].prp;
    watch_pick[PORT_B] = !watch_valid_r && watch_out[PORT_B].valid && watch_out[PORT_B].prp &&
        !watch_pick[PORT_A];
    watch_src = watch_valid_r ? watch_src_r :
        watch_pick[PORT_A] ? watch_out[PORT_A].src : watch_out[PORT_B].src;
    watch_seq = watch_valid_r ? watch_seq_r :
        watch_pick[PORT_A] ? watch_out[PORT_A].seq : watch_out[PORT_B].seq;
    for (int port = 0; port < PORT_N; port++) begin
      watch_node[port] = watch_out[port].valid && watch_out[port].prp &&
          (watch_valid_r || (|watch_pick)) && (watch_out[port].src == watch_src);
      watch_hit[port] = watch_node[port] && (watch_out[port].seq == watch_seq);
      watch_far[port] = watch_node[port] && (16'(watch_out[port].seq - watch_seq) >= 16'(WIN_N));
      host_now[port] = watch_hit[port] && o_verdict[port].host_accept && watch_out[port].stored;
      sub_now[port] = watch_hit[port] && o_verdict[port].sub_accept;
    end
    host_before[PORT_A]  = host_done_r;
    sub_before[PORT_A]   = sub_done_r;
    host_before[PORT_B]  = host_done_r || host_now[PORT_A];
    sub_before[PORT_B]   = sub_done_r || sub_now[PORT_A];
    armed_before[PORT_A] = watch_armed_r;
    armed_before[PORT_B] = watch_armed_r && !watch_far[PORT_A];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_valid_r <= 1'b0;
      watch_armed_r <= 1'b0;
      watch_ticks_r <= '0;
      host_done_r   <= 1'b0;
      sub_done_r    <= 1'b0;
    end else begin
      if (|watch_pick) begin
        watch_valid_r <= 1'b1;
        watch_armed_r <= 1'b1;
        watch_src_r   <= watch_src;
        watch_seq_r   <= watch_seq;
      end
      if (|host_now) host_done_r <= 1'b1;
      if (|sub_now) sub_done_r <= 1'b1;

      if (|watch_node) watch_ticks_r <= '0;
      else if (i_tick_ms && (watch_ticks_r != '1)) watch_ticks_r <= watch_ticks_r + 1'b1;

      if ((|watch_far) || !enable || clear || event_r[CNT_TABLE_FULL] ||
          ((watch_ticks_r + 16'd2) >= forget)) begin
        watch_armed_r <= 1'b0;
      end
    end
  end

  for (genvar port = 0; port < PORT_N; port++) begin : g_watch_sva
    a_first_stored_to_host :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_hit[port] && watch_out[port].stored |->
        o_verdict[port].host_accept || host_before[port]);

    a_first_copy_to_sub :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_hit[port] |-> o_verdict[port].sub_accept || sub_before[port]);

    a_host_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_before[port] && host_now[port] |-> !host_before[port]);

    a_sub_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_before[port] && sub_now[port] |-> !sub_before[port]);
  end
`endif

endmodule
