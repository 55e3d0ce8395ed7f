// =============================================================================
// tbr_regs_pkg.sv : register map and host buffer types
// =============================================================================

package tbr_regs_pkg;

  import tbr_pkg::*;

  // ===========================================================================
  // Identification
  // ===========================================================================

  localparam logic [31:0] ID_VALUE = 32'h5442_5250;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // ===========================================================================
  // Window 0 address width
  // ===========================================================================

  localparam int unsigned REG_ADDR_W = CFG_ADDR_W;

  // ===========================================================================
  // Receive counters
  // ===========================================================================

  typedef enum int unsigned {
    CNT_RX_GOOD            = 0,
    CNT_RX_CRC_ERR         = 1,
    CNT_RX_RX_ER           = 2,
    CNT_RX_RUNT            = 3,
    CNT_RX_OVERSIZE        = 4,
    CNT_RX_OVERFLOW        = 5,
    CNT_RX_ABORT           = 6,
    CNT_HOST_DROP_ROOM     = 7,
    CNT_HOST_DROP_HEADROOM = 8,
    CNT_HOST_PRP           = 9,
    CNT_HOST_NON_PRP       = 10,
    CNT_DD_DISCARD         = 11
  } count_e;

  localparam int unsigned COUNT_N = 12;

  typedef logic [COUNT_N-1:0] count_event_t;

  // ===========================================================================
  // Interrupt status bits
  // ===========================================================================

  localparam int unsigned IRQ_BIT_RX_AVAIL = 0;
  localparam int unsigned IRQ_BIT_RX_DROP = 1;
  localparam int unsigned IRQ_BIT_SUB = 2;
  localparam int unsigned IRQ_BIT_TX = 3;
  localparam int unsigned IRQ_BITS = 4;

  // ===========================================================================
  // Host rings
  // ===========================================================================

  localparam int unsigned RING_DEPTH_FULL = 4096;
  localparam int unsigned FRAMES_MAX_FULL = 256;
  localparam int unsigned HDR_WORDS = 4;
  localparam int unsigned FILL_W = $clog2(RING_DEPTH_FULL) + 1;
  localparam int unsigned FRAMES_W = $clog2(FRAMES_MAX_FULL) + 1;

  localparam logic [FILL_W-1:0] HEADROOM_RESET = FILL_W'(3200);

  // bytes removed from a frame before the host sees it
  localparam int unsigned FCS_BYTES = 4;

  // classification fields kept for the header
  typedef struct packed {
    logic                hit;
    logic [CLASS_W-1:0]  entry;
    logic                to_host;
    logic                express;
    logic [TCLASS_W-1:0] tclass;
  } frame_class_t;

  localparam frame_class_t CLASS_MISS = '{
      hit: 1'b0,
      entry: '0,
      to_host: 1'b1,
      express: 1'b0,
      tclass: '0
  };

  // tkeep of the last beat from the frame length
  function automatic logic [AXIS_KEEP_W-1:0] last_keep(input logic [1:0] length_low);
    case (length_low)
      2'd1:    return 4'b0001;
      2'd2:    return 4'b0011;
      2'd3:    return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

endpackage
