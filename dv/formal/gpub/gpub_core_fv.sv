// =============================================================================
// gpub_core_fv.sv : proof harness of the scheduler core, four publications
// =============================================================================

// The register block is replaced by free requests under its own rules, and
// tbr_tx by an environment that holds ready low for at most FRAME cycles while
// a dispatch waits. Monotonic time advances by 1 or 2 ns per cycle.
module gpub_core_fv
  import tbr_pkg::*;
  import tbr_gpub_pkg::*;
(
    input logic                      clk,
    input logic      [          1:0] mono_step,
    input logic      [MONO_NS_W-1:0] mono_start,
    input logic      [   TRIP_N-1:0] trip_rise,
    input logic                      event_req,
    input logic      [          1:0] event_pub,
    input logic                      enable_req,
    input logic      [          1:0] enable_pub,
    input logic                      op_req,
    input req_e                      op_kind,
    input logic      [          1:0] op_pub,
    input logic                      commit_valid,
    input logic      [          1:0] commit_pub,
    input pub_trip_t                 commit_trip,
    input logic      [         31:0] preset_stnum,
    input logic                      dispatch_ready
);

  localparam int unsigned PUBS = 4;
  localparam int unsigned FRAME = 3;
  localparam int unsigned CAND_LAT = cand_latency(PUBS);
  localparam int unsigned GAP = dispatch_gap(PUBS);
  localparam int unsigned LEAD = lead_ns(PUBS);

  // ===========================================================================
  // Reset, time and DUT
  // ===========================================================================

  // Values that are only carried into the dispatch fields are held constant:
  // PTP time, UTC offset, quality, the preset sqNum and the configuration,
  // whose t_min and t_max matter only to the interval generator.
  ptp_time_t        ptp_time;
  pub_cfg_t         commit_cfg;
  logic      [31:0] preset_sqnum;
  logic      [31:0] utc_offset;
  logic      [ 7:0] quality;

  assign ptp_time     = '0;
  assign preset_sqnum = '0;
  assign utc_offset   = '0;
  assign quality      = '0;

  always_comb begin
    commit_cfg       = '0;
    commit_cfg.t_min = TIME_W'(1);
    commit_cfg.t_max = TIME_W'(1);
  end

  logic                 init = 1'b1;
  logic                 rst_n;
  logic [MONO_NS_W-1:0] mono;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  always_ff @(posedge clk) begin
    if (init) mono <= mono_start;
    else mono <= mono + MONO_NS_W'(mono_step);
  end

  always_comb assume (mono_step == 2'd1 || mono_step == 2'd2);

  logic            op_grant;
  logic            init_done;
  logic            snap_valid;
  pub_snap_t       snap;
  logic      [3:0] enabled;
  logic      [3:0] active;
  logic            event_issued;
  logic            accepted;
  logic            withdrawn;
  logic            dispatch_valid;
  dispatch_t       dispatch;
  cancel_t         cancel;

  tbr_gpub_core #(
      .PUB_COUNT   (PUBS),
      .LEAD_NS     (LEAD),
      .CAND_LAT    (CAND_LAT),
      .DISPATCH_GAP(GAP),
      .IDX_W       (2)
  ) u_core (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_mono_ns       (mono),
      .i_ptp_time      (ptp_time),
      .i_trip_rise     (trip_rise),
      .i_event_req     (event_req),
      .i_event_pub     (event_pub),
      .i_enable_req    (enable_req),
      .i_enable_pub    (enable_pub),
      .i_op_req        (op_req),
      .i_op_kind       (op_kind),
      .i_op_pub        (op_pub),
      .o_op_grant      (op_grant),
      .i_commit_valid  (commit_valid),
      .i_commit_pub    (commit_pub),
      .i_commit_cfg    (commit_cfg),
      .i_commit_trip   (commit_trip),
      .i_preset_stnum  (preset_stnum),
      .i_preset_sqnum  (preset_sqnum),
      .i_utc_offset    (utc_offset),
      .i_quality       (quality),
      .o_init_done     (init_done),
      .o_snap_valid    (snap_valid),
      .o_snap          (snap),
      .o_enabled       (enabled),
      .o_active        (active),
      .o_event_issued  (event_issued),
      .o_accepted      (accepted),
      .o_withdrawn     (withdrawn),
      .o_dispatch_valid(dispatch_valid),
      .i_dispatch_ready(dispatch_ready),
      .o_dispatch      (dispatch),
      .o_cancel        (cancel)
  );

  // ===========================================================================
  // Register block rules
  // ===========================================================================

  logic       op_wait_r = 1'b0;
  req_e       op_kind_r;
  logic [1:0] op_pub_r;

  always_ff @(posedge clk) begin
    op_wait_r <= op_req && !op_grant;
    op_kind_r <= op_kind;
    op_pub_r  <= op_pub;
  end

  always_comb begin
    // one request at a time, none before the tables are cleared
    assume (32'(event_req) + 32'(enable_req) + 32'(commit_valid) + 32'(op_req) <= 1);
    if (!init_done) assume (!event_req && !enable_req && !commit_valid && !op_req);
    // an operation request holds until granted
    if (op_wait_r) assume (op_req && op_kind == op_kind_r && op_pub == op_pub_r);
    // PRESET is refused for an enabled publication
    if (op_req && op_kind == REQ_PRESET) assume (!enabled[op_pub]);
  end

  // ===========================================================================
  // Transmit environment: at most FRAME cycles of low ready while valid
  // ===========================================================================

  logic [3:0] stall_r = '0;

  always_ff @(posedge clk) begin
    if (dispatch_valid && !dispatch_ready) stall_r <= stall_r + 1'b1;
    else stall_r <= '0;
  end

  always_comb begin
    if (stall_r >= 4'(FRAME)) assume (dispatch_ready);
  end

  // ===========================================================================
  // Helpers on the core's state
  // ===========================================================================

  function automatic logic earlier(input logic [MONO_NS_W-1:0] due_a, input int unsigned a,
                                   input logic [MONO_NS_W-1:0] due_b, input int unsigned b);
    logic [MONO_NS_W-1:0] diff;
    diff = due_a - due_b;
    return diff[MONO_NS_W-1] || (diff == '0 && a < b);
  endfunction

  logic       dispatch_issue;
  logic       masking_issue;
  logic [1:0] cand;

  assign dispatch_issue = u_core.dispatch_go;
  assign masking_issue  = u_core.issue_masking;
  assign cand           = u_core.cand_index_r;

  // ===========================================================================
  // Earliest due wins
  // ===========================================================================

`ifdef CHECK_EARLIEST
  // The tree proof (gpub_tree.sby) shows that the tree output is the earliest
  // of the tree inputs of 2 * log2(4) cycles before, and the due check adds 2
  // cycles, so the candidate is the earliest input of CAND_LAT cycles before.
  // Here, at every dispatch, the candidate is shown to be unchanged since then,
  // and every input that entered or changed since is shown to come from an
  // event or resume issued at most STAGE_TAL + CAND_LAT cycles before. Such a
  // due time is E + LEAD with E the time of that issue (schedule task), and
  // LEAD > 2 ns * (STAGE_TAL + CAND_LAT), so it is not yet due while the
  // candidate is: no eligible publication is earlier than the one taken.
  localparam int unsigned FRESH = STAGE_TAL + CAND_LAT;

  logic [     3:0] in_valid;
  logic [     3:0] in_valid_h     [CAND_LAT];
  logic [     4:0] hist_fill = '0;
  logic [     5:0] mask_age       [    PUBS];
  logic [     5:0] write_age      [    PUBS];
  logic [PUBS-1:0] by_restart;

  assign in_valid = u_core.leaf_valid_r & ~u_core.evmask_r;

  always_ff @(posedge clk) begin
    in_valid_h[0] <= in_valid;
    for (int s = 1; s < CAND_LAT; s++) in_valid_h[s] <= in_valid_h[s-1];
    if (!rst_n) hist_fill <= '0;
    else if (hist_fill != 5'(CAND_LAT)) hist_fill <= hist_fill + 1'b1;

    // cycles since the last event, resume, disable or preset of each publication,
    // and whether its leaf was last written by an event or resume
    for (int q = 0; q < PUBS; q++) begin
      if (!rst_n) begin
        mask_age[q]   <= '1;
        write_age[q]  <= '1;
        by_restart[q] <= 1'b0;
      end else begin
        if (u_core.leaf_write && u_core.leaf_pub == 2'(q)) write_age[q] <= '0;
        else if (write_age[q] != '1) write_age[q] <= write_age[q] + 1'b1;
        if (masking_issue && u_core.issue_pub == 2'(q)) mask_age[q] <= '0;
        else if (mask_age[q] != '1) mask_age[q] <= mask_age[q] + 1'b1;
        if (u_core.leaf_write && u_core.leaf_pub == 2'(q)) begin
          by_restart[q] <= (u_core.u_sched.st_s.op == OP_EVENT ||
                            u_core.u_sched.st_s.op == OP_RESUME);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && hist_fill == 5'(CAND_LAT) && dispatch_issue) begin
      // the candidate is still in the tree, unwritten since it was chosen
      assert (in_valid[cand] && in_valid_h[CAND_LAT-1][cand]);
      assert (write_age[cand] >= 6'(CAND_LAT));
      // every other input is unchanged since then, or new from a recent restart
      for (int q = 0; q < PUBS; q++) begin
        if (in_valid[q] && !(in_valid_h[CAND_LAT-1][q] && write_age[q] >= 6'(CAND_LAT))) begin
          assert (by_restart[q] && mask_age[q] <= 6'(FRESH));
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Bound: a due candidate is dispatched within a fixed count of cycles
  // ===========================================================================

  // Count the cycles in which the tree output is valid and due, restarting at
  // every dispatch and every event, resume, disable or preset. The tree proof
  // and the due check task connect this to the due time of the publications:
  // an active publication that is due and unchanged for CAND_LAT cycles makes
  // the tree output valid and due.
  logic [7:0] wait_slot_r = '0;
  logic [7:0] wait_all_r = '0;
  logic       cand_due;

  assign cand_due = u_core.cand_valid_r && u_core.cand_is_due_r;

`ifdef CHECK_BOUND
  always_ff @(posedge clk) begin
    if (!rst_n || !init_done || dispatch_issue || masking_issue) begin
      wait_slot_r <= '0;
      wait_all_r  <= '0;
    end else if (cand_due) begin
      if (!u_core.slot_valid_r) wait_slot_r <= wait_slot_r + 1'b1;
      wait_all_r <= wait_all_r + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // with the output register free
      assert (wait_slot_r <= 8'(GAP));
      // behind one frame in flight
      assert (wait_all_r <= 8'(GAP + FRAME + 2));
    end
  end
`endif

  // the due check: the tree output of two cycles before against the
  // monotonic time of two cycles before, modulo 2^48
  logic [MONO_NS_W-1:0] mono_h1;
  logic [MONO_NS_W-1:0] mono_h2;
  logic [MONO_NS_W-1:0] root_due_h1;
  logic [MONO_NS_W-1:0] root_due_h2;
  logic [          1:0] check_fill = '0;

  always_ff @(posedge clk) begin
    mono_h1     <= mono;
    mono_h2     <= mono_h1;
    root_due_h1 <= u_core.root_due;
    root_due_h2 <= root_due_h1;
    if (!rst_n) check_fill <= '0;
    else if (check_fill != '1) check_fill <= check_fill + 1'b1;
  end

`ifdef CHECK_DUE
  always_ff @(posedge clk) begin
    if (rst_n && check_fill == '1) begin
      assert (u_core.cand_due_r == root_due_h2);
      assert (u_core.cand_is_due_r == !earlier(mono_h2, 1, root_due_h2, 0));
    end
  end
`endif

  // ===========================================================================
  // No stale state: every offered dispatch carries the stNum of the latest event
  // ===========================================================================

  logic [31:0] exp_stnum[PUBS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PUBS; p++) exp_stnum[p] <= '0;
    end else if (u_core.issue_valid && u_core.issue_op == OP_EVENT) begin
      exp_stnum[u_core.issue_pub] <= inc_skip_zero(exp_stnum[u_core.issue_pub]);
    end else if (u_core.issue_valid && u_core.issue_op == OP_PRESET) begin
      exp_stnum[u_core.issue_pub] <= preset_stnum;
    end
  end

`ifdef CHECK_STALE
  // With these, the rules below are those that the transmit proof
  // (dv/formal/tx/tx_stale.sby) takes of the publisher.
  logic            cancel_due_r = 1'b0;
  logic      [1:0] cancel_pub_r;
  logic            offer_wait_r = 1'b0;
  dispatch_t       offer_r;

  always_ff @(posedge clk) begin
    cancel_due_r <= rst_n && u_core.issue_valid &&
                    (u_core.issue_op == OP_EVENT || u_core.issue_op == OP_DISABLE);
    cancel_pub_r <= u_core.issue_pub;
    offer_wait_r <= rst_n && dispatch_valid && !dispatch_ready;
    offer_r <= dispatch;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (dispatch_valid) assert (dispatch.stnum == exp_stnum[dispatch.pub[1:0]]);
      // the cycle of a cancel offers nothing of that publication
      if (cancel.valid && dispatch_valid) assert (dispatch.pub != cancel.pub);
      // a cancel follows exactly the issue of each event or disable
      assert (cancel.valid == cancel_due_r);
      if (cancel_due_r) assert (cancel.pub == PUB_W'(cancel_pub_r));
      // an offer holds until taken, or is withdrawn by a cancel of its publication
      if (offer_wait_r) begin
        assert ((dispatch_valid && dispatch == offer_r) ||
                (!dispatch_valid && cancel.valid && cancel.pub == offer_r.pub));
      end
    end
  end

`endif

  // ===========================================================================
  // Schedule: k and due time of every state write
  // ===========================================================================

  // The interval generator is proven on its own (gpub_interval.sby) to return
  // min(t_min * 2^k, t_max) for its inputs. Here the core is shown to feed it
  // the k it stores, to keep k saturated, and to add each interval to the due
  // time of the copy before, so every due time is E + lead plus the intervals.

  logic [      K_W-1:0] k_in_d[2:STAGE_STATE];
  logic [MONO_NS_W-1:0] mono_d[1:STAGE_STATE];

  always_ff @(posedge clk) begin
    k_in_d[2] <= u_core.u_sched.k_in_1;
    mono_d[1] <= mono;
    for (int s = 3; s <= STAGE_STATE; s++) k_in_d[s] <= k_in_d[s-1];
    for (int s = 2; s <= STAGE_STATE; s++) mono_d[s] <= mono_d[s-1];
  end

  logic                       write;
  op_e                        write_op;
  logic       [          1:0] write_pub;
  pub_state_t                 written;
  logic       [MONO_NS_W-1:0] last_due       [PUBS];
  logic       [   TIME_W-1:0] last_step      [PUBS];
  logic       [      K_W-1:0] last_k         [PUBS];
  logic       [     PUBS-1:0] have_last = '0;

  assign write     = u_core.u_sched.state_we;
  assign write_op  = u_core.u_sched.st_s.op;
  assign write_pub = u_core.u_sched.st_s.pub;
  assign written   = u_core.u_sched.state_wdata;

`ifdef CHECK_SCHEDULE
  always_ff @(posedge clk) begin
    if (rst_n && write && write_op != OP_PRESET) begin
      // the interval written is the one computed for the k written
      assert (k_in_d[STAGE_STATE] == written.k);
      assert (written.k <= K_W'(K_MAX));
      // copy 0 is due at E + lead, E the time of the issue cycle
      if (write_op == OP_EVENT || write_op == OP_RESUME) begin
        assert (written.due == mono_d[STAGE_STATE] + MONO_NS_W'(LEAD));
        assert (written.event_time == mono_d[STAGE_STATE]);
        assert (written.k == '0);
      end
      // each later copy is due one interval after the one before, and k
      // counts it until it saturates
      if (write_op == OP_DISPATCH && have_last[write_pub]) begin
        assert (written.due == last_due[write_pub] + MONO_NS_W'(last_step[write_pub]));
        assert (written.k == ((last_k[write_pub] >= K_W'(K_MAX)) ? K_W'(K_MAX)
                                                                  : last_k[write_pub] + 1'b1));
      end
    end
    if (!rst_n) begin
      have_last <= '0;
    end else if (write) begin
      have_last[write_pub] <= 1'b1;
      last_due[write_pub]  <= written.due;
      last_step[write_pub] <= written.step;
      last_k[write_pub]    <= written.k;
    end
  end

`endif

  // ===========================================================================
  // Reachability within the depth of the bounded proof
  // ===========================================================================

`ifdef CHECK_REACH
  logic [7:0] reach_wait_r = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !init_done || dispatch_issue || masking_issue) reach_wait_r <= '0;
    else if (cand_due && !u_core.slot_valid_r) reach_wait_r <= reach_wait_r + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (dispatch_valid);
      cover (accepted);
      cover (withdrawn);
      cover (dispatch_valid && dispatch.stnum == 32'd2);
      cover (reach_wait_r == 8'(GAP - 3));
    end
  end
`endif

endmodule
