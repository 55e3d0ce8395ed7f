// =============================================================================
// tbr_dd_frame.sv : both decision stages for one live node entry
// =============================================================================

// The entry is the only candidate, valid, live and the node's own, and no
// write is in flight, so the decision reduces to the row and window rules.
// The trial is always fresh, as the LAN skew stays under the trial life, and
// whether the node is quiet is given by the harness.
module tbr_dd_frame
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input  entry_t             i_entry,
    input  logic   [SEQ_W-1:0] i_seq,
    input  logic               i_port,
    input  logic               i_stored,
    input  logic               i_quiet,
    output entry_t             o_entry,
    output logic               o_sub,
    output logic               o_host,
    output row_e               o_row
);

  localparam logic [ENTRY_N-1:0] OWN = ENTRY_N'(1);

  // The table time sits one tick past the last-seen time when the node is to
  // be quiet, so the recent span of one tick misses it, and the fresh span
  // covers every time.
  logic        [    TIME_W-1:0] now;
  access_t                      acc;
  judge_t                       judge;
  write_t                       write;
  dd_verdict_t                  verdict;
  logic        [     CNT_N-1:0] event_count;
  logic        [AGED_INC_W-1:0] aged;

  assign now = i_quiet ? i_entry.last + 1'b1 : i_entry.last;

  always_comb begin
    acc        = '0;
    acc.valid  = 1'b1;
    acc.kind   = KIND_PORT;
    acc.port   = i_port;
    acc.mac    = i_entry.mac;
    acc.seq    = i_seq;
    acc.stored = i_stored;
    acc.good   = 1'b1;
    acc.prp    = 1'b1;
  end

  tbr_dd_decide u_decide (
      .i_acc         (acc),
      .i_cand        (OWN),
      .i_valid       (OWN),
      .i_own         (OWN),
      .i_live        (OWN),
      .i_own_entry   (i_entry),
      .i_now         (now),
      .i_oldest      (now),
      .i_recent      (now),
      .i_fresh       (now + 1'b1),
      .i_ahead_set_eq('0),
      .i_ahead_mac_eq(1'b0),
      .i_ahead       ('0),
      .i_ahead_rule  ('0),
      .o_judge       (judge)
  );

  tbr_dd_update u_update (
      .i_judge  (judge),
      .o_write  (write),
      .o_verdict(verdict),
      .o_event  (event_count),
      .o_aged   (aged)
  );

  assign o_entry = write.data;
  assign o_sub   = verdict.sub_accept;
  assign o_host  = verdict.host_accept;
  assign o_row   = judge.rule.row;

endmodule
