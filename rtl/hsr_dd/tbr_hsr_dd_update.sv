// =============================================================================
// tbr_hsr_dd_update.sv : window update, table write and verdict
// =============================================================================

module tbr_hsr_dd_update
  import tbr_pkg::*;
  import tbr_hsr_dd_pkg::*;
(
    input judge_t i_judge,

    output write_t                   o_write,
    output result_t                  o_result,
    output logic    [     CNT_N-1:0] o_event,
    output logic    [AGED_INC_W-1:0] o_aged
);

  access_t acc;
  node_t   entry;
  logic    is_hdr;
  logic    is_end;
  logic    is_sweep;
  logic    hit;

  assign acc      = i_judge.acc;
  assign entry    = i_judge.entry;
  assign is_hdr   = acc.valid && (acc.kind == KIND_HDR);
  assign is_end   = acc.valid && (acc.kind == KIND_END);
  assign is_sweep = acc.valid && (acc.kind == KIND_SWEEP);
  assign hit      = i_judge.hit;

  // ===========================================================================
  // Positions
  // ===========================================================================

  logic [POS_W-1:0] pos;
  logic [WIN_N-1:0] pos_bit;
  logic [WIN_N-1:0] mark_bit;
  logic [WIN_N-1:0] sent_other;
  logic [WIN_N-1:0] tseen_own;

  assign pos        = acc.seq[POS_W-1:0];
  assign pos_bit    = WIN_N'(1) << pos;
  assign mark_bit   = acc.forwarded ? pos_bit : '0;
  assign sent_other = acc.port ? entry.sent_a : entry.sent_b;
  assign tseen_own  = acc.port ? entry.tseen_b : entry.tseen_a;

  // ===========================================================================
  // Host window and restart rules of tbr_dd
  // ===========================================================================

  tbr_dd_pkg::entry_t win_entry;
  logic               win_sub;
  logic               win_host;
  logic               win_out;

  tbr_dd_window u_window (
      .i_entry        (to_dd_entry(entry)),
      .i_row          (i_judge.rule.row),
      .i_ahead_far    (i_judge.rule.ahead_far),
      .i_trial_shift  (i_judge.rule.trial_shift),
      .i_trial_far    (i_judge.rule.trial_far),
      .i_seq          (acc.seq),
      .i_port         (acc.port),
      .i_stored       (acc.keep),
      .i_now          (i_judge.now),
      .o_entry        (win_entry),
      .o_sub          (win_sub),
      .o_host         (win_host),
      .o_out_of_window(win_out)
  );

  // ===========================================================================
  // Sent windows
  // ===========================================================================

  // A move ahead clears the positions the base passes. A confirm takes the
  // trial seen bits of each port as sent on the other one, because a good
  // copy that ended on one port of the trial may have been forwarded to the
  // other, and its returning copy must find the mark.
  logic [WIN_N-1:0] pass_span;
  logic [WIN_N-1:0] sent_a;
  logic [WIN_N-1:0] sent_b;

  assign pass_span = i_judge.rule.ahead_far ? '1 : tbr_dd_pkg::ring_range_win(
      entry.base[POS_W-1:0] + 1'b1, pos
  );

  always_comb begin
    sent_a = entry.sent_a;
    sent_b = entry.sent_b;
    case (i_judge.rule.row)
      tbr_dd_pkg::ROW_C1: ;
      tbr_dd_pkg::ROW_C2: begin
        sent_a = entry.tseen_b;
        sent_b = entry.tseen_a;
      end
      tbr_dd_pkg::ROW_C4: begin
        sent_a = sent_a & ~pass_span;
        sent_b = sent_b & ~pass_span;
      end
      default: ;
    endcase
    if ((i_judge.rule.row == tbr_dd_pkg::ROW_C1) || (i_judge.rule.row == tbr_dd_pkg::ROW_C2) ||
        (i_judge.rule.row == tbr_dd_pkg::ROW_C4)) begin
      if (acc.port) sent_a = sent_a | mark_bit;
      else sent_b = sent_b | mark_bit;
    end
  end

  node_t hit_data;

  always_comb begin
    hit_data         = entry;
    hit_data.last    = win_entry.last;
    hit_data.base    = win_entry.base;
    hit_data.sent_a  = sent_a;
    hit_data.sent_b  = sent_b;
    hit_data.host    = win_entry.stored;
    hit_data.trial   = win_entry.trial;
    hit_data.tbase   = win_entry.tbase;
    hit_data.tseen_a = win_entry.tseen_a;
    hit_data.tseen_b = win_entry.tseen_b;
    hit_data.thost   = win_entry.tstored;
    hit_data.tlast   = win_entry.tlast;
  end

  // ===========================================================================
  // New node
  // ===========================================================================

  node_t new_data;
  logic  full;

  assign full = (i_judge.place == '0);

  always_comb begin
    new_data       = '0;
    new_data.valid = 1'b1;
    new_data.mac   = acc.mac;
    new_data.last  = i_judge.now;
    new_data.base  = acc.seq;
    new_data.host  = acc.keep ? pos_bit : '0;
    if (acc.port) new_data.sent_a = mark_bit;
    else new_data.sent_b = mark_bit;
  end

  // ===========================================================================
  // Write
  // ===========================================================================

  always_comb begin
    o_write.valid = 1'b0;
    o_write.set   = acc.set;
    o_write.put   = '0;
    o_write.kill  = '0;
    o_write.data  = hit ? hit_data : new_data;
    o_write.now   = i_judge.now;

    if (is_end && hit) begin
      o_write.valid = 1'b1;
      o_write.put   = i_judge.hit_vec;
    end else if (is_end && !full) begin
      o_write.valid = 1'b1;
      o_write.put   = i_judge.place;
      o_write.kill  = i_judge.kill;
    end else if (is_sweep) begin
      o_write.valid = |i_judge.aged;
      o_write.kill  = i_judge.aged;
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // A header access finds the sequence marked in the main window (row C1) by
  // the sent window of q, and in an open trial (rows C2 and C3) by the trial
  // seen bit of its own port, since only a copy sent on q comes back on p.
  logic             hdr_source;
  logic             in_main;
  logic             in_trial;
  logic             marked;
  logic             deliver;
  tbr_dd_pkg::row_e row;

  assign row = i_judge.rule.row;
  assign hdr_source = (acc.source == SRC_W'(SRC_HDR_A)) || (acc.source == SRC_W'(SRC_HDR_B));
  assign in_main = (row == tbr_dd_pkg::ROW_C1);
  assign in_trial = (row == tbr_dd_pkg::ROW_C2) || (row == tbr_dd_pkg::ROW_C3);
  assign marked = is_hdr && hit && ((in_main && sent_other[pos]) || (in_trial && tseen_own[pos]));
  assign deliver = is_end ? (acc.keep && (!hit || win_host)) : (acc.good && acc.keep);

  always_comb begin
    o_result       = '0;
    o_result.valid = acc.valid && !is_sweep;
    if (hdr_source) begin
      o_result.forward = acc.candidate && acc.admitted && !marked;
      o_result.refused = acc.candidate && !acc.admitted && !marked;
      o_result.dup     = marked;
    end else begin
      o_result.deliver = deliver;
      o_result.dup     = is_end && acc.keep && !deliver;
    end
    if (!o_result.valid) o_result = '0;
  end

  // ===========================================================================
  // Count events
  // ===========================================================================

  always_comb begin
    o_event                    = '0;
    o_event[CNT_OUT_OF_WINDOW] = is_end && hit && win_out;
    o_event[CNT_TABLE_FULL]    = is_end && !hit && full;
    o_event[CNT_NODE_NEW]      = is_end && !hit && !full;
  end

  always_comb begin
    o_aged = '0;
    if (is_sweep) begin
      for (int e = 0; e < ENTRY_N; e++) o_aged = o_aged + AGED_INC_W'(i_judge.aged[e]);
    end
  end

endmodule
