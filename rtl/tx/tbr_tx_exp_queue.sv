// =============================================================================
// tbr_tx_exp_queue.sv : express descriptor queue with stale marks
// =============================================================================

module tbr_tx_exp_queue
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // push from the builder
    input  logic                  i_push,
    input  logic [    FLEN_W-1:0] i_push_length,
    input  logic [     PUB_W-1:0] i_push_pub,
    input  logic                  i_push_stale,
    output logic [EXP_DESC_W-1:0] o_tail,
    output logic [  EXP_ADDR_W:0] o_wr_ptr,

    // cancel
    input  cancel_t i_cancel_r,
    output logic    o_cancel_hit,

    // choice: oldest entry that is not stale
    input  logic                  i_take,
    output logic                  o_found,
    output logic [EXP_DESC_W-1:0] o_entry,

    // start and length of an entry taken in the cycle before
    input  logic [EXP_DESC_W-1:0] i_pick,
    output logic [  EXP_ADDR_W:0] o_pick_start,
    output logic [    FLEN_W-1:0] o_pick_length,

    // occupancy
    output logic                o_full,
    output logic [EXP_ADDR_W:0] o_used_start
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic [EXP_DESC_N-1:0]               valid_r;
  logic [EXP_DESC_N-1:0]               stale_r;
  logic [EXP_DESC_N-1:0][   PUB_W-1:0] pub_r;
  logic [EXP_DESC_N-1:0][EXP_ADDR_W:0] start_r;
  logic [EXP_DESC_N-1:0][  FLEN_W-1:0] length_r;
  logic [  EXP_DESC_W:0]               head_r;
  logic [  EXP_DESC_W:0]               tail_r;
  logic [  EXP_ADDR_W:0]               wr_ptr_r;
  logic                                full_r;

  logic [  EXP_DESC_W:0]               count;
  logic [EXP_DESC_W-1:0]               head_idx;
  logic [EXP_DESC_W-1:0]               tail_idx;
  logic                                empty;
  logic [EXP_DESC_N-1:0]               eligible;
  logic [EXP_DESC_N-1:0]               rotated;
  logic [EXP_DESC_W-1:0]               offset;
  logic [EXP_DESC_N-1:0]               take_mask;
  logic [EXP_DESC_N-1:0]               cancel_mask;
  logic                                purge;
  logic                                push_ok;
  logic [  EXP_DESC_W:0]               head_nxt;
  logic [  EXP_DESC_W:0]               tail_nxt;
  logic                                leave;
  logic                                full_nxt;

  assign head_idx = head_r[EXP_DESC_W-1:0];
  assign tail_idx = tail_r[EXP_DESC_W-1:0];
  assign count    = tail_r - head_r;
  assign empty    = (head_r == tail_r);
  assign o_full   = full_r;
  assign push_ok  = i_push && !i_flush && !o_full;

  // ===========================================================================
  // Oldest eligible entry
  // ===========================================================================

  assign eligible = valid_r & ~stale_r;

  always_comb begin
    for (int i = 0; i < EXP_DESC_N; i++) begin
      rotated[i] = eligible[EXP_DESC_W'(head_idx+EXP_DESC_W'(i))];
    end
    offset = '0;
    for (int i = EXP_DESC_N - 1; i >= 0; i--) begin
      if (rotated[i]) offset = EXP_DESC_W'(i);
    end
  end

  assign o_found       = |eligible;
  assign o_entry       = head_idx + offset;
  assign o_tail        = tail_idx;
  assign o_wr_ptr      = wr_ptr_r;
  assign o_used_start  = empty ? wr_ptr_r : start_r[head_idx];

  // A taken entry is read by its index one cycle later, which keeps the choice
  // out of the start and length paths. Its slot cannot be written again before
  // that read, because a push only goes to a free tail slot.
  assign o_pick_start  = start_r[i_pick];
  assign o_pick_length = length_r[i_pick];

  // the taken entry and every stale entry ahead of it leave together
  always_comb begin
    for (int i = 0; i < EXP_DESC_N; i++) begin
      take_mask[i]   = i_take && (EXP_DESC_W'(EXP_DESC_W'(i) - head_idx) <= offset);
      cancel_mask[i] = i_cancel_r.valid && valid_r[i] && (pub_r[i] == i_cancel_r.pub);
    end
  end

  assign o_cancel_hit = |(cancel_mask & ~stale_r);

  // stale entries at the head leave in the background
  assign purge = !i_take && !empty && stale_r[head_idx];

  // The full flag is kept as a register, because a compare of the pointers
  // in front of the push decode fanned out to every entry and missed the
  // core clock in the whole top. Only a push fills the queue, and any entry
  // that leaves empties it.
  assign leave = i_take || purge;
  assign head_nxt = i_take ? head_r + EXP_DESC_W'(offset) + 1'b1 : head_r + purge;
  assign tail_nxt = tail_r + push_ok;
  assign full_nxt     = full_r ? !leave
                               : push_ok && !leave && (count == (EXP_DESC_W + 1)'(EXP_DESC_N - 1));

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      stale_r  <= '0;
      head_r   <= '0;
      tail_r   <= '0;
      wr_ptr_r <= '0;
      full_r   <= 1'b0;
    end else if (i_flush) begin
      valid_r <= '0;
      head_r  <= tail_r;
      full_r  <= 1'b0;
    end else begin
      stale_r <= stale_r | cancel_mask;
      valid_r <= valid_r & ~take_mask;
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      full_r  <= full_nxt;

      if (purge) valid_r[head_idx] <= 1'b0;

      if (push_ok) begin
        valid_r[tail_idx] <= 1'b1;
        stale_r[tail_idx] <= i_push_stale;
        wr_ptr_r          <= wr_ptr_r + (EXP_ADDR_W + 1)'(words_of(i_push_length));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      pub_r[tail_idx]    <= i_push_pub;
      start_r[tail_idx]  <= wr_ptr_r;
      length_r[tail_idx] <= i_push_length;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // entries between head and tail are valid, all others are not
  a_valid_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(valid_r) == int'(count));

  // the full flag follows the pointers
  a_full_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_full == ((head_idx == tail_idx) && !empty));

  // a push never meets a full queue
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push && !i_flush) |-> !o_full);

  // a take only happens when an entry is eligible
  a_take_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_found && !i_flush);
`endif

endmodule
