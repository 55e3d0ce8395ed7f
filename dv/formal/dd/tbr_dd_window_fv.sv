// =============================================================================
// tbr_dd_window_fv.sv : proof harness of the sequence window rules
// =============================================================================

// One live node entry takes the frames of its node through the window rules,
// one frame per cycle and in any order of the two LANs. The node sends one
// stream: every frame carries a number at most WIN_N - 1 behind the highest
// number received so far, or less than half the number space ahead of it, so
// the stream runs on and wraps without end. The entry starts as a new node
// entry or in any state that holds the invariants asserted below.
//
// The watched number is chosen freely. It is in the window while it is at
// most WIN_N - 1 behind the highest number received; a pass of the stream
// that moves it out of the window ends its history, and its next pass starts
// a new one.
module tbr_dd_window_fv
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input logic             clk,
    input logic             go,
    input logic [SEQ_W-1:0] seq,
    input logic             port,
    input logic             stored,
    input logic             quiet
);

  localparam int unsigned HALF = 1 << (SEQ_W - 1);

  // ===========================================================================
  // Entry, stream and watched number
  // ===========================================================================

  // registers without reset or initial value hold a free state
  entry_t             entry_r;
  logic   [SEQ_W-1:0] top_r;
  logic   [SEQ_W-1:0] watch_r;
  logic               host_done_r;
  logic               sub_done_r;

  entry_t             next_entry;
  logic               sub;
  logic               host;
  row_e               row;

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

  logic [SEQ_W-1:0] top_nxt;
  logic             ahead;
  logic             hit;
  logic             in_window_nxt;
  logic             host_now;
  logic             sub_now;

  assign ahead = (SEQ_W'(seq - top_r) != '0) && (SEQ_W'(seq - top_r) < SEQ_W'(HALF));
  assign top_nxt = (go && ahead) ? seq : top_r;
  assign hit = go && (seq == watch_r);
  assign in_window_nxt = (SEQ_W'(top_nxt - watch_r) <= SEQ_W'(WIN_N - 1));
  assign host_now = hit && host && stored;
  assign sub_now = hit && sub;

  always_ff @(posedge clk) begin
    watch_r <= watch_r;
    top_r   <= top_nxt;
    if (go) entry_r <= next_entry;
    host_done_r <= in_window_nxt && (host_done_r || host_now);
    sub_done_r  <= in_window_nxt && (sub_done_r || sub_now);
  end

  // frames of the stream only
  always_comb begin
    if (go) assume (ahead || (SEQ_W'(top_r - seq) <= SEQ_W'(WIN_N - 1)));
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // The entry's window ends at the highest number received, no trial is open,
  // and the watched number's seen and stored bits are its history while it is
  // in the window. A new node entry holds all of them.
  logic             in_window;
  logic [POS_W-1:0] watch_pos;

  assign in_window = (SEQ_W'(top_r - watch_r) <= SEQ_W'(WIN_N - 1));
  assign watch_pos = watch_r[POS_W-1:0];

  logic init = 1'b1;
  logic holds;

  always_ff @(posedge clk) init <= 1'b0;

  assign holds = (entry_r.base == top_r) && !entry_r.trial &&
      (in_window ? ((host_done_r == entry_r.stored[watch_pos]) &&
                    (sub_done_r == entry_r.seen[watch_pos])) :
                   (!host_done_r && !sub_done_r));

  always_comb begin
    if (init) assume (holds);
    assert (holds);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    // the first stored copy reaches the host, the first copy supervision
    if (hit && in_window_nxt && stored) assert (host || host_done_r);
    if (hit && in_window_nxt) assert (sub || sub_done_r);

    // within its window the pair reaches the host and supervision once
    assert (!(host_now && host_done_r));
    assert (!(sub_now && sub_done_r));

    // every stream frame is decided in the main window, never as a restart
    if (go) assert ((row == ROW_C1) || (row == ROW_C4));
  end

endmodule
