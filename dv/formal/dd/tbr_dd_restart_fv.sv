// =============================================================================
// tbr_dd_restart_fv.sv : proof harness of a node restart
// =============================================================================

// One live node entry takes its node's frames through both decision stages,
// one frame per cycle from either LAN. The entry starts in the steady state
// of the old stream (the invariants of tbr_dd_window_fv.sv) with its base at
// the last number the node sent before it restarted. Old frames still on the
// LANs, at most WIN_N - 1 behind that base, all arrive before the first new
// frame, because a restart takes far longer than the LAN skew. Each LAN then
// carries the new stream in order with any losses, every new frame at most
// WIN_N - 1 behind the highest new number received or less than half the
// number space ahead of it. Until the other LAN confirms the restart, every
// new number lies a window to half the number space behind the old base, as
// the numbers of a restarted node do at full size for far longer than the
// skew.
//
// Whether the node is quiet is free in every cycle, so a copy of the other
// LAN may confirm the trial or leave it open. The watched number of the new
// stream is chosen freely. Old frames that
// carry it are other frames and are not counted, and a pass of the new
// stream that moves it out of the window ends its history.
module tbr_dd_restart_fv
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input logic             clk,
    input logic             go,
    input logic             renewed,
    input logic [SEQ_W-1:0] seq,
    input logic             port,
    input logic             stored,
    input logic             quiet
);

  localparam int unsigned HALF = 1 << (SEQ_W - 1);

  // ===========================================================================
  // Entry
  // ===========================================================================

  // registers without reset or initial value hold a free state
  entry_t entry_r;
  entry_t next_entry;
  logic   sub;
  logic   host;
  row_e   row;

  tbr_dd_frame u_frame (
      .i_entry (entry_r),
      .i_seq   (seq),
      .i_port  (port),
      .i_stored(stored),
      .i_quiet (quiet),
      .o_entry (next_entry),
      .o_sub   (sub),
      .o_host  (host),
      .o_row   (row)
  );

  always_ff @(posedge clk) begin
    if (go) entry_r <= next_entry;
  end

  // ===========================================================================
  // Old and new stream
  // ===========================================================================

  logic              init = 1'b1;
  logic [ SEQ_W-1:0] old_base_r;
  logic [ SEQ_W-1:0] watch_r;
  logic              started_r;
  logic [ SEQ_W-1:0] top_r;
  logic [PORT_N-1:0] switched_r;
  logic [ SEQ_W-1:0] last_r      [PORT_N];

  logic              fresh;
  logic              ahead;
  logic [ SEQ_W-1:0] top_nxt;

  always_ff @(posedge clk) begin
    init       <= 1'b0;
    old_base_r <= old_base_r;
    watch_r    <= watch_r;
  end

  assign fresh = go && renewed;
  assign ahead   = !started_r || ((SEQ_W'(seq - top_r) != '0) &&
                                  (SEQ_W'(seq - top_r) < SEQ_W'(HALF)));
  assign top_nxt = (fresh && ahead) ? seq : top_r;

  always_ff @(posedge clk) begin
    if (fresh) begin
      started_r        <= 1'b1;
      switched_r[port] <= 1'b1;
      last_r[port]     <= seq;
    end
    top_r <= top_nxt;
  end

  always_comb begin
    if (go && !fresh) begin
      // the rest of the old stream, before the first new frame
      assume (!started_r);
      assume (SEQ_W'(old_base_r - seq) <= SEQ_W'(WIN_N - 1));
    end

    if (fresh) begin
      // in order on each LAN, within the skew of the highest number
      if (switched_r[port]) begin
        assume ((SEQ_W'(seq - last_r[port]) != '0) && (SEQ_W'(seq - last_r[port]) < SEQ_W'(HALF)));
      end
      if (!ahead) assume (SEQ_W'(top_r - seq) <= SEQ_W'(WIN_N - 1));

      // behind the old window until confirmed
      if (!started_r || entry_r.trial) begin
        assume (SEQ_W'(old_base_r - seq) >= SEQ_W'(WIN_N));
        assume (SEQ_W'(old_base_r - seq) <= SEQ_W'(HALF));
      end
    end
  end

  // ===========================================================================
  // Deliveries of the watched number of the new stream
  // ===========================================================================

  logic              hit;
  logic              in_window;
  logic              in_window_nxt;
  logic              host_now;
  logic              sub_now;
  logic              host_done_r;
  logic              sub_done_r;
  logic [PORT_N-1:0] lan_done_r;  // copy received on each LAN

  assign hit = fresh && (seq == watch_r);
  assign in_window = started_r && (SEQ_W'(top_r - watch_r) <= SEQ_W'(WIN_N - 1));
  assign in_window_nxt = (started_r || fresh) && (SEQ_W'(top_nxt - watch_r) <= SEQ_W'(WIN_N - 1));
  assign host_now = hit && host && stored;
  assign sub_now = hit && sub;

  always_ff @(posedge clk) begin
    host_done_r <= in_window_nxt && (host_done_r || host_now);
    sub_done_r  <= in_window_nxt && (sub_done_r || sub_now);
    for (int lan = 0; lan < PORT_N; lan++) begin
      lan_done_r[lan] <= in_window_nxt && (lan_done_r[lan] || (hit && (port == 1'(lan))));
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Before the first new frame the entry holds the old stream and no trial.
  // Until the restart is confirmed the trial ends at the highest new number
  // and records the watched number's copies of each LAN and its stored copy;
  // after it the main window does, as in tbr_dd_window_fv.sv. The highest new
  // number is the last of one LAN, and a LAN that received the watched number
  // is past it.
  logic             holds;
  logic [POS_W-1:0] watch_pos;

  assign watch_pos = watch_r[POS_W-1:0];

  always_comb begin
    holds = 1'b1;
    if (!started_r) begin
      holds = (entry_r.base == old_base_r) && !entry_r.trial && (switched_r == '0) &&
          !host_done_r && !sub_done_r && (lan_done_r == '0);
    end else if (entry_r.trial) begin
      holds = (entry_r.base == old_base_r) && (entry_r.tbase == top_r) &&
          (SEQ_W'(old_base_r - top_r) >= SEQ_W'(WIN_N)) &&
          (SEQ_W'(old_base_r - top_r) <= SEQ_W'(HALF)) && (switched_r != '0);
      if (in_window) begin
        if (host_done_r != entry_r.tstored[watch_pos]) holds = 1'b0;
        if (lan_done_r[PORT_A] != entry_r.tseen_a[watch_pos]) holds = 1'b0;
        if (lan_done_r[PORT_B] != entry_r.tseen_b[watch_pos]) holds = 1'b0;
        if (sub_done_r != (|lan_done_r)) holds = 1'b0;
      end
    end else begin
      holds = (entry_r.base == top_r) && (switched_r != '0);
      if (in_window) begin
        if (host_done_r != entry_r.stored[watch_pos]) holds = 1'b0;
        if (sub_done_r != entry_r.seen[watch_pos]) holds = 1'b0;
      end
    end
    if (started_r && !((switched_r[PORT_A] && (last_r[PORT_A] == top_r)) ||
                       (switched_r[PORT_B] && (last_r[PORT_B] == top_r)))) begin
      holds = 1'b0;
    end
    if (!in_window && (host_done_r || sub_done_r || (lan_done_r != '0))) holds = 1'b0;
    for (int lan = 0; lan < PORT_N; lan++) begin
      if (switched_r[lan]) begin
        if (lan_done_r[lan] && (SEQ_W'(last_r[lan] - watch_r) > SEQ_W'(WIN_N - 1))) holds = 1'b0;
      end else if (lan_done_r[lan]) begin
        holds = 1'b0;
      end
    end
  end

  always_comb begin
    if (init) assume (holds && !started_r);
    assert (holds);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    // the first stored copy reaches the host, the first copy supervision
    if (hit && stored) assert (host || host_done_r);
    if (hit) assert (sub || sub_done_r);

    // within its window the pair reaches the host and supervision once
    assert (!(host_now && host_done_r));
    assert (!(sub_now && sub_done_r));
  end

endmodule
