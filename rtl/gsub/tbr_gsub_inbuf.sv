// =============================================================================
// tbr_gsub_inbuf.sv : per-port word buffer ahead of the walker
// =============================================================================

module tbr_gsub_inbuf
  import tbr_pkg::*;
  import tbr_gsub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // receive stream and classification of this port
    input rx_word_t             i_word,
    input logic                 i_cls_valid,
    input logic                 i_cls_sub_valid,
    input logic     [SUB_W-1:0] i_cls_sub,

    // head word, taken by i_pop
    output inbuf_entry_t o_head,
    output logic         o_head_valid,
    input  logic         i_pop,

    // a frame start found the buffer full, one cycle later
    output logic o_start_lost,

    // classification of the frame in progress
    output logic             o_cls_valid,
    output logic             o_cls_sub_valid,
    output logic [SUB_W-1:0] o_cls_sub
);

  logic         [INBUF_AW-1:0] wr_ptr_r;
  logic         [INBUF_AW-1:0] rd_ptr_r;
  logic                        head_valid_r;
  logic                        in_frame_r;
  logic                        in_overrun_r;

  logic                        accept;
  logic                        room;
  logic                        drop_data;
  logic                        write;
  logic                        overrun_nxt;
  inbuf_entry_t                entry;
  logic                        take;
  logic                        store_empty;
  logic                        load;
  logic         [INBUF_AW-1:0] store_used;
  logic         [  INBUF_AW:0] count;

  // ===========================================================================
  // Write side: one word of room stays free for the end word of the frame
  // ===========================================================================

  assign accept = i_word.valid && (i_word.sof || in_frame_r);
  assign room        = i_word.eof ? (count < (INBUF_AW + 1)'(INBUF_N))
                                  : (count < (INBUF_AW + 1)'(INBUF_N - 1));
  assign drop_data = !i_word.sof && !i_word.eof && in_overrun_r;
  assign write = accept && room && !drop_data;
  assign overrun_nxt = i_word.sof ? !room : (in_overrun_r || !room);

  assign entry = '{
          sof: i_word.sof,
          eof: i_word.eof,
          overrun: overrun_nxt,
          nbytes: i_word.nbytes,
          data: i_word.data
      };

  // ===========================================================================
  // Head register and the store behind it
  // ===========================================================================

  // The head is the read register of the store, so the walker reads it from
  // a flop and neither the store's write nor its pointers wait for a pop.
  // Every word passes through the store, which costs an idle buffer one cycle.
  // The store has INBUF_N entries for a plain pointer wrap, but the count
  // limit leaves at most INBUF_N - 1 of them in use.
  assign take = !head_valid_r || i_pop;
  assign store_used = wr_ptr_r - rd_ptr_r;
  assign store_empty = (wr_ptr_r == rd_ptr_r);
  assign load = take && !store_empty;

  // The count is formed from the pointers and the head flag, so the walker's
  // pop reaches only register enables and no adder.
  assign count = (INBUF_AW + 1)'(store_used) + (INBUF_AW + 1)'(head_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r        <= '0;
      rd_ptr_r        <= '0;
      head_valid_r    <= 1'b0;
      in_frame_r      <= 1'b0;
      in_overrun_r    <= 1'b0;
      o_start_lost    <= 1'b0;
      o_cls_valid     <= 1'b0;
      o_cls_sub_valid <= 1'b0;
      o_cls_sub       <= '0;
    end else begin
      if (write) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (load) rd_ptr_r <= rd_ptr_r + 1'b1;
      if (take) head_valid_r <= load;
      o_start_lost <= accept && i_word.sof && !room;

      if (accept) begin
        in_frame_r   <= !i_word.eof;
        in_overrun_r <= overrun_nxt;
      end

      // a new frame forgets the previous classification
      if (accept && i_word.sof) begin
        o_cls_valid <= 1'b0;
      end else if (i_cls_valid) begin
        o_cls_valid     <= 1'b1;
        o_cls_sub_valid <= i_cls_sub_valid;
        o_cls_sub       <= i_cls_sub;
      end
    end
  end

  tbr_ram_1r1w #(
      .DEPTH(INBUF_N),
      .WIDTH($bits(inbuf_entry_t))
  ) u_store (
      .i_clk    (i_clk),
      .i_wr_en  (write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(entry),
      .i_rd_en  (load),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(o_head)
  );

  assign o_head_valid = head_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the end word of a frame always finds room
  a_eof_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && i_word.eof |-> room);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= (INBUF_AW + 1)'(INBUF_N));

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  // an empty head waits on at most the one word that has just entered the
  // store, and the store never overfills
  a_store_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !head_valid_r |-> (store_used <= INBUF_AW'(1)));

  a_store_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> (store_used < INBUF_AW'(INBUF_N - 1)));

  // a classification never arrives in the cycle a new frame starts
  a_cls_not_at_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && i_word.sof |-> !i_cls_valid);
`endif

endmodule
