// =============================================================================
// tbr_gmii_rx_pkg.sv : receive port types and constants
// =============================================================================

package tbr_gmii_rx_pkg;

  import tbr_pkg::*;

  // ===========================================================================
  // GMII framing
  // ===========================================================================

  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hD5;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;
  localparam logic [15:0] TPID_VLAN = 16'h8100;

  // ===========================================================================
  // Core side
  // ===========================================================================

  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned HDR_WORDS = 6;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned HIST_WORDS = 3;

  // End records of one port are at least this many core cycles apart: the
  // one-cycle request delay, DD_LAT_MAX to the verdict, and seven cycles for
  // the units behind to take the verdict before the next record.
  localparam int unsigned END_SPACING = 1 + DD_LAT_MAX + 7;
  localparam int unsigned END_SPACING_W = $clog2(END_SPACING);

  // ===========================================================================
  // FIFO word
  // ===========================================================================

  typedef struct packed {
    logic overflow;
    logic oversize;
    logic runt;
    logic rx_er;
    logic crc_err;
  } side_status_t;

  typedef struct packed {
    logic         tag;     // SFD toggle value of the frame
    logic         sof;
    logic         eof;
    logic [2:0]   nbytes;
    side_status_t status;  // valid on eof
    logic [31:0]  data;
  } fifo_word_t;

  localparam int unsigned FIFO_W = $bits(fifo_word_t);

  // ===========================================================================
  // Stamp latency
  // ===========================================================================

  // One rx period for the input register plus 1.5 core periods for the
  // synchronizer, in 2^-32 ns. Half a nanosecond less is subtracted so that
  // the truncation after the subtraction rounds to the nearest nanosecond.
  localparam logic [39:0] RX_PERIOD = 40'd8 << 32;
  localparam logic [39:0] CORE_PERIOD = RATE_NOMINAL;
  localparam logic [39:0] HALF_NS = 40'd1 << 31;
  localparam logic [39:0] STAMP_LATENCY = RX_PERIOD + CORE_PERIOD + (CORE_PERIOD >> 1);
  localparam logic [39:0] STAMP_OFFSET = STAMP_LATENCY - HALF_NS;
  localparam logic [7:0] STAMP_OFF_NS = STAMP_OFFSET[39:32];
  localparam logic [31:0] STAMP_OFF_FRAC = STAMP_OFFSET[31:0];

  localparam int unsigned PHY_DELAY_W = 16;
  localparam int unsigned STAMP_SUB_W = PHY_DELAY_W + 1;

endpackage
