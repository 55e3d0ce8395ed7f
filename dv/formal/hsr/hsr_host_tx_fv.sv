// =============================================================================
// hsr_host_tx_fv.sv : proof harness of the host transmit buffers
// =============================================================================

// tbr_hsr_host_tx runs with buffers of 8 words, host frames of 2 to 8 bytes
// (one or two words) and a distance limit of 4 frames. The AXI4-Stream
// source is free within the hold rule: any frame length, tkeep, express bit
// and stamp fields, any gap. Both ports' up levels and all four ready inputs
// are free.
//
// The harness keeps its own count of the frames stored, by the size rules,
// and checks the store and drop events against it. One stored frame is
// chosen freely when it is stored; it must take the count as its sequence
// number. On each port that was up when it was stored and has stayed up, the
// chosen frame must then be offered once, on the stream of its buffer, with
// its descriptor and the words its length gives; no frame stored after it may
// be offered on that stream before its eof word is taken, and none stored
// before it after its sof word. While it waits for a port, fewer than 4
// frames are stored after it, so the two copies of a frame leave within 4
// frames of each other. A frame is known on the egress streams by the
// sequence number of the descriptor offered with it.
module hsr_host_tx_fv
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
(
    input logic              clk,
    input logic              tvalid,
    input logic [       3:0] tkeep,
    input logic              tlast,
    input logic              express,
    input logic              ts_req,
    input logic [       1:0] ts_tag,
    input logic [PORT_N-1:0] up,
    input logic [PORT_N-1:0] exp_ready,
    input logic [PORT_N-1:0] nrm_ready,
    input logic              pick
);

  localparam int unsigned WORDS = 8;
  localparam int unsigned BYTES_MIN = 2;
  localparam int unsigned BYTES_MAX = 8;
  localparam int unsigned UNSENT_MAX = 4;
  localparam int unsigned BUF_N = 2;
  localparam int unsigned BUF_EXP = 0;
  localparam int unsigned BUF_NRM = 1;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // ===========================================================================
  // Host stream
  // ===========================================================================

  hsr_tx_user_t       user;
  logic               tready;
  logic               wait_r = 1'b0;
  logic         [3:0] wait_keep_r;
  logic               wait_last_r;
  hsr_tx_user_t       wait_user_r;

  always_comb begin
    user         = '0;
    user.express = express;
    user.ts_req  = ts_req;
    user.ts_tag  = TS_TAG_W'(ts_tag);
  end

  always_ff @(posedge clk) begin
    wait_r      <= rst_n && tvalid && !tready;
    wait_keep_r <= tkeep;
    wait_last_r <= tlast;
    wait_user_r <= user;
  end

  // a beat that waits is held unchanged
  always_comb begin
    if (init) assume (!tvalid);
    if (wait_r)
      assume (tvalid && (tkeep == wait_keep_r) && (tlast == wait_last_r) && (user == wait_user_r));
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic            [PORT_N-1:0] exp_queued;
  logic            [PORT_N-1:0] exp_valid;
  hsr_word_t       [PORT_N-1:0] exp_word;
  hsr_local_desc_t [PORT_N-1:0] exp_desc;
  logic            [PORT_N-1:0] nrm_queued;
  logic            [PORT_N-1:0] nrm_valid;
  hsr_word_t       [PORT_N-1:0] nrm_word;
  hsr_local_desc_t [PORT_N-1:0] nrm_desc;
  hsr_htx_count_t               count;

  tbr_hsr_host_tx #(
      .EXP_WORDS  (WORDS),
      .NRM_WORDS  (WORDS),
      .BYTES_MIN  (BYTES_MIN),
      .BYTES_MAX  (BYTES_MAX),
      .UNSENT_MAX (UNSENT_MAX),
      .MACRO_WORDS(WORDS)
  ) u_htx (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_axis_tvalid(tvalid),
      .o_axis_tready(tready),
      .i_axis_tdata ('0),
      .i_axis_tkeep (tkeep),
      .i_axis_tlast (tlast),
      .i_axis_tuser (user),
      .i_up         (up),
      .o_exp_queued (exp_queued),
      .o_exp_valid  (exp_valid),
      .o_exp_word   (exp_word),
      .o_exp_desc   (exp_desc),
      .i_exp_ready  (exp_ready),
      .o_nrm_queued (nrm_queued),
      .o_nrm_valid  (nrm_valid),
      .o_nrm_word   (nrm_word),
      .o_nrm_desc   (nrm_desc),
      .i_nrm_ready  (nrm_ready),
      .o_exp_fill   (),
      .o_nrm_fill   (),
      .o_unsent     (),
      .o_count      (count)
  );

  // streams by buffer
  logic            [BUF_N-1:0][PORT_N-1:0] queued;
  logic            [BUF_N-1:0][PORT_N-1:0] valid;
  hsr_word_t       [BUF_N-1:0][PORT_N-1:0] word;
  hsr_local_desc_t [BUF_N-1:0][PORT_N-1:0] desc;
  logic            [BUF_N-1:0][PORT_N-1:0] ready;

  assign queued = {nrm_queued, exp_queued};
  assign valid  = {nrm_valid, exp_valid};
  assign word   = {nrm_word, exp_word};
  assign desc   = {nrm_desc, exp_desc};
  assign ready  = {nrm_ready, exp_ready};

  // ===========================================================================
  // Reference: frames by the size rules, numbered as they are stored
  // ===========================================================================

  logic                         beat;
  logic                         in_frame_r = 1'b0;
  logic         [          1:0] words_r = '0;
  hsr_tx_user_t                 frame_user_r;
  logic         [          2:0] last_bytes;
  logic         [    LEN_W-1:0] length;
  logic                         size_ok;

  logic                         end_r = 1'b0;
  logic                         end_ok_r = 1'b0;
  logic         [    LEN_W-1:0] end_length_r;
  hsr_tx_user_t                 end_user_r;
  logic                         store_now;
  logic         [HSR_SEQ_W-1:0] count_r = '0;

  assign beat = rst_n && tvalid && tready;

  always_comb begin
    case (tkeep)
      4'b0001: last_bytes = 3'd1;
      4'b0011: last_bytes = 3'd2;
      4'b0111: last_bytes = 3'd3;
      4'b1111: last_bytes = 3'd4;
      default: last_bytes = 3'd0;
    endcase
  end

  // words_r counts the words before the last one, up to two
  assign length = LEN_W'({words_r, 2'b00}) + LEN_W'(last_bytes);
  assign size_ok   = (last_bytes != '0) && (words_r <= 2'd1) && (length >= LEN_W'(BYTES_MIN)) &&
                     (length <= LEN_W'(BYTES_MAX));
  assign store_now = rst_n && end_r && end_ok_r;

  // the harness state follows the unit's reset, so a reset in any cycle of
  // an induction trace leaves both in their reset states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_r <= 1'b0;
      words_r    <= '0;
      end_ok_r   <= 1'b0;
      count_r    <= '0;
    end
    end_r <= beat && tlast;
    if (beat) begin
      if (!in_frame_r) frame_user_r <= user;
      in_frame_r <= !tlast;
      words_r    <= tlast ? '0 : ((words_r == 2'd2) ? 2'd2 : words_r + 1'b1);
    end
    if (beat && tlast) begin
      end_ok_r     <= size_ok;
      end_length_r <= length;
      end_user_r   <= in_frame_r ? frame_user_r : user;
    end
    if (store_now) count_r <= count_r + 1'b1;
  end

  // ===========================================================================
  // Reference: the chosen frame on each port
  // ===========================================================================

  localparam logic [HSR_SEQ_W-1:0] LATER_OLD = HSR_SEQ_W'(1 << (HSR_SEQ_W - 1));

  logic                            chosen_r = 1'b0;
  logic            [HSR_SEQ_W-1:0] chosen_seq_r;
  logic            [    LEN_W-1:0] chosen_length_r;
  hsr_tx_user_t                    chosen_user_r;
  logic            [HSR_SEQ_W-1:0] later_r = '0;
  logic            [   PORT_N-1:0] owed_r = '0;
  logic            [   PORT_N-1:0] started_r = '0;
  logic            [   PORT_N-1:0] done_r = '0;
  logic            [   PORT_N-1:0] taken_r = '0;

  logic                            track;
  logic            [    BUF_N-1:0] home;
  logic            [          1:0] chosen_words;
  logic            [          2:0] chosen_last;
  hsr_local_desc_t                 chosen_desc;
  logic            [   PORT_N-1:0] waiting;

  // the chosen frame is followed until its number could come round again
  assign track        = chosen_r && (later_r < LATER_OLD);
  assign home         = chosen_user_r.express ? 2'b01 : 2'b10;
  assign chosen_words = 2'((chosen_length_r + LEN_W'(3)) >> 2);
  assign chosen_last  = (chosen_length_r[1:0] == 2'd0) ? 3'd4 : {1'b0, chosen_length_r[1:0]};
  assign waiting      = owed_r & ~done_r;

  always_comb begin
    chosen_desc        = '0;
    chosen_desc.length = chosen_length_r;
    chosen_desc.ts_req = chosen_user_r.ts_req;
    chosen_desc.ts_tag = chosen_user_r.ts_tag;
    chosen_desc.seq    = chosen_seq_r;
  end

  // the word of the chosen frame each port takes next
  hsr_word_t [PORT_N-1:0] expect_word;

  always_comb begin
    for (int q = 0; q < PORT_N; q++) begin
      expect_word[q]        = '0;
      expect_word[q].sof    = !taken_r[q];
      expect_word[q].eof    = (2'(taken_r[q]) == (chosen_words - 1'b1));
      expect_word[q].nbytes = expect_word[q].eof ? chosen_last : 3'd4;
    end
  end

  logic [BUF_N-1:0][PORT_N-1:0] is_chosen;
  logic [BUF_N-1:0][PORT_N-1:0] is_later;
  logic [BUF_N-1:0][PORT_N-1:0] is_earlier;

  always_comb begin
    logic [HSR_SEQ_W-1:0] ahead;
    for (int b = 0; b < BUF_N; b++) begin
      for (int q = 0; q < PORT_N; q++) begin
        ahead            = desc[b][q].seq - chosen_seq_r;
        is_chosen[b][q]  = rst_n && track && valid[b][q] && (ahead == '0);
        is_later[b][q]   = track && valid[b][q] && home[b] && (ahead != '0) && !ahead[HSR_SEQ_W-1];
        is_earlier[b][q] = track && valid[b][q] && home[b] && ahead[HSR_SEQ_W-1];
      end
    end
  end

  // the chosen frame's word taken on its own stream
  logic [PORT_N-1:0] taken_chosen;

  always_comb begin
    for (int q = 0; q < PORT_N; q++) begin
      taken_chosen[q] = chosen_user_r.express ? (is_chosen[BUF_EXP][q] && ready[BUF_EXP][q]) :
                                                (is_chosen[BUF_NRM][q] && ready[BUF_NRM][q]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_r <= 1'b0;
      later_r  <= '0;
      owed_r   <= '0;
    end else if (store_now && !chosen_r && pick) begin
      chosen_r        <= 1'b1;
      chosen_seq_r    <= count_r;
      chosen_length_r <= end_length_r;
      chosen_user_r   <= end_user_r;
      owed_r          <= up;
    end else begin
      if (store_now && chosen_r && (later_r != LATER_OLD)) later_r <= later_r + 1'b1;
      // a port that goes down counts the frame as sent
      owed_r <= owed_r & up;
    end

    for (int q = 0; q < PORT_N; q++) begin
      if (!rst_n || !chosen_r) begin
        started_r[q] <= 1'b0;
        taken_r[q]   <= 1'b0;
        done_r[q]    <= 1'b0;
      end else if (taken_chosen[q]) begin
        started_r[q] <= 1'b1;
        taken_r[q]   <= 1'b1;
        if (expect_word[q].eof) done_r[q] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic                          events_ok;
  logic [ BUF_N-1:0][PORT_N-1:0] chosen_ok;
  logic [ BUF_N-1:0][PORT_N-1:0] later_ok;
  logic [ BUF_N-1:0][PORT_N-1:0] earlier_ok;
  logic [PORT_N-1:0]             distance_ok;
  logic [PORT_N-1:0]             queued_ok;

  // a frame is stored, and takes a number, exactly when the size rules keep it
  assign events_ok = (count.tx_stored == store_now) &&
                     (count.tx_drop_size == (end_r && !end_ok_r)) && (u_htx.desc.seq == count_r);

  always_comb begin
    for (int b = 0; b < BUF_N; b++) begin
      for (int q = 0; q < PORT_N; q++) begin
        // offered on its own buffer's stream to a port that still needs it,
        // word by word, with its descriptor
        chosen_ok[b][q]  = !is_chosen[b][q] ||
            (home[b] && waiting[q] && (word[b][q][37:32] == expect_word[q][37:32]) &&
             (desc[b][q] == chosen_desc));
        // no later frame before its eof word, no earlier one after its sof word
        later_ok[b][q] = !is_later[b][q] || !waiting[q];
        earlier_ok[b][q] = !is_earlier[b][q] || !started_r[q];
      end
    end
    for (int q = 0; q < PORT_N; q++) begin
      distance_ok[q] = !(track && waiting[q]) || (later_r < HSR_SEQ_W'(UNSENT_MAX));
      queued_ok[q] = !(track && waiting[q] && up[q]) ||
          (chosen_user_r.express ? exp_queued[q] : nrm_queued[q]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (events_ok);
      assert (&chosen_ok);
      assert (&later_ok);
      assert (&earlier_ok);
      assert (&distance_ok);
      assert (&queued_ok);
    end
  end

  // ===========================================================================
  // Inductive invariants: the intake, buffers and readers against the reference
  // ===========================================================================

  // They reach into the unit by hierarchical names. The chosen frame's
  // descriptor slot is noted when it is stored.
  localparam int unsigned DESC_N = UNSENT_MAX;
  localparam int unsigned DESC_W = $clog2(DESC_N);
  localparam int unsigned IDX_W = DESC_W + 1;

  // intake states of the unit
  localparam logic [1:0] INTAKE_IDLE = 2'd0;
  localparam logic [1:0] INTAKE_DATA = 2'd1;
  localparam logic [1:0] INTAKE_END = 2'd2;

  logic            [BUF_N-1:0][ IDX_W-1:0]            stored_idx;
  logic            [BUF_N-1:0][ IDX_W-1:0]            head_idx;
  logic            [BUF_N-1:0]                        buf_free;
  hsr_local_desc_t [BUF_N-1:0][DESC_N-1:0]            desc_mem;
  logic            [BUF_N-1:0][PORT_N-1:0][IDX_W-1:0] fetch_idx;
  logic            [BUF_N-1:0][PORT_N-1:0][IDX_W-1:0] done_idx;
  logic            [BUF_N-1:0][PORT_N-1:0]            active;
  logic            [BUF_N-1:0][PORT_N-1:0][      1:0] left;
  logic            [BUF_N-1:0][PORT_N-1:0]            first;
  logic            [BUF_N-1:0][PORT_N-1:0][      2:0] last_nbytes;
  logic            [BUF_N-1:0][PORT_N-1:0]            flight;
  hsr_word_t       [BUF_N-1:0][PORT_N-1:0]            flight_word;
  hsr_word_t       [BUF_N-1:0][PORT_N-1:0][      1:0] out_mem;
  logic            [BUF_N-1:0][PORT_N-1:0][      1:0] out_count;
  logic            [BUF_N-1:0][PORT_N-1:0]            out_head;
  logic            [BUF_N-1:0][PORT_N-1:0]            out_tail;

  assign stored_idx = {u_htx.u_nrm.stored_idx_r, u_htx.u_exp.stored_idx_r};
  assign head_idx   = {u_htx.u_nrm.head_idx_r, u_htx.u_exp.head_idx_r};
  assign buf_free   = {u_htx.u_nrm.free, u_htx.u_exp.free};
  assign desc_mem   = {u_htx.u_nrm.desc_r, u_htx.u_exp.desc_r};

  for (genvar q = 0; q < PORT_N; q++) begin : g_reader
    assign fetch_idx[BUF_EXP][q]   = u_htx.u_exp.g_port[q].u_reader.fetch_idx_r;
    assign done_idx[BUF_EXP][q]    = u_htx.u_exp.g_port[q].u_reader.done_idx_r;
    assign active[BUF_EXP][q]      = u_htx.u_exp.g_port[q].u_reader.active_r;
    assign left[BUF_EXP][q]        = u_htx.u_exp.g_port[q].u_reader.left_r;
    assign first[BUF_EXP][q]       = u_htx.u_exp.g_port[q].u_reader.first_r;
    assign last_nbytes[BUF_EXP][q] = u_htx.u_exp.g_port[q].u_reader.last_nbytes_r;
    assign flight[BUF_EXP][q]      = u_htx.u_exp.g_port[q].u_reader.flight_r;
    assign out_mem[BUF_EXP][q]     = u_htx.u_exp.g_port[q].u_reader.out_r;
    assign out_count[BUF_EXP][q]   = u_htx.u_exp.g_port[q].u_reader.out_count_r;
    assign out_head[BUF_EXP][q]    = u_htx.u_exp.g_port[q].u_reader.out_head_r;
    assign out_tail[BUF_EXP][q]    = u_htx.u_exp.g_port[q].u_reader.out_tail_r;
    assign fetch_idx[BUF_NRM][q]   = u_htx.u_nrm.g_port[q].u_reader.fetch_idx_r;
    assign done_idx[BUF_NRM][q]    = u_htx.u_nrm.g_port[q].u_reader.done_idx_r;
    assign active[BUF_NRM][q]      = u_htx.u_nrm.g_port[q].u_reader.active_r;
    assign left[BUF_NRM][q]        = u_htx.u_nrm.g_port[q].u_reader.left_r;
    assign first[BUF_NRM][q]       = u_htx.u_nrm.g_port[q].u_reader.first_r;
    assign last_nbytes[BUF_NRM][q] = u_htx.u_nrm.g_port[q].u_reader.last_nbytes_r;
    assign flight[BUF_NRM][q]      = u_htx.u_nrm.g_port[q].u_reader.flight_r;
    assign out_mem[BUF_NRM][q]     = u_htx.u_nrm.g_port[q].u_reader.out_r;
    assign out_count[BUF_NRM][q]   = u_htx.u_nrm.g_port[q].u_reader.out_count_r;
    assign out_head[BUF_NRM][q]    = u_htx.u_nrm.g_port[q].u_reader.out_head_r;
    assign out_tail[BUF_NRM][q]    = u_htx.u_nrm.g_port[q].u_reader.out_tail_r;
    for (genvar b = 0; b < BUF_N; b++) begin : g_flight
      always_comb begin
        flight_word[b][q] = '0;
        if (b == BUF_EXP) begin
          flight_word[b][q].sof    = u_htx.u_exp.g_port[q].u_reader.flight_sof_r;
          flight_word[b][q].eof    = u_htx.u_exp.g_port[q].u_reader.flight_eof_r;
          flight_word[b][q].nbytes = u_htx.u_exp.g_port[q].u_reader.flight_nbytes_r;
        end else begin
          flight_word[b][q].sof    = u_htx.u_nrm.g_port[q].u_reader.flight_sof_r;
          flight_word[b][q].eof    = u_htx.u_nrm.g_port[q].u_reader.flight_eof_r;
          flight_word[b][q].nbytes = u_htx.u_nrm.g_port[q].u_reader.flight_nbytes_r;
        end
      end
    end
  end

  // words taken of the frame at the head of each stream
  logic [BUF_N-1:0][PORT_N-1:0][1:0] pos_r = '0;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUF_N; b++) begin
      for (int q = 0; q < PORT_N; q++) begin
        if (!rst_n || !up[q]) pos_r[b][q] <= '0;
        else if (valid[b][q] && ready[b][q])
          pos_r[b][q] <= word[b][q].eof ? 2'd0 : pos_r[b][q] + 1'b1;
      end
    end
  end

  // the chosen frame's descriptor slot, while the unit holds it
  logic [IDX_W-1:0] chosen_idx_r;
  logic             chosen_in_r = 1'b0;
  logic [      0:0] home_idx;

  assign home_idx = chosen_user_r.express ? 1'(BUF_EXP) : 1'(BUF_NRM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_in_r <= 1'b0;
    end else if (store_now && !chosen_r && pick) begin
      chosen_idx_r <= end_user_r.express ? u_htx.u_exp.stored_idx_r : u_htx.u_nrm.stored_idx_r;
      chosen_in_r  <= 1'b1;
    end else if (chosen_in_r && buf_free[home_idx] && (head_idx[home_idx] == chosen_idx_r)) begin
      chosen_in_r <= 1'b0;
    end
  end

  function automatic logic [2:0] words_of(input logic [LEN_W-1:0] bytes);
    return 3'((bytes + LEN_W'(3)) >> 2);
  endfunction

  function automatic logic [2:0] last_of(input logic [LEN_W-1:0] bytes);
    return (bytes[1:0] == 2'd0) ? 3'd4 : {1'b0, bytes[1:0]};
  endfunction

  // intake
  logic [1:0] intake_state;
  logic [9:0] intake_ok;

  assign intake_state = u_htx.u_intake.state_r;

  assign intake_ok = {
    (intake_state <= INTAKE_END),
    ((intake_state == INTAKE_END) == end_r) &&
      (!end_ok_r || ((end_length_r >= LEN_W'(BYTES_MIN)) && (end_length_r <= LEN_W'(BYTES_MAX)))),
    (in_frame_r == (words_r != '0)) && (words_r <= 2'd2),
    (!in_frame_r || (intake_state == INTAKE_DATA)),
    (!((intake_state == INTAKE_DATA) && !in_frame_r) ||
       (wait_r && (u_htx.u_intake.express_r == wait_user_r.express) &&
        (u_htx.u_intake.ts_req_r == wait_user_r.ts_req) &&
        (u_htx.u_intake.ts_tag_r == wait_user_r.ts_tag))),
    (!((intake_state == INTAKE_DATA) && in_frame_r) ||
       ((u_htx.u_intake.express_r == frame_user_r.express) &&
        (u_htx.u_intake.ts_req_r == frame_user_r.ts_req) &&
        (u_htx.u_intake.ts_tag_r == frame_user_r.ts_tag))),
    (!(intake_state == INTAKE_END) ||
       ((u_htx.u_intake.drop_r == !end_ok_r) &&
        (!end_ok_r || (u_htx.u_intake.length_r == end_length_r)) &&
        (u_htx.u_intake.express_r == end_user_r.express) &&
        (u_htx.u_intake.ts_req_r == end_user_r.ts_req) &&
        (u_htx.u_intake.ts_tag_r == end_user_r.ts_tag))),
    (!(intake_state == INTAKE_DATA) ||
       ((u_htx.u_intake.over_r == (words_r == 2'd2)) &&
        (u_htx.u_intake.beats_r == (words_r != '0)))),
    (!u_htx.u_intake.tready_r || ((intake_state == INTAKE_DATA) && u_htx.slot_r[0])),
    (!u_htx.u_intake.write_r || !u_htx.slot_r[0])
  };

  // each buffer's oldest number, one cycle behind its head
  localparam int unsigned DIST_W = $clog2(UNSENT_MAX) + 1;

  logic [BUF_N-1:0][DIST_W-1:0] oldest_seq;
  logic [BUF_N-1:0]             free_d;
  logic [BUF_N-1:0]             oldest_ok;
  logic                         store_d_r = 1'b0;

  always_ff @(posedge clk) store_d_r <= store_now;

  assign oldest_seq = {u_htx.u_nrm.oldest_seq_r, u_htx.u_exp.oldest_seq_r};
  assign free_d     = {u_htx.u_nrm.free_r, u_htx.u_exp.free_r};

  always_comb begin
    logic [IDX_W-1:0] last_head;
    for (int b = 0; b < BUF_N; b++) begin
      last_head = head_idx[b] - IDX_W'(free_d[b]);
      oldest_ok[b] = (last_head != stored_idx[b]) ?
          (oldest_seq[b] == desc_mem[b][last_head[DESC_W-1:0]].seq[DIST_W-1:0]) :
          (oldest_seq[b] == DIST_W'(count_r - HSR_SEQ_W'(store_d_r)));
    end
  end

  // buffers: the held descriptors, and the one freed last cycle that the
  // oldest number still shows, in store order and numbered below the count;
  // no number is held by both buffers. Each number is taken as its distance
  // below the count, found by comparing with the count less 1 to UNSENT_MAX,
  // which keeps the solver away from chains of wide subtractions.
  localparam int unsigned BEHIND_W = $clog2(UNSENT_MAX + 1);

  logic [UNSENT_MAX:1][HSR_SEQ_W-1:0]               count_less;
  logic [   BUF_N-1:0][   DESC_N-1:0][BEHIND_W-1:0] behind;
  logic [   BUF_N-1:0][     DESC_N:0]               buf_ok;
  logic                                             unique_ok;

  always_comb begin
    for (int k = 1; k <= UNSENT_MAX; k++) count_less[k] = count_r - HSR_SEQ_W'(k);
    for (int b = 0; b < BUF_N; b++) begin
      for (int d = 0; d < DESC_N; d++) begin
        behind[b][d] = '0;
        for (int k = UNSENT_MAX; k >= 1; k--) begin
          if (desc_mem[b][d].seq == count_less[k]) behind[b][d] = BEHIND_W'(k);
        end
      end
    end
  end

  always_comb begin
    logic [   IDX_W-1:0] start;
    logic [   IDX_W-1:0] span;
    logic [   IDX_W-1:0] e;
    logic [BEHIND_W-1:0] k;
    logic [BEHIND_W-1:0] k_prev;
    logic                held;
    for (int b = 0; b < BUF_N; b++) begin
      start        = head_idx[b] - IDX_W'(free_d[b]);
      span         = stored_idx[b] - start;
      buf_ok[b][0] = (span <= IDX_W'(DESC_N)) && (!free_d[b] || (span != '0));
      for (int i = 0; i < DESC_N; i++) begin
        e = start + IDX_W'(i);
        held = (IDX_W'(i) >= IDX_W'(free_d[b]));
        k = behind[b][e[DESC_W-1:0]];
        k_prev = behind[b][DESC_W'(e-1'b1)];
        buf_ok[b][i+1] = (IDX_W'(i) >= span) ||
            ((desc_mem[b][e[DESC_W-1:0]].length >= LEN_W'(BYTES_MIN)) &&
             (desc_mem[b][e[DESC_W-1:0]].length <= LEN_W'(BYTES_MAX)) &&
             (k != '0) &&
             ((intake_state == INTAKE_IDLE) || (k < BEHIND_W'(UNSENT_MAX))) &&
             ((i == 0) || (k < k_prev)) &&
             (!(held && track && (b != home_idx)) || (HSR_SEQ_W'(k) != (later_r + 1'b1))) &&
             (!(held && track && (b == home_idx) && !chosen_in_r) ||
              (HSR_SEQ_W'(k) <= later_r)));
      end
    end
  end

  always_comb begin
    logic [IDX_W-1:0] exp_e;
    logic [IDX_W-1:0] nrm_e;
    unique_ok = 1'b1;
    for (int i = 0; i < DESC_N; i++) begin
      for (int j = 0; j < DESC_N; j++) begin
        exp_e = head_idx[BUF_EXP] + IDX_W'(i);
        nrm_e = head_idx[BUF_NRM] + IDX_W'(j);
        if ((IDX_W'(i) < IDX_W'(stored_idx[BUF_EXP] - head_idx[BUF_EXP])) &&
            (IDX_W'(j) < IDX_W'(stored_idx[BUF_NRM] - head_idx[BUF_NRM]))) begin
          unique_ok = unique_ok && (behind[BUF_EXP][exp_e[DESC_W-1:0]] !=
                                    behind[BUF_NRM][nrm_e[DESC_W-1:0]]);
        end
      end
    end
  end

  // readers: the words on their way are the next words of the frames from
  // the head of the stream, with the flags their lengths give
  logic [BUF_N-1:0][PORT_N-1:0][7:0] reader_ok;

  always_comb begin
    logic      [IDX_W-1:0] frames_n;
    logic      [IDX_W-1:0] f;
    logic      [      2:0] p;
    logic      [      3:0] sum;
    logic      [      2:0] n_words;
    logic      [      2:0] fetch_words;
    logic                  chain_ok;
    hsr_word_t             w;
    hsr_word_t             seen        [3];
    logic      [      1:0] seen_n;
    for (int b = 0; b < BUF_N; b++) begin
      for (int q = 0; q < PORT_N; q++) begin
        frames_n    = fetch_idx[b][q] - done_idx[b][q];
        fetch_words = words_of(desc_mem[b][DESC_W'(fetch_idx[b][q]-1'b1)].length);
        sum         = '0;
        for (int j = 0; j < 3; j++) begin
          f = done_idx[b][q] + IDX_W'(j);
          if (IDX_W'(j) < frames_n) sum = sum + 4'(words_of(desc_mem[b][f[DESC_W-1:0]].length));
        end
        seen[0] = out_mem[b][q][out_head[b][q]];
        seen[1] = out_mem[b][q][!out_head[b][q]];
        seen[2] = '0;
        seen_n  = out_count[b][q];
        if (flight[b][q]) begin
          seen[seen_n] = flight_word[b][q];
          seen_n       = seen_n + 1'b1;
        end
        f        = done_idx[b][q];
        p        = 3'(pos_r[b][q]);
        chain_ok = 1'b1;
        for (int j = 0; j < 3; j++) begin
          n_words = words_of(desc_mem[b][f[DESC_W-1:0]].length);
          w       = seen[j];
          if (2'(j) < seen_n) begin
            chain_ok = chain_ok && (w.sof == (p == '0)) && (w.eof == (p == (n_words - 1'b1))) &&
                (w.nbytes == (w.eof ? last_of(desc_mem[b][f[DESC_W-1:0]].length) : 3'd4)) &&
                ((j == 2) || !w.stomp);
            if (w.eof) begin
              f = f + 1'b1;
              p = '0;
            end else begin
              p = p + 1'b1;
            end
          end
        end
        reader_ok[b][q] = {
          (frames_n <= (stored_idx[b] - done_idx[b][q])),
          ((done_idx[b][q] - head_idx[b]) <= (stored_idx[b] - head_idx[b])),
          ((out_count[b][q] <= 2'd2) && !(flight[b][q] && (out_count[b][q] == 2'd2)) &&
             (out_tail[b][q] == (out_head[b][q] ^ out_count[b][q][0]))),
          (!active[b][q] || ((frames_n != '0) && (left[b][q] != '0) &&
                               (3'(left[b][q]) <= fetch_words) &&
                               (first[b][q] == (3'(left[b][q]) == fetch_words)) &&
                               (last_nbytes[b][q] ==
                                last_of(
            desc_mem[b][DESC_W'(fetch_idx[b][q]-1'b1)].length
          )))),
          (frames_n <= IDX_W'(3)),
          ((sum - 4'(pos_r[b][q]) - (active[b][q] ? 4'(left[b][q]) : 4'd0)) == 4'(seen_n)),
          ((frames_n == '0) ? (pos_r[b][q] == '0) : (3'(pos_r[b][q]) < words_of(
            desc_mem[b][done_idx[b][q][DESC_W-1:0]].length
          ))),
          chain_ok
        };
      end
    end
  end

  // the chosen frame in its buffer and in each reader
  logic [PORT_N-1:0][6:0] chosen_place_ok;
  logic [       2:0]      chosen_held_ok;

  always_comb begin
    logic [IDX_W-1:0] c_off;
    logic [IDX_W-1:0] d_off;
    logic [IDX_W-1:0] held_n;
    held_n = stored_idx[home_idx] - head_idx[home_idx];
    c_off = chosen_idx_r - head_idx[home_idx];
    chosen_held_ok = {
      (!chosen_in_r || (track && (c_off < held_n) && (later_r < HSR_SEQ_W'(UNSENT_MAX)) &&
                          (desc_mem[home_idx][chosen_idx_r[DESC_W-1:0]] == chosen_desc))),
      (!track || (count_r == (chosen_seq_r + later_r + 1'b1))) && (later_r <= LATER_OLD) &&
        (chosen_r || ((later_r == '0) && !chosen_in_r && (owed_r == '0) && (started_r == '0) &&
                      (taken_r == '0) && (done_r == '0))),
      (!(track && (|waiting) && (intake_state != INTAKE_IDLE)) ||
         (later_r <= HSR_SEQ_W'(UNSENT_MAX - 2)))
    };
    for (int q = 0; q < PORT_N; q++) begin
      d_off = done_idx[home_idx][q] - head_idx[home_idx];
      chosen_place_ok[q] = {
        (!(track && waiting[q]) || (chosen_in_r && (d_off <= c_off))),
        (!(track && waiting[q] && (d_off == c_off)) || (pos_r[home_idx][q] == 2'(taken_r[q]))),
        (!(track && waiting[q] && (d_off != c_off)) || (!started_r[q] && !taken_r[q])),
        (!(chosen_in_r && started_r[q]) || (d_off >= c_off)),
        (!(chosen_in_r && (done_r[q] || !owed_r[q])) || (d_off > c_off)),
        (!done_r[q] || started_r[q]),
        (!taken_r[q] || started_r[q] || done_r[q])
      };
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (&oldest_ok);
      assert (unique_ok);
      assert (&buf_ok);
      assert (&intake_ok);
      assert (&reader_ok);
      assert (&chosen_held_ok);
      assert (&chosen_place_ok);
    end
  end

`ifdef CHECK_REACH
  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // the chosen frame of two words has left on both ports
      cover (track && (done_r == 2'b11) && (chosen_words == 2'd2));
      // three later frames are stored while it waits for a port
      cover (track && (|waiting) && (later_r == 16'd3));
      // a frame dropped for its size, and the chosen one sent on one port
      // after the other port went down
      cover (count.tx_drop_size && chosen_r);
      cover (track && done_r[0] && !owed_r[1] && (chosen_words == 2'd2));
    end
  end
`endif

endmodule
