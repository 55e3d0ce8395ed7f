// =============================================================================
// tbr_proof_sva.sv : proven properties as assertions for simulation
// =============================================================================

// Each checker restates properties of dv/formal that the RTL's own assertion
// sections lack, at the full size of the unit, so every top-level test checks
// them. They are bound from outside to leave the RTL files untouched.

// =============================================================================
// Scheduler core: due check and cancel (gpub_core_due, gpub_core_stale)
// =============================================================================

module tbr_gpub_core_sva
  import tbr_pkg::*;
  import tbr_gpub_pkg::*;
#(
    parameter int unsigned PUB_COUNT = PUB_N,
    parameter int unsigned IDX_W     = $clog2(PUB_COUNT)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic    [MONO_NS_W-1:0] i_mono_ns,
    input logic                    issue_valid,
    input op_e                     issue_op,
    input logic    [    IDX_W-1:0] issue_pub,
    input logic    [MONO_NS_W-1:0] root_due,
    input logic                    cand_valid_r,
    input logic    [MONO_NS_W-1:0] cand_due_r,
    input logic                    cand_is_due_r,
    input cancel_t                 o_cancel
);

  logic cancel_issue;

  assign cancel_issue = issue_valid && (issue_op inside {OP_EVENT, OP_DISABLE});

  function automatic logic at_or_past(input logic [MONO_NS_W-1:0] now,
                                      input logic [MONO_NS_W-1:0] due);
    logic [MONO_NS_W-1:0] diff;
    diff = now - due;
    return !diff[MONO_NS_W-1];
  endfunction

  // the candidate is the tree output of two cycles before, due exactly when
  // monotonic time of then is at or past it, modulo 2^48
  a_due_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n, 2
  ) && cand_valid_r |-> cand_due_r == $past(
      root_due, 2
  ) && cand_is_due_r == at_or_past(
      $past(i_mono_ns, 2), $past(root_due, 2)
  ));

  // a cancel follows exactly the issue of each event or disable, by one cycle
  a_cancel_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_cancel.valid == $past(
      cancel_issue
  ));

  a_cancel_pub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cancel.valid |-> o_cancel.pub == PUB_W'($past(
      issue_pub
  )));

endmodule

bind tbr_gpub_core tbr_gpub_core_sva #(
    .PUB_COUNT(PUB_COUNT),
    .IDX_W    (IDX_W)
) u_proof_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_mono_ns    (i_mono_ns),
    .issue_valid  (issue_valid),
    .issue_op     (issue_op),
    .issue_pub    (issue_pub),
    .root_due     (root_due),
    .cand_valid_r (cand_valid_r),
    .cand_due_r   (cand_due_r),
    .cand_is_due_r(cand_is_due_r),
    .o_cancel     (o_cancel)
);

// =============================================================================
// State pipeline: k and due time of every state write (gpub_core_schedule)
// =============================================================================

module tbr_gpub_sched_sva
  import tbr_pkg::*;
  import tbr_gpub_pkg::*;
#(
    parameter int unsigned PUB_COUNT = PUB_N,
    parameter int unsigned LEAD_NS   = 58,
    parameter int unsigned IDX_W     = $clog2(PUB_COUNT)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic       [MONO_NS_W-1:0] i_mono_ns,
    input logic       [      K_W-1:0] k_in_1,
    input logic                       state_we,
    input op_e                        write_op,
    input logic       [    IDX_W-1:0] write_pub,
    input pub_state_t                 state_wdata
);

  logic [MONO_NS_W-1:0] last_due  [PUB_COUNT];
  logic [   TIME_W-1:0] last_step [PUB_COUNT];
  logic [      K_W-1:0] last_k    [PUB_COUNT];
  logic [PUB_COUNT-1:0] have_last;
  logic                 restart;
  logic                 next_copy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_last <= '0;
    end else if (state_we) begin
      have_last[write_pub] <= 1'b1;
      last_due[write_pub]  <= state_wdata.due;
      last_step[write_pub] <= state_wdata.step;
      last_k[write_pub]    <= state_wdata.k;
    end
  end

  assign restart   = state_we && (write_op == OP_EVENT || write_op == OP_RESUME);
  assign next_copy = state_we && write_op == OP_DISPATCH && have_last[write_pub];

  // the interval written is the one computed for the k written
  a_step_for_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_we && write_op != OP_PRESET && $past(
      i_rst_n, STAGE_STATE
  ) |-> state_wdata.k == $past(
      k_in_1, STAGE_STATE - 1
  ));

  // copy 0 of a state is due at E + lead, E the time of the issue cycle
  a_restart_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart && $past(
      i_rst_n, STAGE_STATE
  ) |-> state_wdata.due == $past(
      i_mono_ns, STAGE_STATE
  ) + MONO_NS_W'(LEAD_NS) && state_wdata.event_time == $past(
      i_mono_ns, STAGE_STATE
  ) && state_wdata.k == '0);

  // every later copy is due one interval after the one before, and k counts
  // the copies until it saturates
  a_next_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_copy |-> state_wdata.due == last_due[write_pub] + MONO_NS_W'(last_step[write_pub]));

  a_next_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_copy |-> state_wdata.k == ((last_k[write_pub] >= K_W'(K_MAX)) ? K_W'(K_MAX)
                                                                       : last_k[write_pub] + 1'b1));

endmodule

bind tbr_gpub_sched tbr_gpub_sched_sva #(
    .PUB_COUNT(PUB_COUNT),
    .LEAD_NS  (LEAD_NS),
    .IDX_W    (IDX_W)
) u_proof_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_mono_ns  (i_mono_ns),
    .k_in_1     (k_in_1),
    .state_we   (state_we),
    .write_op   (st_s.op),
    .write_pub  (st_s.pub),
    .state_wdata(state_wdata)
);

// =============================================================================
// Transmit lane: no choice of a cancelled copy (tx_stale)
// =============================================================================

// A descriptor is cancelled in the cycle in which the registered cancel of its
// publication is seen while it is queued, or in its push cycle when that
// cancel names it already. From the next cycle on no choice takes it. With
// the rules of a_cancel_after_issue and a_no_stale_dispatch this is the
// property of tx_stale.sby: a choice is made three cycles after the
// transmitter raised TX_EN (a_req_served), so no frame of an old state starts
// after its successor's event was issued.
module tbr_tx_lane_sva
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     flush,
    input cancel_t                  i_cancel_r,
    input logic                     i_exp_push,
    input logic    [     PUB_W-1:0] i_exp_push_pub,
    input logic    [EXP_DESC_W-1:0] o_exp_tail,
    input logic                     exp_take,
    input logic    [EXP_DESC_W-1:0] exp_entry
);

  logic [     PUB_W-1:0] entry_pub   [EXP_DESC_N];
  logic [EXP_DESC_N-1:0] cancelled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancelled_r <= '0;
    end else begin
      for (int e = 0; e < EXP_DESC_N; e++) begin
        if (i_cancel_r.valid && entry_pub[e] == i_cancel_r.pub) cancelled_r[e] <= 1'b1;
      end
      if (i_exp_push && !flush) begin
        entry_pub[o_exp_tail]   <= i_exp_push_pub;
        cancelled_r[o_exp_tail] <= i_cancel_r.valid && i_cancel_r.pub == i_exp_push_pub;
      end
    end
  end

  a_no_cancelled_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exp_take |-> !cancelled_r[exp_entry]);

endmodule

bind tbr_tx_lane tbr_tx_lane_sva u_proof_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .flush         (flush),
    .i_cancel_r    (i_cancel_r),
    .i_exp_push    (i_exp_push),
    .i_exp_push_pub(i_exp_push_pub),
    .o_exp_tail    (o_exp_tail),
    .exp_take      (exp_take),
    .exp_entry     (exp_entry)
);

// =============================================================================
// Host receive rings: no frame lost, duplicated or reordered (regs_rxbuf_prove)
// =============================================================================

// Accepted frames join a queue of their ports, LAN A first when both rings
// accept in one cycle, and leave it with the last beat of their host frame.
// The proof checks the words of every frame against its own; here the header
// names the port of the oldest accepted frame, and each ring holds exactly
// the frames of its port that are accepted and not yet delivered.
module tbr_regs_rxbuf_sva
  import tbr_pkg::*;
  import tbr_regs_pkg::*;
#(
    parameter int unsigned FRAMES_MAX = FRAMES_MAX_FULL
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [     PORT_N-1:0]               accept,
    input logic [     PORT_N-1:0][FRAMES_W-1:0] o_frames,
    input logic                                 o_tvalid,
    input logic                                 i_tready,
    input logic [AXIS_DATA_W-1:0]               o_tdata,
    input logic                                 o_tlast
);

  localparam int unsigned ORDER_N = 2 * FRAMES_MAX;
  localparam int unsigned ORDER_W = $clog2(ORDER_N);

  logic [ORDER_N-1:0]               order_r;
  logic [ORDER_W-1:0]               head_r;
  logic [ORDER_W-1:0]               tail_r;
  logic [  ORDER_W:0]               count_r;
  logic [ PORT_N-1:0][FRAMES_W-1:0] held_r;
  logic                             first_r;
  logic                             port_r;
  logic                             take;
  logic                             frame_port;

  assign take       = o_tvalid && i_tready;
  assign frame_port = first_r ? o_tdata[16] : port_r;

  always_ff @(posedge i_clk) begin
    logic [ORDER_W-1:0] tail;
    logic [  ORDER_W:0] count;
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      held_r  <= '0;
      first_r <= 1'b1;
    end else begin
      tail  = tail_r;
      count = count_r;
      for (int port = 0; port < PORT_N; port++) begin
        if (accept[port]) begin
          order_r[tail] <= 1'(port);
          tail  = tail + 1'b1;
          count = count + 1'b1;
        end
      end
      if (take && o_tlast) begin
        head_r <= head_r + 1'b1;
        count = count - 1'b1;
      end
      tail_r  <= tail;
      count_r <= count;
      for (int port = 0; port < PORT_N; port++) begin
        held_r[port] <= held_r[port] + FRAMES_W'(accept[port]) -
                        FRAMES_W'(take && o_tlast && frame_port == 1'(port));
      end
      if (take) first_r <= o_tlast;
      if (take && first_r) port_r <= o_tdata[16];
    end
  end

  // every beat belongs to an accepted frame not yet delivered
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> count_r != '0);

  // its header names the port of the oldest one
  a_header_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && first_r |-> o_tdata[16] == order_r[head_r]);

  // each ring holds its accepted frames until their last beat is taken
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r == o_frames);

endmodule

bind tbr_regs_rxbuf tbr_regs_rxbuf_sva #(
    .FRAMES_MAX(FRAMES_MAX)
) u_proof_sva (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .accept  (accept),
    .o_frames(o_frames),
    .o_tvalid(o_tvalid),
    .i_tready(i_tready),
    .o_tdata (o_tdata),
    .o_tlast (o_tlast)
);
