// =============================================================================
// tbr_tx_host.sv : host frame ingest into the normal buffers
// =============================================================================

module tbr_tx_host
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_even,

    // AXI4-Stream from the host
    input  logic                   i_axis_tvalid,
    output logic                   o_axis_tready,
    input  logic [AXIS_DATA_W-1:0] i_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_axis_tkeep,
    input  logic                   i_axis_tlast,
    input  logic [AXIS_USER_W-1:0] i_axis_tuser,

    // LAN state
    input logic [PORT_N-1:0]                 i_up,
    input logic [PORT_N-1:0]                 i_nrm_room,
    input logic [PORT_N-1:0][NRM_ADDR_W-1:0] i_nrm_wr_ptr,

    // sequence counter
    output logic        o_seq_take,
    input  logic [15:0] i_seq,

    // normal buffer writes and descriptor push
    output logic      [PORT_N-1:0]                 o_nrm_we,
    output logic      [PORT_N-1:0][NRM_ADDR_W-1:0] o_nrm_addr,
    output logic      [      63:0]                 o_nrm_wdata,
    output logic      [PORT_N-1:0]                 o_nrm_push,
    output nrm_desc_t                              o_nrm_desc,

    // events
    output logic o_queued,
    output logic o_error,
    output logic o_discard
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  typedef enum logic [2:0] {
    H_IDLE,
    H_DATA,
    H_DROP,
    H_TAIL_SETUP,
    H_TAIL,
    H_PUSH,
    H_WAIT
  } host_e;

  localparam int unsigned LAST_BEAT_START = HOST_TX_MAX + 2 - 4;

  host_e                                          state_r;
  logic                                           tready_r;
  host_tx_user_t                                  user;
  logic                                           no_rct_r;
  logic                                           ts_req_r;
  logic          [  TS_TAG_W-1:0]                 tag_r;
  logic          [    PORT_N-1:0]                 targets;
  logic          [    PORT_N-1:0]                 targets_r;
  logic          [    PORT_N-1:0][NRM_ADDR_W-1:0] start_r;
  logic                                           drop_error_r;
  logic          [    FLEN_W-1:0]                 count_r;
  logic          [          63:0]                 acc_r;
  logic          [          63:0]                 acc_nxt;
  logic                                           vlan_r;
  logic                                           beat;
  logic          [           2:0]                 last_bytes;
  logic          [    FLEN_W-1:0]                 total;
  logic                                           last_bad;

  logic          [    FLEN_W-1:0]                 len_r;
  logic          [    FLEN_W-1:0]                 pad_pos_r;
  logic          [    FLEN_W-1:0]                 frame_len_r;
  logic          [          11:0]                 lsdu_r;
  logic          [          15:0]                 seq_r;
  logic          [WORD_IDX_W-1:0]                 tail_k_r;
  logic          [WORD_IDX_W-1:0]                 last_k_r;
  logic          [          63:0]                 tail_word;

  logic                                           wr_valid_r;
  logic          [          63:0]                 wr_word_r;
  logic          [WORD_IDX_W-1:0]                 wr_k_r;
  logic                                           wr_now;
  logic                                           wr_free;
  logic                                           load_data;
  logic                                           load_tail;
  logic                                           word_slot;
  logic          [           1:0]                 wait_r;
  logic                                           error_r;
  logic                                           discard_r;

  assign user          = host_tx_user_t'(i_axis_tuser);
  assign targets       = user.lans & i_up;
  assign beat          = i_axis_tvalid && tready_r;
  assign o_axis_tready = tready_r;

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  always_comb begin
    case (i_axis_tkeep)
      4'b0001: last_bytes = 3'd1;
      4'b0011: last_bytes = 3'd2;
      4'b0111: last_bytes = 3'd3;
      4'b1111: last_bytes = 3'd4;
      default: last_bytes = 3'd0;
    endcase
  end

  assign last_bad = (last_bytes == 3'd0);
  assign total    = count_r + FLEN_W'(last_bytes);

  always_comb begin
    acc_nxt = acc_r;
    if (count_r[2]) acc_nxt[63:32] = i_axis_tdata;
    else acc_nxt[31:0] = i_axis_tdata;
  end

  // ===========================================================================
  // Frame control
  // ===========================================================================

  assign wr_now = wr_valid_r && i_even;
  assign wr_free = !wr_valid_r || wr_now;
  assign load_data = (state_r == H_DATA) && beat && !i_axis_tlast && count_r[2] &&
                     (count_r < FLEN_W'(LAST_BEAT_START));
  assign load_tail = (state_r == H_TAIL) && wr_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= H_IDLE;
      tready_r     <= 1'b0;
      count_r      <= '0;
      wait_r       <= '0;
      error_r      <= 1'b0;
      discard_r    <= 1'b0;
      drop_error_r <= 1'b0;
      tail_k_r     <= '0;
    end else begin
      error_r   <= 1'b0;
      discard_r <= 1'b0;
      case (state_r)
        H_IDLE: begin
          if (i_axis_tvalid) begin
            if (targets == '0) begin
              state_r      <= H_DROP;
              tready_r     <= 1'b1;
              drop_error_r <= 1'b0;
            end else if (&(~targets | i_nrm_room)) begin
              state_r  <= H_DATA;
              tready_r <= 1'b1;
              count_r  <= '0;
            end
          end
        end

        H_DATA: begin
          if (beat) begin
            if (i_axis_tlast) begin
              tready_r <= 1'b0;
              if (last_bad || total < FLEN_W'(HOST_TX_MIN) || total > FLEN_W'(HOST_TX_MAX)) begin
                state_r <= H_WAIT;
                wait_r  <= 2'd2;
                error_r <= 1'b1;
              end else begin
                state_r <= H_TAIL_SETUP;
              end
            end else if (count_r >= FLEN_W'(LAST_BEAT_START)) begin
              state_r      <= H_DROP;
              drop_error_r <= 1'b1;
            end else begin
              count_r <= count_r + FLEN_W'(4);
            end
          end
        end

        H_DROP: begin
          if (beat && i_axis_tlast) begin
            tready_r  <= 1'b0;
            state_r   <= H_WAIT;
            wait_r    <= 2'd2;
            error_r   <= drop_error_r;
            discard_r <= !drop_error_r;
          end
        end

        H_TAIL_SETUP: begin
          tail_k_r <= WORD_IDX_W'((len_r - FLEN_W'(1)) >> 3);
          state_r  <= H_TAIL;
        end

        H_TAIL: begin
          if (load_tail) begin
            tail_k_r <= tail_k_r + 1'b1;
            if (tail_k_r == last_k_r) state_r <= H_PUSH;
          end
        end

        H_PUSH: begin
          if (!wr_valid_r) begin
            state_r <= H_WAIT;
            wait_r  <= 2'd2;
          end
        end

        default: begin
          wait_r <= wait_r - 1'b1;
          if (wait_r == 2'd1) state_r <= H_IDLE;
        end
      endcase
    end
  end

  // frame fields
  always_ff @(posedge i_clk) begin
    if (state_r == H_IDLE && i_axis_tvalid) begin
      no_rct_r  <= user.no_rct;
      ts_req_r  <= user.ts_req;
      tag_r     <= user.ts_tag;
      targets_r <= targets;
      start_r   <= i_nrm_wr_ptr;
    end
    if (beat) begin
      acc_r <= acc_nxt;
      if (count_r == FLEN_W'(12))
        vlan_r <= (i_axis_tdata[15:0] == {VLAN_TPID[7:0], VLAN_TPID[15:8]});
      if (i_axis_tlast) len_r <= total;
    end
    if (state_r == H_TAIL_SETUP) begin
      pad_pos_r   <= pad_end(len_r);
      frame_len_r <= pad_end(len_r) + (no_rct_r ? FLEN_W'(0) : FLEN_W'(RCT_BYTES));
      lsdu_r      <= 12'(pad_end(len_r) + FLEN_W'(RCT_BYTES)) - (vlan_r ? 12'd18 : 12'd14);
      last_k_r    <= words_of(pad_end(len_r) + (no_rct_r ? FLEN_W'(0) : FLEN_W'(RCT_BYTES))) - 1'b1;
      seq_r       <= i_seq;
    end
  end

  assign o_seq_take = (state_r == H_TAIL_SETUP) && !no_rct_r;

  // ===========================================================================
  // Pad and RCT
  // ===========================================================================

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      logic [FLEN_W-1:0] pos;
      logic [       2:0] rct_idx;
      pos     = FLEN_W'({tail_k_r, 3'(lane)});
      rct_idx = 3'(pos - pad_pos_r);
      if (pos < len_r) begin
        tail_word[8*lane+:8] = acc_r[8*lane+:8];
      end else if (tail_src(pos, pad_pos_r, !no_rct_r) == SRC_RCT) begin
        tail_word[8*lane+:8] = rct_byte(seq_r, lsdu_r, rct_idx);
      end else begin
        tail_word[8*lane+:8] = 8'h00;
      end
    end
  end

  // ===========================================================================
  // Word register and buffer writes
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (load_data || load_tail) begin
      wr_valid_r <= 1'b1;
    end else if (wr_now) begin
      wr_valid_r <= 1'b0;
    end
  end

  // The word register loads in every second-word slot of H_DATA, beat or not,
  // so tvalid and tlast stay off its enable. Only wr_valid_r marks a real word,
  // and the slot never comes while a word still waits (a_word_kept).
  assign word_slot = (state_r == H_DATA) && count_r[2];

  always_ff @(posedge i_clk) begin
    if (word_slot || load_tail) begin
      wr_word_r <= (state_r == H_TAIL) ? tail_word : acc_nxt;
      wr_k_r    <= (state_r == H_TAIL) ? tail_k_r : WORD_IDX_W'(count_r >> 3);
    end
  end

  always_comb begin
    for (int lan = 0; lan < PORT_N; lan++) begin
      o_nrm_we[lan]   = wr_now && targets_r[lan];
      o_nrm_addr[lan] = start_r[lan] + NRM_ADDR_W'(wr_k_r);
      o_nrm_push[lan] = (state_r == H_PUSH) && !wr_valid_r && targets_r[lan] && i_up[lan];
    end
  end

  assign o_nrm_wdata       = wr_word_r;
  assign o_nrm_desc.length = frame_len_r;
  assign o_nrm_desc.rct    = !no_rct_r;
  assign o_nrm_desc.ts_req = ts_req_r;
  assign o_nrm_desc.tag    = tag_r;

  assign o_queued          = (o_nrm_push != '0);
  assign o_error           = error_r;
  assign o_discard         = discard_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a completed word always finds the word register free
  a_word_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (load_data || load_tail) |-> wr_free);

  // a waiting word is written before the word register loads again
  a_word_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (word_slot || load_tail) && wr_valid_r |-> wr_now);

  // tready falls with the last beat of every frame
  a_tready_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat && i_axis_tlast) |=> !o_axis_tready);

  // beats are only taken in the states that expect them
  a_beat_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat |-> (state_r == H_DATA || state_r == H_DROP));
`endif

endmodule
