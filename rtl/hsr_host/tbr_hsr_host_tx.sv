// =============================================================================
// tbr_hsr_host_tx.sv : HSR host transmit buffers shared by both ports
// =============================================================================

module tbr_hsr_host_tx
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
#(
    parameter int unsigned EXP_WORDS   = HOST_EXP_WORDS,
    parameter int unsigned NRM_WORDS   = HOST_NRM_WORDS,
    parameter int unsigned BYTES_MIN   = HSR_HOST_MIN,
    parameter int unsigned BYTES_MAX   = HSR_HOST_MAX,
    parameter int unsigned UNSENT_MAX  = HOST_UNSENT_MAX,
    parameter int unsigned MACRO_WORDS = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream from the host
    input  logic                   i_axis_tvalid,
    output logic                   o_axis_tready,
    input  logic [AXIS_DATA_W-1:0] i_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_axis_tkeep,
    input  logic                   i_axis_tlast,
    input  logic [AXIS_USER_W-1:0] i_axis_tuser,

    // local frames, indexed by the egress port
    input  logic            [PORT_N-1:0] i_up,
    output logic            [PORT_N-1:0] o_exp_queued,
    output logic            [PORT_N-1:0] o_exp_valid,
    output hsr_word_t       [PORT_N-1:0] o_exp_word,
    output hsr_local_desc_t [PORT_N-1:0] o_exp_desc,
    input  logic            [PORT_N-1:0] i_exp_ready,
    output logic            [PORT_N-1:0] o_nrm_queued,
    output logic            [PORT_N-1:0] o_nrm_valid,
    output hsr_word_t       [PORT_N-1:0] o_nrm_word,
    output hsr_local_desc_t [PORT_N-1:0] o_nrm_desc,
    input  logic            [PORT_N-1:0] i_nrm_ready,

    // status and events
    output logic           [HOST_EXP_FILL_W-1:0] o_exp_fill,
    output logic           [HOST_NRM_FILL_W-1:0] o_nrm_fill,
    output logic           [  HOST_UNSENT_W-1:0] o_unsent,
    output hsr_htx_count_t                       o_count
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int unsigned SLOT_W = 2;

  // the distance never passes UNSENT_MAX, so these low bits hold it
  localparam int unsigned DIST_W = $clog2(UNSENT_MAX) + 1;

  logic            [       SLOT_W-1:0] slot_r;
  logic                                write_slot;

  logic                                exp_start;
  logic                                nrm_start;
  logic                                express;
  logic                                write;
  logic            [             31:0] wdata;
  logic                                store;
  hsr_local_desc_t                     desc;
  logic                                drop;

  logic                                exp_room;
  logic                                nrm_room;
  logic                                exp_free;
  logic                                nrm_free;
  logic            [HOST_UNSENT_W-1:0] unsent_r;
  logic            [       DIST_W-1:0] next_seq;
  logic            [       DIST_W-1:0] exp_oldest_seq;
  logic            [       DIST_W-1:0] nrm_oldest_seq;
  logic            [       DIST_W-1:0] exp_distance;
  logic            [       DIST_W-1:0] nrm_distance;
  logic                                distance_full;

  // ===========================================================================
  // Buffer slots
  // ===========================================================================

  // slots 0 and 2 write, 1 reads for port A, 3 reads for port B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + 1'b1;
    end
  end

  assign write_slot = !slot_r[0];

  // ===========================================================================
  // Intake
  // ===========================================================================

  tbr_hsr_host_tx_intake #(
      .BYTES_MIN(BYTES_MIN),
      .BYTES_MAX(BYTES_MAX)
  ) u_intake (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write_slot (write_slot),
      .i_axis_tvalid(i_axis_tvalid),
      .o_axis_tready(o_axis_tready),
      .i_axis_tdata (i_axis_tdata),
      .i_axis_tkeep (i_axis_tkeep),
      .i_axis_tlast (i_axis_tlast),
      .i_axis_tuser (i_axis_tuser),
      .i_exp_room   (exp_room),
      .i_nrm_room   (nrm_room),
      .i_hold_off   (distance_full),
      .o_exp_start  (exp_start),
      .o_nrm_start  (nrm_start),
      .o_express    (express),
      .o_write      (write),
      .o_wdata      (wdata),
      .o_store      (store),
      .o_desc       (desc),
      .o_drop       (drop)
  );

  // ===========================================================================
  // Express and normal buffers
  // ===========================================================================

  tbr_hsr_host_tx_buffer #(
      .WORDS      (EXP_WORDS),
      .FILL_W     (HOST_EXP_FILL_W),
      .SLOT_W     (SLOT_W),
      .DIST_W     (DIST_W),
      .BYTES_MAX  (BYTES_MAX),
      .UNSENT_MAX (UNSENT_MAX),
      .MACRO_WORDS(MACRO_WORDS)
  ) u_exp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_slot  (slot_r),
      .i_start (exp_start),
      .i_write (write && express),
      .i_wdata (wdata),
      .i_store (store && express),
      .i_desc  (desc),
      .o_room  (exp_room),
      .i_up    (i_up),
      .o_queued(o_exp_queued),
      .o_valid (o_exp_valid),
      .o_word  (o_exp_word),
      .o_desc  (o_exp_desc),
      .i_ready (i_exp_ready),
      .o_fill  (o_exp_fill),
      .o_free  (exp_free),
      .i_seq   (next_seq),
      .o_oldest(exp_oldest_seq)
  );

  tbr_hsr_host_tx_buffer #(
      .WORDS      (NRM_WORDS),
      .FILL_W     (HOST_NRM_FILL_W),
      .SLOT_W     (SLOT_W),
      .DIST_W     (DIST_W),
      .BYTES_MAX  (BYTES_MAX),
      .UNSENT_MAX (UNSENT_MAX),
      .MACRO_WORDS(MACRO_WORDS)
  ) u_nrm (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_slot  (slot_r),
      .i_start (nrm_start),
      .i_write (write && !express),
      .i_wdata (wdata),
      .i_store (store && !express),
      .i_desc  (desc),
      .o_room  (nrm_room),
      .i_up    (i_up),
      .o_queued(o_nrm_queued),
      .o_valid (o_nrm_valid),
      .o_word  (o_nrm_word),
      .o_desc  (o_nrm_desc),
      .i_ready (i_nrm_ready),
      .o_fill  (o_nrm_fill),
      .o_free  (nrm_free),
      .i_seq   (next_seq),
      .o_oldest(nrm_oldest_seq)
  );

  // ===========================================================================
  // Sequence distance
  // ===========================================================================

  // The host is held off while the oldest frame that an up port still needs
  // is UNSENT_MAX or more sequence numbers behind the counter. Each
  // buffer gives its own oldest frame, and the larger distance counts.
  assign next_seq = desc.seq[DIST_W-1:0];
  assign exp_distance = next_seq - exp_oldest_seq;
  assign nrm_distance = next_seq - nrm_oldest_seq;
  assign distance_full = (exp_distance >= DIST_W'(UNSENT_MAX)) ||
                         (nrm_distance >= DIST_W'(UNSENT_MAX));

  // ===========================================================================
  // Unsent frames and events
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsent_r <= '0;
    end else begin
      unsent_r <= unsent_r + HOST_UNSENT_W'(store) - HOST_UNSENT_W'(exp_free) -
                  HOST_UNSENT_W'(nrm_free);
    end
  end

  assign o_unsent             = unsent_r;
  assign o_count.tx_stored    = store;
  assign o_count.tx_drop_size = drop;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_unsent_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unsent_r <= HOST_UNSENT_W'(UNSENT_MAX));

  a_distance_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (exp_distance <= DIST_W'(UNSENT_MAX)) && (nrm_distance <= DIST_W'(UNSENT_MAX)));

  // every unsent frame lies between the oldest one and the counter, so the
  // distance rule also bounds the unsent frames
  a_unsent_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (HOST_UNSENT_W'(exp_distance) >= unsent_r) || (HOST_UNSENT_W'(nrm_distance) >= unsent_r));

  // frames held in the buffers are the unsent frames
  a_unsent_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (unsent_r == '0) |-> (o_exp_fill == '0) && (o_nrm_fill == '0));

  // ---------------------------------------------------------------------------
  // Frames against the size rules and the port streams (proof hsr_host_tx_once)
  // ---------------------------------------------------------------------------

  // The checker numbers the host frames that the size rules keep, queues each
  // one for every port that is up when it is stored, and expects each port to
  // take its frames from each buffer in that order, word by word, with their
  // descriptors. A port that goes down empties its queues.
  localparam int unsigned SPEC_WORDS_MAX = (BYTES_MAX + 3) / 4;
  localparam int unsigned SPEC_POS_W = $clog2(SPEC_WORDS_MAX + 1);
  localparam int unsigned SPEC_Q_W = $clog2(UNSENT_MAX + 1);
  localparam int unsigned SPEC_IDX_W = $clog2(UNSENT_MAX);

  logic                          spec_in_frame_r;
  logic         [SPEC_POS_W-1:0] spec_words_r;
  logic                          spec_over_r;
  logic                          spec_end_r;
  logic                          spec_keep_r;
  logic                          spec_express_r;
  logic                          spec_ts_req_r;
  logic         [  TS_TAG_W-1:0] spec_ts_tag_r;
  logic                          spec_end_express_r;
  logic                          spec_end_ts_req_r;
  logic         [  TS_TAG_W-1:0] spec_end_ts_tag_r;
  hsr_tx_user_t                  spec_user;
  logic         [     LEN_W-1:0] spec_length_r;
  logic         [ HSR_SEQ_W-1:0] spec_count_r;
  logic         [           2:0] spec_last_bytes;
  logic         [     LEN_W-1:0] spec_length;
  logic                          spec_beat;
  logic                          spec_store;

  assign spec_beat = i_axis_tvalid && o_axis_tready;
  assign spec_user = hsr_tx_user_t'(i_axis_tuser);

  // the reserved user bits take no part in the rules
  logic unused_spec_user;
  assign unused_spec_user = ^spec_user.reserved;

  always_comb begin
    case (i_axis_tkeep)
      4'b0001: spec_last_bytes = 3'd1;
      4'b0011: spec_last_bytes = 3'd2;
      4'b0111: spec_last_bytes = 3'd3;
      4'b1111: spec_last_bytes = 3'd4;
      default: spec_last_bytes = 3'd0;
    endcase
  end

  assign spec_length = LEN_W'(spec_words_r) * LEN_W'(4) + LEN_W'(spec_last_bytes);
  assign spec_store  = spec_end_r && spec_keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_in_frame_r <= 1'b0;
      spec_words_r    <= '0;
      spec_over_r     <= 1'b0;
      spec_end_r      <= 1'b0;
      spec_count_r    <= '0;
    end else begin
      spec_end_r <= spec_beat && i_axis_tlast;
      if (spec_beat && !spec_in_frame_r) begin
        spec_express_r <= spec_user.express;
        spec_ts_req_r  <= spec_user.ts_req;
        spec_ts_tag_r  <= spec_user.ts_tag;
      end
      if (spec_beat && i_axis_tlast) begin
        spec_end_express_r <= spec_in_frame_r ? spec_express_r : spec_user.express;
        spec_end_ts_req_r <= spec_in_frame_r ? spec_ts_req_r : spec_user.ts_req;
        spec_end_ts_tag_r <= spec_in_frame_r ? spec_ts_tag_r : spec_user.ts_tag;
        spec_keep_r     <= !spec_over_r && (spec_last_bytes != '0) &&
                           (spec_words_r < SPEC_POS_W'(SPEC_WORDS_MAX)) &&
                           (spec_length >= LEN_W'(BYTES_MIN)) &&
                           (spec_length <= LEN_W'(BYTES_MAX));
        spec_length_r <= spec_length;
        spec_in_frame_r <= 1'b0;
        spec_words_r <= '0;
        spec_over_r <= 1'b0;
      end else if (spec_beat) begin
        spec_in_frame_r <= 1'b1;
        if (spec_words_r == SPEC_POS_W'(SPEC_WORDS_MAX)) spec_over_r <= 1'b1;
        else spec_words_r <= spec_words_r + 1'b1;
      end
      if (spec_store) spec_count_r <= spec_count_r + 1'b1;
    end
  end

  // a frame is stored, with the next number, exactly when the size rules keep it
  a_spec_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (store == spec_store) && (drop == (spec_end_r && !spec_keep_r)) &&
    (!store || ((desc.seq == spec_count_r) && (desc.length == spec_length_r))));

  // queues of the frames each port still has to take from each buffer
  logic            [PORT_N-1:0][1:0][  SPEC_Q_W-1:0] spec_q_count_r;
  logic            [PORT_N-1:0][1:0][SPEC_POS_W-1:0] spec_pos_r;
  hsr_local_desc_t                                   spec_q         [PORT_N][2][UNSENT_MAX];
  logic            [PORT_N-1:0][1:0]                 spec_valid;
  hsr_word_t       [PORT_N-1:0][1:0]                 spec_word;
  hsr_local_desc_t [PORT_N-1:0][1:0]                 spec_desc;
  logic            [PORT_N-1:0][1:0]                 spec_ready;
  logic            [PORT_N-1:0][1:0]                 spec_queued;

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      spec_valid[port]  = {o_nrm_valid[port], o_exp_valid[port]};
      spec_word[port]   = {o_nrm_word[port], o_exp_word[port]};
      spec_desc[port]   = {o_nrm_desc[port], o_exp_desc[port]};
      spec_ready[port]  = {i_nrm_ready[port], i_exp_ready[port]};
      spec_queued[port] = {o_nrm_queued[port], o_exp_queued[port]};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        logic [SPEC_Q_W-1:0] count;
        count = spec_q_count_r[port][buffer];
        if (!i_rst_n || !i_up[port]) begin
          spec_q_count_r[port][buffer] <= '0;
          spec_pos_r[port][buffer]     <= '0;
        end else begin
          if (spec_valid[port][buffer] && spec_ready[port][buffer]) begin
            if (spec_word[port][buffer].eof) begin
              for (int i = 0; i < UNSENT_MAX - 1; i++) begin
                spec_q[port][buffer][i] <= spec_q[port][buffer][i+1];
              end
              count = count - 1'b1;
              spec_pos_r[port][buffer] <= '0;
            end else begin
              spec_pos_r[port][buffer] <= spec_pos_r[port][buffer] + 1'b1;
            end
          end
          if (spec_store && (spec_end_express_r == (buffer == 0))) begin
            spec_q[port][buffer][SPEC_IDX_W'(count)] <= '{
                length: spec_length_r,
                ts_req: spec_end_ts_req_r,
                ts_tag: spec_end_ts_tag_r,
                seq: spec_count_r
            };
            count = count + 1'b1;
          end
          spec_q_count_r[port][buffer] <= count;
        end
      end
    end
  end

  for (genvar port = 0; port < PORT_N; port++) begin : g_spec_port
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_spec_buffer
      hsr_local_desc_t head_desc;
      logic [SPEC_POS_W-1:0] head_words;

      assign head_desc  = spec_q[port][buffer][0];
      assign head_words = SPEC_POS_W'((head_desc.length + LEN_W'(3)) >> 2);

      // the oldest frame not yet taken, word by word, with its descriptor
      a_spec_stream :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        spec_valid[port][buffer] |-> (spec_q_count_r[port][buffer] != '0) &&
        (spec_desc[port][buffer] == head_desc) &&
        (spec_word[port][buffer].sof == (spec_pos_r[port][buffer] == '0)) &&
        (spec_word[port][buffer].eof == (spec_pos_r[port][buffer] == (head_words - 1'b1))) &&
        !spec_word[port][buffer].stomp);

      a_spec_queued :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (spec_q_count_r[port][buffer] != '0) && i_up[port] |-> spec_queued[port][buffer]);

      // a frame waiting for a port has fewer than UNSENT_MAX frames after it
      a_spec_distance :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (spec_q_count_r[port][buffer] != '0) |->
        ((spec_count_r - head_desc.seq) <= HSR_SEQ_W'(UNSENT_MAX)));
    end
  end
`endif

endmodule
