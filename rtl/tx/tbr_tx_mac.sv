// =============================================================================
// tbr_tx_mac.sv : GMII transmitter in the transmit clock domain
// =============================================================================

module tbr_tx_mac
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
#(
    // FIFO word; with FRAME_CTRL set it also carries the raw and stomp bits
    parameter type word_t = tx_word_t,
    parameter bit FRAME_CTRL = 1'b0
) (
    input logic i_tx_clk,
    input logic i_tx_rst_n,

    // transmit FIFO, read side
    input  logic  i_fifo_valid,
    input  word_t i_fifo_data,
    output logic  o_fifo_ready,
    input  logic  i_fifo_flush,

    // frame-queued level from the core
    input logic i_queued,

    // flags to the core
    output logic o_req_toggle,
    output logic o_sfd_toggle,
    output logic o_underrun_toggle,
    output logic o_clk_toggle,

    // GMII
    output logic [7:0] o_txd,
    output logic       o_tx_en,
    output logic       o_tx_er
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  typedef enum logic [2:0] {
    M_IDLE,
    M_PREAMBLE,
    M_DATA,
    M_FCS,
    M_DISCARD
  } mac_e;

  localparam int unsigned GAP_W = $clog2(GAP_N + 1);

  mac_e             state_r;
  logic [      2:0] count_r;
  logic [GAP_W-1:0] gap_r;
  logic [     31:0] crc_r;
  logic [      7:0] txd_r;
  logic             tx_en_r;
  logic             tx_er_r;
  logic             req_r;
  logic             sfd_r;
  logic             underrun_r;
  logic             clk_r;
  logic             queued;

  logic [      7:0] data_byte;
  logic             word_end;
  logic [     31:0] fcs;
  logic             word_raw;
  logic             word_stomp;

  mac_e             state_nxt;
  logic [      2:0] count_nxt;
  logic [GAP_W-1:0] gap_nxt;
  logic [     31:0] crc_nxt;
  logic [      7:0] txd_nxt;
  logic             tx_en_nxt;
  logic             tx_er_nxt;
  logic             req_nxt;
  logic             sfd_nxt;
  logic             underrun_nxt;

  // ===========================================================================
  // Frame-queued level
  // ===========================================================================

  tbr_sync #(
      .WIDTH(1)
  ) u_queued_sync (
      .i_clk  (i_tx_clk),
      .i_rst_n(i_tx_rst_n),
      .i_async(i_queued),
      .o_sync (queued)
  );

  // ===========================================================================
  // Frame controls
  // ===========================================================================

  // A raw frame is sent as it is, without FCS. A stomped frame ends with TX_ER
  // on its last byte, which toggles the underrun flag like a FIFO underrun.
  if (FRAME_CTRL) begin : g_ctrl
    assign word_raw   = i_fifo_data.raw;
    assign word_stomp = i_fifo_data.stomp;
  end else begin : g_no_ctrl
    assign word_raw   = 1'b0;
    assign word_stomp = 1'b0;
  end

  // ===========================================================================
  // Transmit state machine
  // ===========================================================================

  assign data_byte = i_fifo_data.data[8*count_r+:8];
  assign word_end  = (count_r == (i_fifo_data.last ? i_fifo_data.bytes_m1 : 3'd7));
  assign fcs       = ~crc_r;

  always_comb begin
    o_fifo_ready = 1'b0;
    if (!i_fifo_flush && i_fifo_valid) begin
      case (state_r)
        M_PREAMBLE: o_fifo_ready = (count_r == 3'(PREAMBLE_N)) && i_fifo_data.none;
        M_DATA:     o_fifo_ready = word_end;
        M_DISCARD:  o_fifo_ready = 1'b1;
        default:    o_fifo_ready = 1'b0;
      endcase
    end
  end

  always_comb begin
    state_nxt    = state_r;
    count_nxt    = count_r;
    crc_nxt      = crc_r;
    txd_nxt      = '0;
    tx_en_nxt    = 1'b0;
    tx_er_nxt    = 1'b0;
    req_nxt      = req_r;
    sfd_nxt      = sfd_r;
    underrun_nxt = underrun_r;

    if (i_fifo_flush) begin
      // the core is in reset or took the LAN down: end the burst now
      state_nxt = M_IDLE;
      count_nxt = '0;
    end else begin
      case (state_r)
        M_IDLE: begin
          if (gap_r == GAP_W'(GAP_N) && queued) begin
            state_nxt = M_PREAMBLE;
            txd_nxt   = PREAMBLE_BYTE;
            tx_en_nxt = 1'b1;
            count_nxt = 3'd1;
            req_nxt   = !req_r;
          end
        end

        M_PREAMBLE: begin
          tx_en_nxt = 1'b1;
          txd_nxt   = PREAMBLE_BYTE;
          if (count_r != 3'(PREAMBLE_N)) begin
            count_nxt = count_r + 1'b1;
          end else if (i_fifo_valid && i_fifo_data.none) begin
            state_nxt = M_IDLE;
            txd_nxt   = '0;
            tx_en_nxt = 1'b0;
            count_nxt = '0;
          end else if (i_fifo_valid) begin
            state_nxt = M_DATA;
            txd_nxt   = SFD_BYTE;
            sfd_nxt   = !sfd_r;
            crc_nxt   = '1;
            count_nxt = '0;
          end
        end

        M_DATA: begin
          tx_en_nxt = 1'b1;
          if (!i_fifo_valid) begin
            state_nxt    = M_DISCARD;
            tx_er_nxt    = 1'b1;
            underrun_nxt = !underrun_r;
          end else begin
            txd_nxt   = data_byte;
            crc_nxt   = crc32_byte(crc_r, data_byte);
            count_nxt = word_end ? 3'd0 : count_r + 1'b1;
            if (word_end && i_fifo_data.last) begin
              state_nxt = word_raw ? M_IDLE : M_FCS;
              if (word_stomp) begin
                tx_er_nxt    = 1'b1;
                underrun_nxt = !underrun_r;
              end
            end
          end
        end

        M_FCS: begin
          tx_en_nxt = 1'b1;
          txd_nxt   = fcs[8*count_r[1:0]+:8];
          count_nxt = count_r + 1'b1;
          if (count_r == 3'd3) begin
            state_nxt = M_IDLE;
            count_nxt = '0;
          end
        end

        default: begin
          // underrun: drop the rest of the frame as it arrives
          if (i_fifo_valid && i_fifo_data.last) begin
            state_nxt = M_IDLE;
            count_nxt = '0;
          end
        end
      endcase
    end

    // idle slots launched in a row, counting the one launched next
    if (tx_en_nxt) gap_nxt = '0;
    else if (gap_r != GAP_W'(GAP_N)) gap_nxt = gap_r + 1'b1;
    else gap_nxt = gap_r;
  end

  always_ff @(posedge i_tx_clk) begin
    if (!i_tx_rst_n) begin
      state_r    <= M_IDLE;
      count_r    <= '0;
      gap_r      <= '0;
      crc_r      <= '1;
      txd_r      <= '0;
      tx_en_r    <= 1'b0;
      tx_er_r    <= 1'b0;
      req_r      <= 1'b0;
      sfd_r      <= 1'b0;
      underrun_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      count_r    <= count_nxt;
      gap_r      <= gap_nxt;
      crc_r      <= crc_nxt;
      txd_r      <= txd_nxt;
      tx_en_r    <= tx_en_nxt;
      tx_er_r    <= tx_er_nxt;
      req_r      <= req_nxt;
      sfd_r      <= sfd_nxt;
      underrun_r <= underrun_nxt;
    end
  end

  // free-running divided clock for the core's clock monitor
  always_ff @(posedge i_tx_clk) begin
    if (!i_tx_rst_n) clk_r <= 1'b0;
    else clk_r <= !clk_r;
  end

  assign o_txd             = txd_r;
  assign o_tx_en           = tx_en_r;
  assign o_tx_er           = tx_er_r;
  assign o_req_toggle      = req_r;
  assign o_sfd_toggle      = sfd_r;
  assign o_underrun_toggle = underrun_r;
  assign o_clk_toggle      = clk_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the choice and the first word arrive with two preamble bytes to spare
  a_choice_in_time :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n)
    (state_r == M_PREAMBLE && count_r == 3'(PREAMBLE_N - 2) && !i_fifo_flush) |-> i_fifo_valid);

  // TX_ER only ever rides on TX_EN
  a_er_with_en :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) tx_er_r |-> tx_en_r);

  // at least twelve idle cycles before every preamble
  a_gap :
  assert property (@(posedge i_tx_clk) disable iff (!i_tx_rst_n) ($rose(
      tx_en_r
  )) |-> ($past(
      gap_r
  ) == GAP_W'(GAP_N)));
`endif

endmodule
