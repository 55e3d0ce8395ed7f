// =============================================================================
// tbr_tx_lane.sv : per-LAN buffers, queues, choice and FIFO feed
// =============================================================================

module tbr_tx_lane
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
#(
    parameter logic [3:0] LAN_ID = LAN_ID_A
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_even,

    // control and state
    input  logic i_enable,
    output logic o_up,
    output logic o_clk_alive,
    output logic o_down,

    // flags and reset from the transmit clock domain
    input  logic i_req_toggle,
    input  logic i_sfd_toggle,
    input  logic i_underrun_toggle,
    input  logic i_clk_toggle,
    input  logic i_tx_rst_n,
    output logic o_queued,

    // transmit FIFO, write side
    output logic     o_fifo_rst_n,
    output logic     o_fifo_valid,
    output tx_word_t o_fifo_data,
    input  logic     i_fifo_ready,
    input  logic     i_fifo_flush,

    // cancel
    input  cancel_t i_cancel_r,
    output logic    o_cancel_hit,

    // express side, from the builder
    input  logic                  i_exp_push,
    input  logic [    FLEN_W-1:0] i_exp_push_length,
    input  logic [     PUB_W-1:0] i_exp_push_pub,
    input  logic                  i_exp_push_stale,
    output logic [EXP_ADDR_W-1:0] o_exp_wr_ptr,
    output logic [EXP_DESC_W-1:0] o_exp_tail,
    output logic                  o_exp_room,
    input  logic                  i_exp_we,
    input  logic [EXP_ADDR_W-1:0] i_exp_addr,
    input  logic [          63:0] i_exp_wdata,
    input  logic                  i_build_active,
    input  logic [EXP_DESC_W-1:0] i_build_entry,
    input  logic [WORD_IDX_W-1:0] i_build_words,
    output logic                  o_started,

    // normal side, from the host path
    input  logic                       i_nrm_push,
    input  nrm_desc_t                  i_nrm_desc,
    output logic      [NRM_ADDR_W-1:0] o_nrm_wr_ptr,
    output logic                       o_nrm_room,
    input  logic                       i_nrm_we,
    input  logic      [NRM_ADDR_W-1:0] i_nrm_addr,
    input  logic      [          63:0] i_nrm_wdata,

    // frames and events
    output logic                o_sfd,
    output logic                o_frame_ts_req,
    output logic [TS_TAG_W-1:0] o_frame_tag,
    output logic                o_fragment,
    output logic                o_underrun
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  typedef enum logic [1:0] {
    R_IDLE,
    R_SETUP,
    R_RUN
  } reader_e;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_EXP,
    KIND_NRM
  } kind_e;

  // LAN state
  logic                       up;
  logic                       flush;
  logic                       request;

  // express queue
  logic                       exp_found;
  logic      [EXP_DESC_W-1:0] exp_entry;
  logic      [  EXP_ADDR_W:0] exp_pick_start;
  logic      [    FLEN_W-1:0] exp_pick_length;
  logic                       exp_full;
  logic      [  EXP_ADDR_W:0] exp_used_start;
  logic      [  EXP_ADDR_W:0] exp_wr_ptr;
  logic      [  EXP_ADDR_W:0] exp_inuse;
  logic      [  EXP_ADDR_W:0] exp_used;
  logic                       exp_take;
  logic                       exp_room_r;

  // normal queue
  logic      [  NRM_DESC_W:0] nrm_head_r;
  logic      [  NRM_DESC_W:0] nrm_tail_r;
  logic      [  NRM_ADDR_W:0] nrm_wr_ptr_r;
  logic      [  NRM_ADDR_W:0] nrm_rd_ptr_r;
  logic      [  NRM_DESC_W:0] nrm_count;
  logic                       nrm_push_ok;
  logic                       nrm_take;
  nrm_desc_t                  nrm_head_desc;
  logic      [  NRM_ADDR_W:0] nrm_inuse;
  logic      [  NRM_ADDR_W:0] nrm_used;
  logic                       nrm_room_r;

  // choice and reader
  logic                       queued_r;
  logic                       req_pending_r;
  logic                       choose;
  reader_e                    rstate_r;
  kind_e                      kind_r;
  logic      [EXP_DESC_W-1:0] cur_entry_r;
  logic      [  NRM_ADDR_W:0] cur_start_r;
  logic                       cur_rct_r;
  logic      [WORD_IDX_W-1:0] last_k_r;
  logic      [WORD_IDX_W-1:0] lanid_k_r;
  logic      [           2:0] lanid_lane_r;
  logic      [           2:0] last_bytes_m1_r;
  logic      [WORD_IDX_W-1:0] rd_k_r;
  logic                       cut_ok;
  logic                       issue;
  logic                       exp_rd;
  logic                       nrm_rd;
  logic                       ret_valid_r;
  logic      [WORD_IDX_W-1:0] ret_k_r;
  logic                       ret_last_r;
  logic      [          63:0] exp_rdata;
  logic      [          63:0] nrm_rdata;
  logic      [          63:0] ret_data;
  logic                       out_valid_r;
  tx_word_t                   out_r;
  logic                       started_r;
  logic                       frame_ts_req_r;
  logic      [  TS_TAG_W-1:0] frame_tag_r;
  logic      [    FLEN_W-1:0] setup_len;
  logic      [    FLEN_W-1:0] lanid_pos;

  // ===========================================================================
  // Flags and LAN state
  // ===========================================================================

  tbr_tx_port_state u_state (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_req_toggle     (i_req_toggle),
      .i_sfd_toggle     (i_sfd_toggle),
      .i_underrun_toggle(i_underrun_toggle),
      .i_clk_toggle     (i_clk_toggle),
      .i_tx_rst_n       (i_tx_rst_n),
      .i_fifo_flush     (i_fifo_flush),
      .o_fifo_rst_n     (o_fifo_rst_n),
      .o_up             (up),
      .o_down           (o_down),
      .o_flush          (flush),
      .o_clk_alive      (o_clk_alive),
      .o_request        (request),
      .o_sfd            (o_sfd),
      .o_underrun       (o_underrun)
  );

  assign o_up = up;

  // ===========================================================================
  // Express queue and buffer
  // ===========================================================================

  tbr_tx_exp_queue u_exp_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_push       (i_exp_push),
      .i_push_length(i_exp_push_length),
      .i_push_pub   (i_exp_push_pub),
      .i_push_stale (i_exp_push_stale),
      .o_tail       (o_exp_tail),
      .o_wr_ptr     (exp_wr_ptr),
      .i_cancel_r   (i_cancel_r),
      .o_cancel_hit (o_cancel_hit),
      .i_take       (exp_take),
      .o_found      (exp_found),
      .o_entry      (exp_entry),
      .i_pick       (cur_entry_r),
      .o_pick_start (exp_pick_start),
      .o_pick_length(exp_pick_length),
      .o_full       (exp_full),
      .o_used_start (exp_used_start)
  );

  assign o_exp_wr_ptr = exp_wr_ptr[EXP_ADDR_W-1:0];

  tbr_ram_sp #(
      .DEPTH(EXP_WORDS),
      .WIDTH(64)
  ) u_exp_buf (
      .i_clk  (i_clk),
      .i_en   (i_exp_we || exp_rd),
      .i_we   (i_exp_we),
      .i_addr (i_exp_we ? i_exp_addr : EXP_ADDR_W'(cur_start_r + (NRM_ADDR_W + 1)'(rd_k_r))),
      .i_wdata(i_exp_wdata),
      .o_rdata(exp_rdata)
  );

  // ===========================================================================
  // Normal queue and buffer
  // ===========================================================================

  assign nrm_count   = nrm_tail_r - nrm_head_r;
  assign nrm_push_ok = i_nrm_push && !flush && (nrm_count != (NRM_DESC_W + 1)'(NRM_DESC_N));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nrm_head_r   <= '0;
      nrm_tail_r   <= '0;
      nrm_wr_ptr_r <= '0;
      nrm_rd_ptr_r <= '0;
    end else if (flush) begin
      nrm_head_r   <= nrm_tail_r;
      nrm_rd_ptr_r <= nrm_wr_ptr_r;
    end else begin
      if (nrm_push_ok) begin
        nrm_tail_r   <= nrm_tail_r + 1'b1;
        nrm_wr_ptr_r <= nrm_wr_ptr_r + (NRM_ADDR_W + 1)'(words_of(i_nrm_desc.length));
      end
      if (nrm_take) nrm_head_r <= nrm_head_r + 1'b1;
      if (rstate_r == R_SETUP && kind_r == KIND_NRM) begin
        nrm_rd_ptr_r <= nrm_rd_ptr_r + (NRM_ADDR_W + 1)'(words_of(nrm_head_desc.length));
      end
    end
  end

  tbr_ram_1r1w #(
      .DEPTH(NRM_DESC_N),
      .WIDTH($bits(nrm_desc_t))
  ) u_nrm_desc (
      .i_clk    (i_clk),
      .i_wr_en  (nrm_push_ok),
      .i_wr_addr(nrm_tail_r[NRM_DESC_W-1:0]),
      .i_wr_data(i_nrm_desc),
      .i_rd_en  (nrm_take),
      .i_rd_addr(nrm_head_r[NRM_DESC_W-1:0]),
      .o_rd_data(nrm_head_desc)
  );

  tbr_ram_sp #(
      .DEPTH(NRM_WORDS),
      .WIDTH(64)
  ) u_nrm_buf (
      .i_clk  (i_clk),
      .i_en   (i_nrm_we || nrm_rd),
      .i_we   (i_nrm_we),
      .i_addr (i_nrm_we ? i_nrm_addr : NRM_ADDR_W'(cur_start_r + (NRM_ADDR_W + 1)'(rd_k_r))),
      .i_wdata(i_nrm_wdata),
      .o_rdata(nrm_rdata)
  );

  assign o_nrm_wr_ptr = nrm_wr_ptr_r[NRM_ADDR_W-1:0];

  // ===========================================================================
  // Buffer room
  // ===========================================================================

  // a frame being read keeps its words until its last word has been read
  always_comb begin
    exp_inuse = exp_used_start;
    if (rstate_r == R_SETUP && kind_r == KIND_EXP) exp_inuse = exp_pick_start;
    else if (rstate_r == R_RUN && kind_r == KIND_EXP) exp_inuse = cur_start_r[EXP_ADDR_W:0];
  end

  assign nrm_inuse = (rstate_r != R_IDLE && kind_r == KIND_NRM) ? cur_start_r : nrm_rd_ptr_r;
  assign exp_used  = exp_wr_ptr - exp_inuse;
  assign nrm_used  = nrm_wr_ptr_r - nrm_inuse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_room_r <= 1'b0;
      nrm_room_r <= 1'b0;
    end else begin
      exp_room_r <= up && !exp_full && (exp_used <= (EXP_ADDR_W + 1)'(EXP_WORDS - EXP_WORDS_MAX));
      nrm_room_r <= up && (nrm_count < (NRM_DESC_W + 1)'(NRM_DESC_N)) &&
                    (nrm_used <= (NRM_ADDR_W + 1)'(NRM_WORDS - NRM_WORDS_MAX));
    end
  end

  assign o_exp_room = exp_room_r;
  assign o_nrm_room = nrm_room_r;

  // ===========================================================================
  // Frame-queued level and next-frame request
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) queued_r <= 1'b0;
    else queued_r <= !flush && (exp_found || (nrm_count != '0));
  end

  assign o_queued = queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pending_r <= 1'b0;
    end else if (flush || choose) begin
      req_pending_r <= 1'b0;
    end else if (request) begin
      req_pending_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Choice
  // ===========================================================================

  assign choose   = req_pending_r && !flush && (rstate_r == R_IDLE) && !out_valid_r;
  assign exp_take = choose && exp_found;
  assign nrm_take = choose && !exp_found && (nrm_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (i_exp_push && !flush) begin
      started_r <= 1'b0;
    end else if (exp_take && i_build_active && (exp_entry == i_build_entry)) begin
      started_r <= 1'b1;
    end
  end

  assign o_started = started_r;

  // an express frame's start and length are read in setup, by entry
  always_ff @(posedge i_clk) begin
    if (choose) begin
      kind_r      <= exp_found ? KIND_EXP : ((nrm_count != '0) ? KIND_NRM : KIND_NONE);
      cur_entry_r <= exp_entry;
      cur_start_r <= nrm_rd_ptr_r;
    end else if (rstate_r == R_SETUP && kind_r == KIND_EXP) begin
      cur_start_r <= (NRM_ADDR_W + 1)'(exp_pick_start);
    end
  end

  // ===========================================================================
  // Reader
  // ===========================================================================

  assign setup_len = (kind_r == KIND_EXP) ? exp_pick_length : nrm_head_desc.length;
  assign lanid_pos = setup_len - FLEN_W'(4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rstate_r <= R_IDLE;
    end else if (flush) begin
      rstate_r <= R_IDLE;
    end else begin
      case (rstate_r)
        R_IDLE:  if (choose) rstate_r <= R_SETUP;
        R_SETUP: rstate_r <= (kind_r == KIND_NONE) ? R_IDLE : R_RUN;
        default: if (ret_valid_r && ret_last_r) rstate_r <= R_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (rstate_r == R_SETUP) begin
      cur_rct_r       <= (kind_r == KIND_EXP) || nrm_head_desc.rct;
      last_k_r        <= words_of(setup_len) - 1'b1;
      lanid_k_r       <= WORD_IDX_W'(lanid_pos >> 3);
      lanid_lane_r    <= lanid_pos[2:0];
      last_bytes_m1_r <= 3'(setup_len - FLEN_W'(1));
      if (kind_r != KIND_NONE) begin
        frame_ts_req_r <= (kind_r == KIND_NRM) && nrm_head_desc.ts_req;
        frame_tag_r    <= nrm_head_desc.tag;
      end
    end
  end

  assign o_frame_ts_req = frame_ts_req_r;
  assign o_frame_tag = frame_tag_r;
  assign o_fragment = (rstate_r == R_SETUP) && (kind_r == KIND_NONE) && !flush;

  // a word under construction by the builder is read only once written
  assign cut_ok = !((kind_r == KIND_EXP) && i_build_active && (i_build_entry == cur_entry_r)) ||
                  (rd_k_r < i_build_words);

  assign issue  = (rstate_r == R_RUN) && !flush && !i_even && (rd_k_r <= last_k_r) &&
                  (!out_valid_r || i_fifo_ready) && cut_ok;
  assign exp_rd = issue && (kind_r == KIND_EXP);
  assign nrm_rd = issue && (kind_r == KIND_NRM);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_k_r      <= '0;
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= issue;
      if (rstate_r == R_SETUP) rd_k_r <= '0;
      else if (issue) rd_k_r <= rd_k_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      ret_k_r    <= rd_k_r;
      ret_last_r <= (rd_k_r == last_k_r);
    end
  end

  // LanId nibble of the RCT
  always_comb begin
    ret_data = (kind_r == KIND_EXP) ? exp_rdata : nrm_rdata;
    if (cur_rct_r && (ret_k_r == lanid_k_r)) begin
      ret_data[8*lanid_lane_r+4+:4] = LAN_ID;
    end
  end

  // ===========================================================================
  // FIFO feed
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (flush) begin
      out_valid_r <= 1'b0;
    end else if (ret_valid_r || o_fragment) begin
      out_valid_r <= 1'b1;
    end else if (i_fifo_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_fragment) begin
      out_r <= '{none: 1'b1, last: 1'b1, bytes_m1: 3'd0, data: '0};
    end else if (ret_valid_r) begin
      out_r <= '{
          none: 1'b0,
          last: ret_last_r,
          bytes_m1: ret_last_r ? last_bytes_m1_r : 3'd7,
          data: ret_data
      };
    end
  end

  assign o_fifo_valid = out_valid_r;
  assign o_fifo_data  = out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // writers use even cycles, the reader odd ones
  a_exp_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_exp_we && exp_rd));

  a_nrm_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_nrm_we && nrm_rd));

  a_nrm_write_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nrm_we |-> i_even);

  // a returning word always finds the output stage free
  a_out_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ret_valid_r || o_fragment) |-> (!out_valid_r || i_fifo_ready));

  // a request is served in the cycle after it has passed the synchronizer
  a_req_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_pending_r && !flush) |-> choose);

  // the buffers never overflow
  a_exp_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exp_used <= (EXP_ADDR_W + 1)'(EXP_WORDS));

  a_nrm_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nrm_used <= (NRM_ADDR_W + 1)'(NRM_WORDS));

  // the slot of a taken entry is not refilled before setup reads it
  a_pick_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (exp_take && i_exp_push && !flush) |-> (o_exp_tail != exp_entry));

  // pushes only reach a LAN with room
  a_nrm_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_nrm_push && !flush) |-> (nrm_count != (NRM_DESC_W + 1)'(NRM_DESC_N)));
`endif

endmodule
