// =============================================================================
// tbr_hsr_regs_map_pkg.sv : window 0 offsets, written by dv/scripts/gen_regs.py
// =============================================================================

package tbr_hsr_regs_map_pkg;

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_SCRATCH = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_RX_HEADROOM = 16'h0018;
  localparam logic [15:0] REG_NODE_CTRL = 16'h0020;
  localparam logic [15:0] REG_NET_ID = 16'h0024;
  localparam logic [15:0] REG_MAC_LO = 16'h0028;
  localparam logic [15:0] REG_MAC_HI = 16'h002C;
  localparam logic [15:0] REG_MCAST_LO = 16'h0030;
  localparam logic [15:0] REG_MCAST_HI = 16'h0034;
  localparam logic [15:0] REG_RX_PHY_DELAY_A = 16'h0040;
  localparam logic [15:0] REG_RX_PHY_DELAY_B = 16'h0044;
  localparam logic [15:0] REG_TX_PHY_DELAY_A = 16'h0048;
  localparam logic [15:0] REG_TX_PHY_DELAY_B = 16'h004C;
  localparam logic [15:0] REG_PORT_STATUS = 16'h0050;
  localparam logic [15:0] REG_FWD_FILL = 16'h0054;
  localparam logic [15:0] REG_RING_STATUS_A = 16'h0060;
  localparam logic [15:0] REG_RING_STATUS_B = 16'h0064;
  localparam logic [15:0] REG_HOST_TX_FILL = 16'h0068;
  localparam logic [15:0] REG_HOST_TX_UNSENT = 16'h006C;
  localparam logic [15:0] REG_TS_A_TAG = 16'h0080;
  localparam logic [15:0] REG_TS_A_NS = 16'h0084;
  localparam logic [15:0] REG_TS_A_SEC_LO = 16'h0088;
  localparam logic [15:0] REG_TS_A_SEC_HI = 16'h008C;
  localparam logic [15:0] REG_TS_B_TAG = 16'h0090;
  localparam logic [15:0] REG_TS_B_NS = 16'h0094;
  localparam logic [15:0] REG_TS_B_SEC_LO = 16'h0098;
  localparam logic [15:0] REG_TS_B_SEC_HI = 16'h009C;
  localparam logic [15:0] REG_RECEIVED_A = 16'h0100;
  localparam logic [15:0] REG_FORWARDED_A = 16'h0104;
  localparam logic [15:0] REG_OWN_REMOVED_A = 16'h0108;
  localparam logic [15:0] REG_FWD_DUP_A = 16'h010C;
  localparam logic [15:0] REG_HOST_DUP_A = 16'h0110;
  localparam logic [15:0] REG_NOT_ADMITTED_A = 16'h0114;
  localparam logic [15:0] REG_STOMPED_A = 16'h0118;
  localparam logic [15:0] REG_UNTAGGED_A = 16'h011C;
  localparam logic [15:0] REG_LSDU_ERR_A = 16'h0120;
  localparam logic [15:0] REG_CRC_ERR_A = 16'h0124;
  localparam logic [15:0] REG_RING_DROP_A = 16'h0128;
  localparam logic [15:0] REG_DELIVERED_A = 16'h012C;
  localparam logic [15:0] REG_FWD_DROPPED_A = 16'h0130;
  localparam logic [15:0] REG_OVERSIZE_CUT_A = 16'h0134;
  localparam logic [15:0] REG_SENT_FWD_A = 16'h0138;
  localparam logic [15:0] REG_SENT_LOCAL_A = 16'h013C;
  localparam logic [15:0] REG_RECEIVED_B = 16'h0180;
  localparam logic [15:0] REG_FORWARDED_B = 16'h0184;
  localparam logic [15:0] REG_OWN_REMOVED_B = 16'h0188;
  localparam logic [15:0] REG_FWD_DUP_B = 16'h018C;
  localparam logic [15:0] REG_HOST_DUP_B = 16'h0190;
  localparam logic [15:0] REG_NOT_ADMITTED_B = 16'h0194;
  localparam logic [15:0] REG_STOMPED_B = 16'h0198;
  localparam logic [15:0] REG_UNTAGGED_B = 16'h019C;
  localparam logic [15:0] REG_LSDU_ERR_B = 16'h01A0;
  localparam logic [15:0] REG_CRC_ERR_B = 16'h01A4;
  localparam logic [15:0] REG_RING_DROP_B = 16'h01A8;
  localparam logic [15:0] REG_DELIVERED_B = 16'h01AC;
  localparam logic [15:0] REG_FWD_DROPPED_B = 16'h01B0;
  localparam logic [15:0] REG_OVERSIZE_CUT_B = 16'h01B4;
  localparam logic [15:0] REG_SENT_FWD_B = 16'h01B8;
  localparam logic [15:0] REG_SENT_LOCAL_B = 16'h01BC;
  localparam logic [15:0] REG_HOST_TX_DROP_SIZE = 16'h0200;
  localparam logic [15:0] REG_HOST_TX_STORED = 16'h0204;

endpackage
