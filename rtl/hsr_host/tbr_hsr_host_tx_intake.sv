// =============================================================================
// tbr_hsr_host_tx_intake.sv : host frame intake, admission and sequence
// =============================================================================

module tbr_hsr_host_tx_intake
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
#(
    parameter int unsigned BYTES_MIN = HSR_HOST_MIN,
    parameter int unsigned BYTES_MAX = HSR_HOST_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_write_slot,

    // AXI4-Stream from the host
    input  logic                   i_axis_tvalid,
    output logic                   o_axis_tready,
    input  logic [AXIS_DATA_W-1:0] i_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_axis_tkeep,
    input  logic                   i_axis_tlast,
    input  logic [AXIS_USER_W-1:0] i_axis_tuser,

    // admission
    input logic i_exp_room,
    input logic i_nrm_room,
    input logic i_hold_off,

    // buffer writes and stores
    output logic                   o_exp_start,
    output logic                   o_nrm_start,
    output logic                   o_express,
    output logic                   o_write,
    output logic            [31:0] o_wdata,
    output logic                   o_store,
    output hsr_local_desc_t        o_desc,
    output logic                   o_drop
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  typedef enum logic [1:0] {
    INTAKE_IDLE,
    INTAKE_DATA,
    INTAKE_END
  } intake_e;

  localparam int unsigned FRAME_WORDS_MAX = (BYTES_MAX + 3) / 4;
  localparam int unsigned BEAT_W = $clog2(FRAME_WORDS_MAX);

  intake_e                      state_r;
  intake_e                      state_nxt;
  logic                         tready_r;
  hsr_tx_user_t                 user;
  logic                         room;
  logic                         admit;
  logic                         beat;
  logic                         last_beat;

  logic                         express_r;
  logic                         ts_req_r;
  logic         [ TS_TAG_W-1:0] ts_tag_r;
  logic         [   BEAT_W-1:0] beats_r;
  logic                         over_r;
  logic         [          2:0] last_bytes;
  logic         [    LEN_W-1:0] total;
  logic                         size_bad;

  logic                         write_r;
  logic         [         31:0] word_r;
  logic                         drop_r;
  logic         [    LEN_W-1:0] length_r;
  logic         [HSR_SEQ_W-1:0] seq_r;

  assign user          = hsr_tx_user_t'(i_axis_tuser);
  assign room          = user.express ? i_exp_room : i_nrm_room;
  assign admit         = (state_r == INTAKE_IDLE) && i_axis_tvalid && room && !i_hold_off;
  assign beat          = i_axis_tvalid && tready_r;
  assign last_beat     = beat && i_axis_tlast;
  assign o_axis_tready = tready_r;

  // ===========================================================================
  // Last beat and size check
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

  // beats_r stops at the last word that fits, so the sum cannot wrap
  assign total = {beats_r, 2'b00} + LEN_W'(last_bytes);
  assign size_bad = over_r || (last_bytes == 3'd0) || (total < LEN_W'(BYTES_MIN)) ||
                    (total > LEN_W'(BYTES_MAX));

  // ===========================================================================
  // Frame control
  // ===========================================================================

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      INTAKE_IDLE: if (admit) state_nxt = INTAKE_DATA;
      INTAKE_DATA: if (last_beat) state_nxt = INTAKE_END;
      default:     state_nxt = INTAKE_IDLE;
    endcase
  end

  // Beats are taken only in the cycle before a write slot, so every word
  // reaches the buffer in the next cycle and needs no queue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= INTAKE_IDLE;
      tready_r <= 1'b0;
      beats_r  <= '0;
      over_r   <= 1'b0;
      write_r  <= 1'b0;
      drop_r   <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      tready_r <= (state_nxt == INTAKE_DATA) && i_write_slot;
      write_r  <= beat && !over_r;

      if (admit) begin
        beats_r <= '0;
        over_r  <= 1'b0;
      end else if (beat && !i_axis_tlast && !over_r) begin
        if (beats_r == BEAT_W'(FRAME_WORDS_MAX - 1)) over_r <= 1'b1;
        else beats_r <= beats_r + 1'b1;
      end

      if (last_beat) drop_r <= size_bad;
    end
  end

  // frame fields
  always_ff @(posedge i_clk) begin
    if (admit) begin
      express_r <= user.express;
      ts_req_r  <= user.ts_req;
      ts_tag_r  <= user.ts_tag;
    end
    if (beat) word_r <= i_axis_tdata;
    if (last_beat) length_r <= total;
  end

  // ===========================================================================
  // Sequence counter
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (o_store) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_exp_start   = admit && user.express;
  assign o_nrm_start   = admit && !user.express;
  assign o_express     = express_r;
  assign o_write       = write_r;
  assign o_wdata       = word_r;
  assign o_store       = (state_r == INTAKE_END) && !drop_r;
  assign o_drop        = (state_r == INTAKE_END) && drop_r;
  assign o_desc.length = length_r;
  assign o_desc.ts_req = ts_req_r;
  assign o_desc.ts_tag = ts_tag_r;
  assign o_desc.seq    = seq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // AXI4-Stream: a beat that waits is held unchanged
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axis_tvalid && !o_axis_tready |=> i_axis_tvalid &&
    $stable(
      {i_axis_tdata, i_axis_tkeep, i_axis_tlast, i_axis_tuser}
  ));

  // beats only in the cycle before a write slot
  a_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> !i_write_slot);

  a_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |-> i_write_slot);

  // beats only inside an admitted frame
  a_beat_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> state_r == INTAKE_DATA);

  // tready falls with the last beat
  a_tready_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_beat |=> !o_axis_tready);

  // a stored frame is in range
  a_store_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_store |-> length_r >= LEN_W'(BYTES_MIN) && length_r <= LEN_W'(BYTES_MAX));
`endif

endmodule
