// =============================================================================
// tbr_gsub_members.sv : member positions fetched ahead of a walk
// =============================================================================

// Two words of four members each are kept, the one holding the expected
// member and the next, so a member is ready when the walk reaches it.
module tbr_gsub_members
  import tbr_pkg::*;
  import tbr_gsub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_new_walk,
    input logic                    i_active,
    input logic [       SUB_W-1:0] i_sub,
    input logic [     COUNT_W-1:0] i_count,
    input logic [MEMBER_IDX_W-1:0] i_index,

    // expected member, valid while o_ready
    output member_pos_t o_member,
    output logic        o_ready,

    // member words, data in the cycle after the grant
    output logic                o_mem_req,
    output logic [MWORD_AW-1:0] o_mem_addr,
    input  logic                i_mem_gnt,
    input  logic [ MWORD_W-1:0] i_mem_data
);

  logic [    MWORD_W-1:0] mw_r         [2];
  logic [            1:0] mw_valid_r;
  logic [MWORD_IDX_W-1:0] mw_word_r    [2];
  logic                   fetch_busy_r;
  logic                   fetch_slot_r;
  logic [MWORD_IDX_W-1:0] fetch_word_r;

  logic [            3:0] cur_word;
  logic [            3:0] want_word    [2];
  logic [            1:0] want_needed;
  logic [            1:0] slot_ok;
  logic                   fetch_slot;
  logic                   fetch_any;
  logic                   cur_ok;

  // ===========================================================================
  // Words wanted: the current one and the next, each in its parity slot
  // ===========================================================================

  assign cur_word = 4'(i_index >> 2);

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      want_word[slot] = (cur_word[0] == slot[0]) ? cur_word : cur_word + 4'd1;
      want_needed[slot] = (want_word[slot] < 4'(MWORD_N))
                          && ({want_word[slot], 2'b00} < 6'(i_count));
      slot_ok[slot] = mw_valid_r[slot] && (mw_word_r[slot] == want_word[slot][MWORD_IDX_W-1:0]);
    end
  end

  // the current word sits in its own parity slot, so no increment is needed
  assign cur_ok = mw_valid_r[cur_word[0]] && (mw_word_r[cur_word[0]] == cur_word[MWORD_IDX_W-1:0]);

  always_comb begin
    fetch_slot = cur_word[0];
    fetch_any  = 1'b0;
    if (want_needed[cur_word[0]] && !slot_ok[cur_word[0]]) begin
      fetch_slot = cur_word[0];
      fetch_any  = 1'b1;
    end else if (want_needed[!cur_word[0]] && !slot_ok[!cur_word[0]]) begin
      fetch_slot = !cur_word[0];
      fetch_any  = 1'b1;
    end
  end

  assign o_mem_req  = i_active && !fetch_busy_r && fetch_any;
  assign o_mem_addr = {i_sub, want_word[fetch_slot][MWORD_IDX_W-1:0]};
  assign o_member   = member_pos_t'(mw_r[cur_word[0]][MEMBER_POS_W*i_index[1:0]+:MEMBER_POS_W]);
  assign o_ready    = cur_ok;

  // ===========================================================================
  // Fetch
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mw_valid_r   <= '0;
      fetch_busy_r <= 1'b0;
      fetch_slot_r <= 1'b0;
      fetch_word_r <= '0;
    end else begin
      fetch_busy_r <= o_mem_req && i_mem_gnt;
      if (o_mem_req && i_mem_gnt) begin
        fetch_slot_r <= fetch_slot;
        fetch_word_r <= want_word[fetch_slot][MWORD_IDX_W-1:0];
      end
      if (i_new_walk) mw_valid_r <= '0;
      else if (fetch_busy_r) mw_valid_r[fetch_slot_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_busy_r) begin
      mw_r[fetch_slot_r]      <= i_mem_data;
      mw_word_r[fetch_slot_r] <= fetch_word_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a fetch never lands on a window that a new walk has just cleared
  a_fetch_not_on_new_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_walk |-> !fetch_busy_r);

  a_ready_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == slot_ok[cur_word[0]]);

  a_one_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_busy_r |-> !o_mem_req);
`endif

endmodule
