// =============================================================================
// tbr_hsr_tx_pkg.sv : HSR transmit port types and constants
// =============================================================================

package tbr_hsr_tx_pkg;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;

  // ===========================================================================
  // Frame layout
  // ===========================================================================

  localparam int unsigned HSR_PAD_END = 60;  // frame without FCS, at least
  localparam int unsigned TAG_WORD = 3;  // 32-bit word of the host frame before the tag
  localparam int unsigned TAG_WORD_VLAN = 4;
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned WORD_K_W = 3;  // host frame words counted up to TAG_WORD_VLAN

  // ===========================================================================
  // Types
  // ===========================================================================

  // transmit FIFO word: the MAC's word with the raw and stomp controls
  typedef struct packed {
    logic        raw;       // forwarded frame, sent without FCS
    logic        stomp;     // on the last word: TX_ER on the last byte
    logic        none;
    logic        last;
    logic [2:0]  bytes_m1;
    logic [63:0] data;
  } hsr_tx_word_t;

  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_FWD,
    SRC_EXP,
    SRC_NRM
  } src_e;

  // up to four bytes for the shaper, first byte in [7:0]
  typedef struct packed {
    logic        last;    // the frame's last bytes
    logic        stomp;
    logic [2:0]  nbytes;
    logic [31:0] data;
  } chunk_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // LSDU size of a local frame of the given host length: the frame without FCS,
  // max(length + 6, 60) bytes, less 14, or less 18 with a VLAN tag
  localparam int unsigned LSDU_PAD_LEN = HSR_PAD_END - HSR_TAG_BYTES;

  function automatic logic [HSR_LSDU_W-1:0] lsdu_of(input logic [LEN_W-1:0] length,
                                                    input logic vlan);
    logic [LEN_W-1:0] lsdu;
    if (length < LEN_W'(LSDU_PAD_LEN)) lsdu = LEN_W'(HSR_PAD_END - 14);
    else lsdu = length - LEN_W'(14 - HSR_TAG_BYTES);
    if (vlan) lsdu = lsdu - LEN_W'(4);
    return HSR_LSDU_W'(lsdu);
  endfunction

endpackage
