// =============================================================================
// tbr_regs_map_pkg.sv : window 0 offsets, written by dv/scripts/gen_regs.py
// =============================================================================

package tbr_regs_map_pkg;

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_SCRATCH = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_RX_HEADROOM = 16'h0018;
  localparam logic [15:0] REG_RING_STATUS_A = 16'h0020;
  localparam logic [15:0] REG_RING_STATUS_B = 16'h0024;
  localparam logic [15:0] REG_PHY_DELAY_A = 16'h0030;
  localparam logic [15:0] REG_PHY_DELAY_B = 16'h0034;
  localparam logic [15:0] REG_TS_A_NS = 16'h0040;
  localparam logic [15:0] REG_TS_A_SEC_LO = 16'h0044;
  localparam logic [15:0] REG_TS_A_SEC_HI = 16'h0048;
  localparam logic [15:0] REG_TS_B_NS = 16'h0050;
  localparam logic [15:0] REG_TS_B_SEC_LO = 16'h0054;
  localparam logic [15:0] REG_TS_B_SEC_HI = 16'h0058;
  localparam logic [15:0] REG_RX_GOOD_A = 16'h0100;
  localparam logic [15:0] REG_RX_CRC_ERR_A = 16'h0104;
  localparam logic [15:0] REG_RX_RX_ER_A = 16'h0108;
  localparam logic [15:0] REG_RX_RUNT_A = 16'h010C;
  localparam logic [15:0] REG_RX_OVERSIZE_A = 16'h0110;
  localparam logic [15:0] REG_RX_OVERFLOW_A = 16'h0114;
  localparam logic [15:0] REG_RX_ABORT_A = 16'h0118;
  localparam logic [15:0] REG_HOST_DROP_ROOM_A = 16'h011C;
  localparam logic [15:0] REG_HOST_DROP_HEADROOM_A = 16'h0120;
  localparam logic [15:0] REG_HOST_PRP_A = 16'h0124;
  localparam logic [15:0] REG_HOST_NON_PRP_A = 16'h0128;
  localparam logic [15:0] REG_DD_DISCARD_A = 16'h012C;
  localparam logic [15:0] REG_RX_GOOD_B = 16'h0180;
  localparam logic [15:0] REG_RX_CRC_ERR_B = 16'h0184;
  localparam logic [15:0] REG_RX_RX_ER_B = 16'h0188;
  localparam logic [15:0] REG_RX_RUNT_B = 16'h018C;
  localparam logic [15:0] REG_RX_OVERSIZE_B = 16'h0190;
  localparam logic [15:0] REG_RX_OVERFLOW_B = 16'h0194;
  localparam logic [15:0] REG_RX_ABORT_B = 16'h0198;
  localparam logic [15:0] REG_HOST_DROP_ROOM_B = 16'h019C;
  localparam logic [15:0] REG_HOST_DROP_HEADROOM_B = 16'h01A0;
  localparam logic [15:0] REG_HOST_PRP_B = 16'h01A4;
  localparam logic [15:0] REG_HOST_NON_PRP_B = 16'h01A8;
  localparam logic [15:0] REG_DD_DISCARD_B = 16'h01AC;

endpackage
