// =============================================================================
// tbr_gpub_core.sv : pending events, issue, tree, dispatch and cancel
// =============================================================================

module tbr_gpub_core
  import tbr_pkg::*;
  import tbr_gpub_pkg::*;
#(
    parameter int unsigned PUB_COUNT    = PUB_N,
    parameter int unsigned LEAD_NS      = 58,
    parameter int unsigned CAND_LAT     = 14,
    parameter int unsigned DISPATCH_GAP = 21,
    parameter int unsigned IDX_W        = $clog2(PUB_COUNT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // time and trips
    input logic      [MONO_NS_W-1:0] i_mono_ns,
    input ptp_time_t                 i_ptp_time,
    input logic      [   TRIP_N-1:0] i_trip_rise,

    // requests from the register block
    input  logic                   i_event_req,
    input  logic      [ IDX_W-1:0] i_event_pub,
    input  logic                   i_enable_req,
    input  logic      [ IDX_W-1:0] i_enable_pub,
    input  logic                   i_op_req,
    input  req_e                   i_op_kind,
    input  logic      [ IDX_W-1:0] i_op_pub,
    output logic                   o_op_grant,
    input  logic                   i_commit_valid,
    input  logic      [ IDX_W-1:0] i_commit_pub,
    input  pub_cfg_t               i_commit_cfg,
    input  pub_trip_t              i_commit_trip,
    input  logic      [      31:0] i_preset_stnum,
    input  logic      [      31:0] i_preset_sqnum,
    input  logic      [      31:0] i_utc_offset,
    input  logic      [QUAL_W-1:0] i_quality,

    // status to the register block
    output logic                      o_init_done,
    output logic                      o_snap_valid,
    output pub_snap_t                 o_snap,
    output logic      [PUB_COUNT-1:0] o_enabled,
    output logic      [PUB_COUNT-1:0] o_active,
    output logic                      o_event_issued,
    output logic                      o_accepted,
    output logic                      o_withdrawn,

    // transmit
    output logic      o_dispatch_valid,
    input  logic      i_dispatch_ready,
    output dispatch_t o_dispatch,
    output cancel_t   o_cancel
);

  localparam int unsigned LEVELS = $clog2(PUB_COUNT);
  localparam int unsigned HALF_W = MONO_NS_W / 2;
  localparam int unsigned HIST_N = CAND_LAT;
  localparam int unsigned AGE_W = $clog2(DISPATCH_GAP + 1);

  // ===========================================================================
  // Enable, binding and pending events
  // ===========================================================================

  logic      [PUB_COUNT-1:0] enable_r;
  logic      [PUB_COUNT-1:0] pending_r;
  pub_trip_t                 trip_r    [PUB_COUNT];
  logic      [PUB_COUNT-1:0] requests;
  logic      [PUB_COUNT-1:0] served;
  logic      [PUB_COUNT-1:0] disabled;

  always_comb begin
    for (int p = 0; p < PUB_COUNT; p++) begin
      requests[p] = enable_r[p] &&
                    ((trip_r[p].bound && i_trip_rise[trip_r[p].input_idx]) ||
                     (i_event_req && i_event_pub == IDX_W'(p)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= '0;
      pending_r <= '0;
      for (int p = 0; p < PUB_COUNT; p++) trip_r[p] <= '0;
    end else begin
      for (int p = 0; p < PUB_COUNT; p++) begin
        if (disabled[p]) enable_r[p] <= 1'b0;
        else if (i_enable_req && i_enable_pub == IDX_W'(p)) enable_r[p] <= 1'b1;
        if (i_commit_valid && i_commit_pub == IDX_W'(p)) trip_r[p] <= i_commit_trip;
      end
      pending_r <= ((pending_r & ~served) | requests) & ~disabled;
    end
  end

  assign o_enabled = enable_r;

  // ===========================================================================
  // Leaves
  // ===========================================================================

  logic [PUB_COUNT-1:0] leaf_valid_r;
  logic [MONO_NS_W-1:0] leaf_due_r   [PUB_COUNT];
  logic                 leaf_write;
  logic [    IDX_W-1:0] leaf_pub;
  logic                 leaf_active;
  logic [MONO_NS_W-1:0] leaf_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_valid_r <= '0;
    end else if (leaf_write) begin
      leaf_valid_r[leaf_pub] <= leaf_active;
    end
    if (leaf_write && leaf_active) leaf_due_r[leaf_pub] <= leaf_due;
  end

  assign o_active = leaf_valid_r;

  // ===========================================================================
  // Operations in the pipeline
  // ===========================================================================

  // evmask: an event, resume, disable or preset of the publication is between
  // its issue and its retire
  logic [PUB_COUNT-1:0] evmask_r;
  logic                 retire_valid;
  op_e                  retire_op;
  logic [    IDX_W-1:0] retire_pub;

  logic                 issue_valid;
  op_e                  issue_op;
  logic [    IDX_W-1:0] issue_pub;
  logic                 issue_nop;
  logic                 issue_masking;

  function automatic logic masking_op(input op_e op);
    return op inside {OP_EVENT, OP_RESUME, OP_DISABLE, OP_PRESET};
  endfunction

  assign issue_masking = issue_valid && masking_op(issue_op);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evmask_r <= '0;
    end else begin
      for (int p = 0; p < PUB_COUNT; p++) begin
        if (issue_masking && issue_pub == IDX_W'(p)) evmask_r[p] <= 1'b1;
        else if (retire_valid && masking_op(retire_op) && retire_pub == IDX_W'(p))
          evmask_r[p] <= 1'b0;
      end
    end
  end

  // recent masking issues, so a tree result sampled before them is stale
  logic [HIST_N-1:0] hist_valid_r;
  logic [ IDX_W-1:0] hist_pub_r   [HIST_N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hist_valid_r <= '0;
    else hist_valid_r <= {hist_valid_r[HIST_N-2:0], issue_masking};
    hist_pub_r[0] <= issue_pub;
    for (int h = 1; h < HIST_N; h++) hist_pub_r[h] <= hist_pub_r[h-1];
  end

  // dispatch age: cycles since the last dispatch issued, saturating
  logic [AGE_W-1:0] disp_age_r;
  logic [IDX_W-1:0] disp_pub_r;
  logic             token_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_age_r <= AGE_W'(DISPATCH_GAP);
    end else if (issue_valid && issue_op == OP_DISPATCH) begin
      disp_age_r <= AGE_W'(1);
    end else if (disp_age_r != AGE_W'(DISPATCH_GAP)) begin
      disp_age_r <= disp_age_r + 1'b1;
    end
    if (issue_valid && issue_op == OP_DISPATCH) disp_pub_r <= issue_pub;
  end

  assign token_free = (disp_age_r == AGE_W'(DISPATCH_GAP));

  // a dispatch of the requested publication is still in the pipeline
  logic op_pub_dispatching;

  assign op_pub_dispatching = (disp_age_r <= AGE_W'(STAGE_TAL)) && (disp_pub_r == i_op_pub);

  // ===========================================================================
  // Tree and due check
  // ===========================================================================

  logic                 root_valid;
  logic [    IDX_W-1:0] root_index;
  logic [MONO_NS_W-1:0] root_due;

  tbr_gpub_tree #(
      .LEAF_N(PUB_COUNT),
      .DUE_W (MONO_NS_W),
      .IDX_W (IDX_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(leaf_valid_r & ~evmask_r),
      .i_due  (leaf_due_r),
      .o_valid(root_valid),
      .o_index(root_index),
      .o_due  (root_due)
  );

  // stage C1: low half of now - due
  logic                 check_valid_r;
  logic [    IDX_W-1:0] check_index_r;
  logic [MONO_NS_W-1:0] check_due_r;
  logic [   HALF_W-1:0] check_now_hi_r;
  logic                 check_borrow_r;
  logic [     HALF_W:0] now_lo_diff;

  assign now_lo_diff = {1'b0, i_mono_ns[HALF_W-1:0]} - {1'b0, root_due[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_valid_r <= 1'b0;
    else check_valid_r <= root_valid;
    check_index_r  <= root_index;
    check_due_r    <= root_due;
    check_now_hi_r <= i_mono_ns[MONO_NS_W-1:HALF_W];
    check_borrow_r <= now_lo_diff[HALF_W];
  end

  // stage C2: sign of the difference
  logic                 cand_valid_r;
  logic [    IDX_W-1:0] cand_index_r;
  logic [MONO_NS_W-1:0] cand_due_r;
  logic                 cand_is_due_r;
  logic [   HALF_W-1:0] now_hi_diff;

  assign now_hi_diff = check_now_hi_r - check_due_r[MONO_NS_W-1:HALF_W] - HALF_W'(check_borrow_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_valid_r <= 1'b0;
    else cand_valid_r <= check_valid_r;
    cand_index_r  <= check_index_r;
    cand_due_r    <= check_due_r;
    cand_is_due_r <= !now_hi_diff[HALF_W-1];
  end

  // stage C2: candidate masked or stale, from the evmask and history it will see
  logic check_retiring;
  logic cand_blocked_nxt;
  logic cand_blocked_r;

  assign check_retiring = retire_valid && masking_op(retire_op) && (retire_pub == check_index_r);

  always_comb begin
    cand_blocked_nxt = issue_masking && (issue_pub == check_index_r);
    if (evmask_r[check_index_r] && !check_retiring) cand_blocked_nxt = 1'b1;
    for (int h = 0; h < HIST_N - 1; h++) begin
      if (hist_valid_r[h] && hist_pub_r[h] == check_index_r) cand_blocked_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_blocked_r <= 1'b0;
    else cand_blocked_r <= cand_blocked_nxt;
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                 init_done;
  logic [PUB_COUNT-1:0] event_ready;
  logic                 event_go;
  logic [    IDX_W-1:0] event_pub;
  logic                 slot_valid_r;
  logic                 dispatch_go;
  logic                 op_ok;
  logic                 op_go;
  op_e                  op_kind;

  assign event_ready = pending_r & ~evmask_r;

  always_comb begin
    event_pub = '0;
    for (int p = PUB_COUNT - 1; p >= 0; p--) begin
      if (event_ready[p]) event_pub = IDX_W'(p);
    end
  end

  always_comb begin
    case (i_op_kind)
      REQ_RESUME:  op_kind = OP_RESUME;
      REQ_DISABLE: op_kind = OP_DISABLE;
      REQ_PRESET:  op_kind = OP_PRESET;
      default:     op_kind = OP_READ;
    endcase
  end

  assign op_ok = (i_op_kind == REQ_DISABLE) ? !evmask_r[i_op_pub]
                                            : !evmask_r[i_op_pub] && !op_pub_dispatching;

  assign event_go = init_done && (event_ready != '0);
  assign dispatch_go = init_done && !event_go && cand_valid_r && cand_is_due_r && !cand_blocked_r &&
                       token_free && !slot_valid_r;
  assign op_go = init_done && !event_go && !dispatch_go && i_op_req && op_ok;

  always_comb begin
    issue_valid = event_go || dispatch_go || op_go;
    issue_op    = op_kind;
    issue_pub   = i_op_pub;
    issue_nop   = 1'b0;
    if (event_go) begin
      issue_op  = OP_EVENT;
      issue_pub = event_pub;
    end else if (dispatch_go) begin
      issue_op  = OP_DISPATCH;
      issue_pub = cand_index_r;
    end else if (op_kind == OP_RESUME) begin
      issue_nop = !enable_r[i_op_pub];
    end
  end

  assign o_op_grant = op_go;

  always_comb begin
    served   = '0;
    disabled = '0;
    if (event_go) served[event_pub] = 1'b1;
    if (op_go && op_kind == OP_DISABLE) disabled[i_op_pub] = 1'b1;
  end

  assign o_event_issued = event_go;

  // ===========================================================================
  // State pipeline
  // ===========================================================================

  logic                   desc_valid;
  dispatch_t              desc;
  logic                   snap_valid;
  pub_state_t             snap_state;
  logic       [TAL_W-1:0] snap_tal;
  pub_cfg_t               snap_cfg;

  tbr_gpub_sched #(
      .PUB_COUNT(PUB_COUNT),
      .LEAD_NS  (LEAD_NS),
      .IDX_W    (IDX_W)
  ) u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (init_done),
      .i_issue_valid (issue_valid),
      .i_issue_op    (issue_op),
      .i_issue_pub   (issue_pub),
      .i_issue_nop   (issue_nop),
      .i_mono_ns     (i_mono_ns),
      .i_ptp_time    (i_ptp_time),
      .i_utc_offset  (i_utc_offset),
      .i_quality     (i_quality),
      .i_preset_stnum(i_preset_stnum),
      .i_preset_sqnum(i_preset_sqnum),
      .i_commit_valid(i_commit_valid),
      .i_commit_pub  (i_commit_pub),
      .i_commit_cfg  (i_commit_cfg),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .o_snap_valid  (snap_valid),
      .o_snap_state  (snap_state),
      .o_snap_tal    (snap_tal),
      .o_snap_cfg    (snap_cfg),
      .o_leaf_write  (leaf_write),
      .o_leaf_pub    (leaf_pub),
      .o_leaf_active (leaf_active),
      .o_leaf_due    (leaf_due),
      .o_retire_valid(retire_valid),
      .o_retire_op   (retire_op),
      .o_retire_pub  (retire_pub)
  );

  assign o_init_done = init_done;

  // snapshot flags are taken in stage 1 of the read
  logic [IDX_W-1:0] snap_pub_r;

  always_ff @(posedge i_clk) begin
    if (op_go) snap_pub_r <= i_op_pub;
  end

  always_comb begin
    o_snap.state   = snap_state;
    o_snap.tal     = snap_tal;
    o_snap.cfg     = snap_cfg;
    o_snap.trip    = trip_r[snap_pub_r];
    o_snap.enabled = enable_r[snap_pub_r];
    o_snap.active  = leaf_valid_r[snap_pub_r];
    o_snap.pending = pending_r[snap_pub_r];
  end

  assign o_snap_valid = snap_valid;

  // ===========================================================================
  // Cancel and output register
  // ===========================================================================

  cancel_t   cancel_r;
  dispatch_t slot_r;
  logic      withdraw;
  logic      accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cancel_r.valid <= 1'b0;
    else cancel_r.valid <= issue_valid && (issue_op inside {OP_EVENT, OP_DISABLE});
    cancel_r.pub <= PUB_W'(issue_pub);
  end

  assign withdraw         = slot_valid_r && cancel_r.valid && (cancel_r.pub == slot_r.pub);
  assign o_dispatch_valid = slot_valid_r && !withdraw;
  assign accept           = o_dispatch_valid && i_dispatch_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_valid_r <= 1'b0;
    else if (desc_valid) slot_valid_r <= 1'b1;
    else if (accept || withdraw) slot_valid_r <= 1'b0;
    if (desc_valid) slot_r <= desc;
  end

  assign o_dispatch  = slot_r;
  assign o_cancel    = cancel_r;
  assign o_accepted  = accept;
  assign o_withdrawn = withdraw;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CAND_LAT == 2 * LEVELS + 2)
    else $error("tbr_gpub_core: CAND_LAT mismatch");
    assert (DISPATCH_GAP >= STAGE_STATE + 1 + CAND_LAT && DISPATCH_GAP >= STAGE_TAL + 1)
    else $error("tbr_gpub_core: dispatch gap shorter than the leaf update");
    assert (LEAD_NS >= NS_PER_CYCLE_MAX * (STAGE_TAL + 1 + CAND_LAT + 1))
    else $error("tbr_gpub_core: lead shorter than the event to tree latency");
  end

  // a due time is earlier than another, modulo 2^48, ties to the lower index
  function automatic logic earlier(input logic [MONO_NS_W-1:0] due_a, input int unsigned idx_a,
                                   input logic [MONO_NS_W-1:0] due_b, input int unsigned idx_b);
    logic [MONO_NS_W-1:0] diff;
    diff = due_a - due_b;
    return diff[MONO_NS_W-1] || (diff == '0 && idx_a < idx_b);
  endfunction

  // handshake: stable until ready, or withdrawn by a cancel of the same publication
  a_dispatch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dispatch_valid && !i_dispatch_ready |=> slot_valid_r && $stable(
      slot_r
  ));

  a_withdraw_only_by_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid_r && !o_dispatch_valid |-> cancel_r.valid && cancel_r.pub == slot_r.pub);

  a_slot_load_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_valid |-> !slot_valid_r);

  a_retire_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_valid && masking_op(
      retire_op
  ) |-> evmask_r[retire_pub]);

  // the candidate's block, taken one cycle ahead, equals the evmask and history it sees
  logic cand_blocked_direct;

  always_comb begin
    cand_blocked_direct = evmask_r[cand_index_r];
    for (int h = 0; h < HIST_N; h++) begin
      if (hist_valid_r[h] && hist_pub_r[h] == cand_index_r) cand_blocked_direct = 1'b1;
    end
  end

  a_cand_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_valid_r |-> cand_blocked_r == cand_blocked_direct);

  a_no_issue_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_masking |-> !evmask_r[issue_pub]);

  // earliest wins: no active publication outside the pipeline is due before the
  // one taken, given that every active due time lies within 2^47 of it
  logic earliest_ok;
  logic window_ok;

  always_comb begin
    earliest_ok = 1'b1;
    window_ok   = 1'b1;
    for (int q = 0; q < PUB_COUNT; q++) begin
      logic [MONO_NS_W-1:0] spread;
      spread = leaf_due_r[q] - cand_due_r;
      if (spread[MONO_NS_W-1]) spread = -spread;
      if (leaf_valid_r[q] && spread[MONO_NS_W-1:MONO_NS_W-2] != '0) window_ok = 1'b0;
      if (leaf_valid_r[q] && !evmask_r[q] && q != int'(cand_index_r) && earlier(
              leaf_due_r[q], q, cand_due_r, int'(cand_index_r)
          ))
        earliest_ok = 1'b0;
    end
  end

  a_earliest_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch_go && window_ok |-> earliest_ok);

  // bound: a dispatch issues before the count of waiting cycles passes
  // DISPATCH_GAP + 1; it restarts at every dispatch and masking operation
  logic       some_due;
  logic [7:0] wait_count_r;

  always_comb begin
    some_due = 1'b0;
    for (int q = 0; q < PUB_COUNT; q++) begin
      logic [MONO_NS_W-1:0] ahead;
      ahead = i_mono_ns - leaf_due_r[q];
      if (leaf_valid_r[q] && !evmask_r[q] && !ahead[MONO_NS_W-1]) some_due = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !init_done) begin
      wait_count_r <= '0;
    end else if (dispatch_go || issue_masking) begin
      wait_count_r <= '0;
    end else if (some_due && !slot_valid_r && wait_count_r != '1) begin
      wait_count_r <= wait_count_r + 1'b1;
    end
  end

  a_dispatch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_count_r <= 8'(dispatch_bound(
      PUB_COUNT
  )));

  // no stale state: an offered dispatch carries the stNum of the latest event
  logic [31:0] expect_stnum_r[PUB_COUNT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PUB_COUNT; p++) expect_stnum_r[p] <= '0;
    end else if (issue_valid && issue_op == OP_EVENT) begin
      expect_stnum_r[issue_pub] <= inc_skip_zero(expect_stnum_r[issue_pub]);
    end else if (issue_valid && issue_op == OP_PRESET) begin
      expect_stnum_r[issue_pub] <= i_preset_stnum;
    end
  end

  a_no_stale_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dispatch_valid |-> o_dispatch.stnum == expect_stnum_r[o_dispatch.pub[IDX_W-1:0]]);

  a_cancel_clears_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cancel.valid |-> !(o_dispatch_valid && o_dispatch.pub == o_cancel.pub));
`endif

endmodule
