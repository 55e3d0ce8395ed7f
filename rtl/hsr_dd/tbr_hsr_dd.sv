// =============================================================================
// tbr_hsr_dd.sv : HSR duplicate discard
// =============================================================================

module tbr_hsr_dd
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_hsr_dd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  cfg_req_t                       i_cfg,
    output cfg_rsp_t                       o_cfg,
    input  logic                           i_tick_ms,
    input  hsr_hdr_t          [PORT_N-1:0] i_hdr,
    input  logic              [PORT_N-1:0] i_admitted,
    output hsr_fwd_verdict_t  [PORT_N-1:0] o_fwd_verdict,
    input  hsr_end_req_t      [PORT_N-1:0] i_end_req,
    output hsr_host_verdict_t [PORT_N-1:0] o_host_verdict,
    output hsr_dd_count_t     [PORT_N-1:0] o_count
);

  // ===========================================================================
  // Settings, counters and table time
  // ===========================================================================

  logic [    TIME_W-1:0] forget;
  logic [    TIME_W-1:0] now_r;
  logic [     CNT_N-1:0] event_r;
  logic [AGED_INC_W-1:0] aged_r;
  logic [     STASH_W:0] stash_used;

  tbr_hsr_dd_regs u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .o_cfg       (o_cfg),
      .i_event     (event_r),
      .i_aged      (aged_r),
      .i_stash_used(stash_used),
      .o_forget    (forget)
  );

  // The oldest last-seen time that is still live, the oldest that is still
  // recent (not quiet) and the oldest trial time that is still fresh, all in
  // step with now_r. The tick only selects between sums of registers, so the
  // input does not lead into a subtraction. FORGET can change between ticks.
  logic [TIME_W-1:0] now_step;
  logic [TIME_W-1:0] oldest_r;
  logic [TIME_W-1:0] recent_r;
  logic [TIME_W-1:0] fresh_r;

  assign now_step = now_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r    <= '0;
      oldest_r <= '0 - FORGET_RESET;
      recent_r <= '0 - QUIET_TIME + 1'b1;
      fresh_r  <= '0 - TRIAL_LIFE;
    end else if (i_tick_ms) begin
      now_r    <= now_step;
      oldest_r <= now_step - forget;
      recent_r <= now_step - QUIET_TIME + 1'b1;
      fresh_r  <= now_step - TRIAL_LIFE;
    end else begin
      oldest_r <= now_r - forget;
    end
  end

  // ===========================================================================
  // Intake and slots
  // ===========================================================================

  access_t             arb;
  logic                clear;
  logic    [SET_W-1:0] clear_set;
  logic                write_slot;

  tbr_hsr_dd_front u_front (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hdr       (i_hdr),
      .i_admitted  (i_admitted),
      .i_end_req   (i_end_req),
      .o_arb       (arb),
      .o_clear     (clear),
      .o_clear_set (clear_set),
      .o_write_slot(write_slot)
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
  node_t                 dec_own_entry;
  logic    [ TIME_W-1:0] dec_now;
  logic    [ TIME_W-1:0] dec_oldest;
  logic    [ TIME_W-1:0] dec_recent;
  logic    [ TIME_W-1:0] dec_fresh;
  logic    [ BANK_N-1:0] dec_ahead_set_eq;
  logic                  dec_ahead_mac_eq;
  logic    [  SEQ_W-1:0] match_seq;
  logic                  match_port;

  tbr_hsr_dd_table u_table (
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
  // Decide and update
  // ===========================================================================

  judge_t            dec_judge;
  tbr_dd_pkg::rule_t ahead_rule_r;

  tbr_hsr_dd_decide u_decide (
      .i_acc         (dec_acc),
      .i_cand        (dec_cand),
      .i_valid       (dec_valid),
      .i_own         (dec_own),
      .i_live        (dec_live),
      .i_own_entry   (dec_own_entry),
      .i_now         (dec_now),
      .i_oldest      (dec_oldest),
      .i_recent      (dec_recent),
      .i_fresh       (dec_fresh),
      .i_ahead_set_eq(dec_ahead_set_eq),
      .i_ahead_mac_eq(dec_ahead_mac_eq),
      .i_ahead       (write_r),
      .i_ahead_rule  (ahead_rule_r),
      .o_judge       (dec_judge)
  );

  // Only the valid bit is reset; the fields follow it. The outcome is kept
  // once more, one-hot, for the row of the written entry alone, because the
  // hit and row bits of judge_r also steer the whole written entry.
  logic [OUTCOME_N-1:0] outcome_r;

  always_ff @(posedge i_clk) begin
    judge_r   <= dec_judge;
    outcome_r <= write_outcome(dec_judge.hit, dec_judge.rule.row);
    if (!i_rst_n) judge_r.acc.valid <= 1'b0;
  end

  write_t                   upd_write;
  result_t                  upd_result;
  logic    [     CNT_N-1:0] upd_event;
  logic    [AGED_INC_W-1:0] upd_aged;

  tbr_hsr_dd_update u_update (
      .i_judge (judge_r),
      .o_write (upd_write),
      .o_result(upd_result),
      .o_event (upd_event),
      .o_aged  (upd_aged)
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
  // row of the written entry is formed here for its number and port. It is
  // formed for every outcome from the judge registers and chosen last.
  tbr_dd_pkg::rule_t ahead_rule;

  tbr_hsr_dd_ahead u_ahead (
      .i_seq        (judge_r.acc.seq),
      .i_port       (judge_r.acc.port),
      .i_entry      (judge_r.entry),
      .i_trial_shift(judge_r.rule.trial_shift),
      .i_trial_far  (judge_r.rule.trial_far),
      .i_judge_now  (judge_r.now),
      .i_outcome    (outcome_r),
      .i_match_seq  (match_seq),
      .i_match_port (match_port),
      .i_now        (now_r),
      .i_recent     (recent_r),
      .i_fresh      (fresh_r),
      .o_rule       (ahead_rule)
  );

  always_ff @(posedge i_clk) begin
    ahead_rule_r <= ahead_rule;
  end

  // ===========================================================================
  // Verdicts
  // ===========================================================================

  // Each source has at most one request in flight. Its verdict waits in
  // result_r until the request is LATENCY - 1 cycles old and then leaves
  // through the output register.
  logic    [SRC_N-1:0]            request;
  logic    [SRC_N-1:0][AGE_W-1:0] age_r;
  result_t [SRC_N-1:0]            result_r;
  result_t [SRC_N-1:0]            out_r;

  for (genvar port = 0; port < PORT_N; port++) begin : g_request
    assign request[SRC_HDR_A+port] = i_hdr[port].valid;
    assign request[SRC_END_A+port] = i_end_req[port].valid;
  end

  for (genvar source = 0; source < SRC_N; source++) begin : g_source
    logic due;

    assign due = (age_r[source] == AGE_W'(LATENCY - 1));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        age_r[source]    <= '0;
        result_r[source] <= '0;
        out_r[source]    <= '0;
      end else begin
        if (request[source]) age_r[source] <= AGE_W'(1);
        else if (due) age_r[source] <= '0;
        else if (age_r[source] != '0) age_r[source] <= age_r[source] + 1'b1;

        if (upd_result.valid && (judge_r.acc.source == SRC_W'(source))) begin
          result_r[source] <= upd_result;
        end else if (due) begin
          result_r[source] <= '0;
        end

        out_r[source] <= due ? result_r[source] : '0;
      end
    end
  end

  for (genvar port = 0; port < PORT_N; port++) begin : g_out
    assign o_fwd_verdict[port].valid    = out_r[SRC_HDR_A+port].valid;
    assign o_fwd_verdict[port].forward  = out_r[SRC_HDR_A+port].forward;
    assign o_fwd_verdict[port].refused  = out_r[SRC_HDR_A+port].refused;
    assign o_fwd_verdict[port].dup      = out_r[SRC_HDR_A+port].dup;
    assign o_host_verdict[port].valid   = out_r[SRC_END_A+port].valid;
    assign o_host_verdict[port].deliver = out_r[SRC_END_A+port].deliver;
    assign o_host_verdict[port].dup     = out_r[SRC_END_A+port].dup;
    assign o_count[port].fwd_dup        = out_r[SRC_HDR_A+port].dup;
    assign o_count[port].host_dup       = out_r[SRC_END_A+port].dup;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // both verdicts share one delay, which must cover the longest slot wait
  initial begin
    a_latency_fits :
    assert ((HSR_HDR_LAT == HSR_END_LAT) && (LATENCY >= 2 + SLOT_N + 5))
    else
      $error(
          "tbr_hsr_dd: verdict latencies %0d and %0d do not fit the pipeline",
          HSR_HDR_LAT,
          HSR_END_LAT
      );
  end

  for (genvar port = 0; port < PORT_N; port++) begin : g_port_sva
    // one verdict per request, LATENCY cycles later, on the same port
    a_hdr_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr[port].valid |-> ##LATENCY o_fwd_verdict[port].valid);

    a_end_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_req[port].valid |-> ##LATENCY o_host_verdict[port].valid);

    a_no_stray_fwd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fwd_verdict[port].valid |-> $past(
        i_hdr[port].valid, LATENCY
    ));

    a_no_stray_host :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_verdict[port].valid |-> $past(
        i_end_req[port].valid, LATENCY
    ));

    // a bad frame is never delivered, and a non-candidate gets no forward
    a_bad_not_delivered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_req[port].valid && !i_end_req[port].good |->
        ##LATENCY !o_host_verdict[port].deliver && !o_host_verdict[port].dup);

    a_forward_candidate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr[port].valid && !(i_hdr[port].accept && i_hdr[port].has_tag &&
        !i_hdr[port].own_src && !i_hdr[port].own_dst) |->
        ##LATENCY !o_fwd_verdict[port].forward && !o_fwd_verdict[port].refused &&
        !o_fwd_verdict[port].dup);

    // the verdict bits exclude one another
    a_fwd_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {o_fwd_verdict[port].forward, o_fwd_verdict[port].refused, o_fwd_verdict[port].dup}
    ));

    a_host_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_host_verdict[port].deliver && o_host_verdict[port].dup));
  end

  for (genvar source = 0; source < SRC_N; source++) begin : g_source_sva
    // requests of one source keep the spacing that the verdict registers need
    a_request_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request[source] |=> !request[source] [* (LATENCY - 1)]);

    // the verdict is formed before it is due
    a_result_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (age_r[source] == AGE_W'(LATENCY - 1)) |-> result_r[source].valid);
  end

  // accesses are at least two cycles apart, so the update stage has no bypass
  a_update_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) judge_r.acc.valid |-> !dec_acc.valid);

  // writes fall in odd slots only, one entry per port access
  a_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r.valid |-> write_slot);

  a_write_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r.valid |-> $onehot0(
      write_r.put
  ) && ((write_r.put & write_r.kill) == '0));

  // the header access only reads
  a_header_reads_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    judge_r.acc.valid && (judge_r.acc.kind != KIND_END) && (judge_r.acc.kind != KIND_SWEEP) |->
      !upd_write.valid);

  // the access ahead and this one never both take one free entry
  a_bypass_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_acc.valid && (dec_acc.kind == KIND_END) && !dec_judge.hit && write_r.valid &&
    !dec_ahead_mac_eq && (write_r.now == dec_now) |->
      ((dec_judge.place & write_r.put & {{STASH_N{1'b1}},
        {WAY_N{dec_ahead_set_eq[1]}}, {WAY_N{dec_ahead_set_eq[0]}}}) == '0));

  // an open trial stays a window to half the number space behind base
  a_trial_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_r.valid && (write_r.put != '0) && write_r.data.trial |->
      (SEQ_W'(write_r.data.base - write_r.data.tbase) >= SEQ_W'(WIN_N)) &&
      (SEQ_W'(write_r.data.base - write_r.data.tbase) <= SEQ_W'(1 << (SEQ_W - 1))));

  // the row formed early is the row of the entry that is written
  logic              written_quiet;
  logic              written_fresh;
  tbr_dd_pkg::rule_t written_rule;

  assign written_quiet = !tbr_dd_pkg::time_live(upd_write.data.last, recent_r, now_r);
  assign written_fresh = tbr_dd_pkg::time_live(upd_write.data.tlast, fresh_r, now_r);
  assign written_rule = node_rule(
      upd_write.data, match_seq, match_port, written_quiet, written_fresh
  );

  a_ahead_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_write.valid && (upd_write.put != '0) |-> (ahead_rule == written_rule));

  // a trial confirms only for a quiet node
  a_confirm_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    judge_r.acc.valid && (judge_r.acc.kind == KIND_END) && judge_r.hit &&
    (judge_r.rule.row == tbr_dd_pkg::ROW_C2) |->
      (TIME_W'(judge_r.now - judge_r.entry.last) >= QUIET_TIME));
`endif

endmodule
