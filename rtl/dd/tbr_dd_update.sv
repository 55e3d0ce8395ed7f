// =============================================================================
// tbr_dd_update.sv : window update, table write and verdict of one access
// =============================================================================

module tbr_dd_update
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input judge_t i_judge,

    output write_t                       o_write,
    output dd_verdict_t                  o_verdict,
    output logic        [     CNT_N-1:0] o_event,
    output logic        [AGED_INC_W-1:0] o_aged
);

  // ===========================================================================
  // Window rules of a hit
  // ===========================================================================

  access_t acc;
  entry_t  win_entry;
  logic    win_sub;
  logic    win_host;
  logic    win_out;

  assign acc = i_judge.acc;

  tbr_dd_window u_window (
      .i_entry        (i_judge.entry),
      .i_row          (i_judge.rule.row),
      .i_ahead_far    (i_judge.rule.ahead_far),
      .i_trial_shift  (i_judge.rule.trial_shift),
      .i_trial_far    (i_judge.rule.trial_far),
      .i_seq          (acc.seq),
      .i_port         (acc.port),
      .i_stored       (acc.stored),
      .i_now          (i_judge.now),
      .o_entry        (win_entry),
      .o_sub          (win_sub),
      .o_host         (win_host),
      .o_out_of_window(win_out)
  );

  // ===========================================================================
  // New node
  // ===========================================================================

  entry_t new_entry;
  logic   full;

  assign full = (i_judge.place == '0);

  always_comb begin
    new_entry        = '0;
    new_entry.valid  = 1'b1;
    new_entry.mac    = acc.mac;
    new_entry.last   = i_judge.now;
    new_entry.base   = acc.seq;
    new_entry.seen   = WIN_N'(1) << acc.seq[POS_W-1:0];
    new_entry.stored = acc.stored ? (WIN_N'(1) << acc.seq[POS_W-1:0]) : '0;
  end

  // ===========================================================================
  // Write and verdict
  // ===========================================================================

  logic is_port;
  logic is_sweep;
  logic hit;

  assign is_port  = acc.valid && (acc.kind == KIND_PORT);
  assign is_sweep = acc.valid && (acc.kind == KIND_SWEEP);
  assign hit      = i_judge.hit;

  always_comb begin
    o_write.valid = 1'b0;
    o_write.set   = acc.set;
    o_write.put   = '0;
    o_write.kill  = '0;
    o_write.data  = hit ? win_entry : new_entry;
    o_write.now   = i_judge.now;

    if (is_port && hit) begin
      o_write.valid = 1'b1;
      o_write.put   = i_judge.hit_vec;
    end else if (is_port && !full) begin
      o_write.valid = 1'b1;
      o_write.put   = i_judge.place;
      o_write.kill  = i_judge.kill;
    end else if (is_sweep) begin
      o_write.valid = |i_judge.aged;
      o_write.kill  = i_judge.aged;
    end
  end

  always_comb begin
    o_verdict           = '0;
    o_verdict.valid     = acc.valid && (acc.kind != KIND_SWEEP);
    o_verdict.prp       = acc.prp;
    o_verdict.wrong_lan = acc.wrong_lan;
    o_verdict.lan_id    = acc.lan_id;
    o_verdict.seq       = 16'(acc.seq);
    if (is_port && hit) begin
      o_verdict.sub_accept  = win_sub;
      o_verdict.host_accept = win_host;
    end else if (is_port) begin
      o_verdict.sub_accept  = 1'b1;
      o_verdict.host_accept = 1'b1;
    end else begin
      o_verdict.sub_accept  = acc.good;
      o_verdict.host_accept = acc.good;
    end
    if (!o_verdict.valid) o_verdict = '0;
  end

  always_comb begin
    o_event                    = '0;
    o_event[CNT_DUPLICATE]     = is_port && hit && !win_sub;
    o_event[CNT_OUT_OF_WINDOW] = is_port && hit && win_out;
    o_event[CNT_WRONG_LAN]     = acc.valid && (acc.kind != KIND_SWEEP) && acc.good && acc.wrong_lan;
    o_event[CNT_TABLE_FULL]    = is_port && !hit && full;
    o_event[CNT_NODE_NEW]      = is_port && !hit && !full;
  end

  always_comb begin
    o_aged = '0;
    if (is_sweep) begin
      for (int e = 0; e < ENTRY_N; e++) o_aged = o_aged + AGED_INC_W'(i_judge.aged[e]);
    end
  end

endmodule
