// =============================================================================
// tbr_hsr_regs_file.sv : window 0 settings, status, stamps and interrupts
// =============================================================================

module tbr_hsr_regs_file
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_hsr_regs_map_pkg::*;
  import tbr_tx_pkg::stamp_t;
(
    input logic i_clk,
    input logic i_rst_n,

    // access from the executor, answered in the same cycle
    input  logic                  i_loc_valid,
    input  logic                  i_loc_write,
    input  logic [CFG_ADDR_W-1:0] i_loc_addr,
    input  logic [          31:0] i_loc_wdata,
    output logic [          31:0] o_loc_rdata,
    output logic                  o_loc_err,

    // settings
    output hsr_cfg_t                              o_cfg,
    output logic     [          PORT_N-1:0][15:0] o_rx_phy_delay_ns,
    output logic     [          PORT_N-1:0][15:0] o_tx_phy_delay_ns,
    output logic     [HOST_RING_FILL_W-1:0]       o_headroom,

    // status
    input logic             [PORT_N-1:0]               i_up,
    input logic             [PORT_N-1:0][FWD_ADDR_W:0] i_fwd_fill,
    input hsr_host_status_t                            i_host_status,

    // egress stamp FIFOs
    output logic   [PORT_N-1:0] o_stamp_pop,
    input  logic   [PORT_N-1:0] i_stamp_valid,
    input  logic   [PORT_N-1:0] i_stamp_lost,
    input  stamp_t [PORT_N-1:0] i_stamp,
    input  logic   [PORT_N-1:0] i_stamp_not_empty,

    // count events
    input hsr_parse_count_t [PORT_N-1:0] i_parse_count,
    input hsr_dd_count_t    [PORT_N-1:0] i_dd_count,
    input hsr_fwd_count_t   [PORT_N-1:0] i_fwd_count,
    input hsr_tx_count_t    [PORT_N-1:0] i_tx_count,
    input hsr_rx_count_t    [PORT_N-1:0] i_rx_count,
    input hsr_htx_count_t                i_htx_count,

    output logic o_irq
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [31:0] ID_VALUE = 32'h5442_4853;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [HOST_RING_FILL_W-1:0] HEADROOM_RESET = HOST_RING_FILL_W'(3200);
  localparam logic [PORT_N-1:0] PORT_ENABLE_RESET = '1;

  // counter blocks: 16 per port, then the host transmit counters
  localparam int unsigned PORT_COUNT_N = 16;
  localparam int unsigned HOST_COUNT_N = 2;
  localparam int unsigned COUNT_N = PORT_N * PORT_COUNT_N + HOST_COUNT_N;
  localparam int unsigned COUNT_IDX_W = $clog2(COUNT_N);
  localparam int unsigned HOST_COUNT_BASE = PORT_N * PORT_COUNT_N;

  // event slot of each counter inside a port block, from the map offsets
  function automatic int unsigned slot(input logic [15:0] offset, input logic [15:0] base);
    return 32'(offset - base) / 4;
  endfunction

  localparam int unsigned C_RECEIVED = slot(REG_RECEIVED_A, REG_RECEIVED_A);
  localparam int unsigned C_FORWARDED = slot(REG_FORWARDED_A, REG_RECEIVED_A);
  localparam int unsigned C_OWN_REMOVED = slot(REG_OWN_REMOVED_A, REG_RECEIVED_A);
  localparam int unsigned C_FWD_DUP = slot(REG_FWD_DUP_A, REG_RECEIVED_A);
  localparam int unsigned C_HOST_DUP = slot(REG_HOST_DUP_A, REG_RECEIVED_A);
  localparam int unsigned C_NOT_ADMITTED = slot(REG_NOT_ADMITTED_A, REG_RECEIVED_A);
  localparam int unsigned C_STOMPED = slot(REG_STOMPED_A, REG_RECEIVED_A);
  localparam int unsigned C_UNTAGGED = slot(REG_UNTAGGED_A, REG_RECEIVED_A);
  localparam int unsigned C_LSDU_ERR = slot(REG_LSDU_ERR_A, REG_RECEIVED_A);
  localparam int unsigned C_CRC_ERR = slot(REG_CRC_ERR_A, REG_RECEIVED_A);
  localparam int unsigned C_RING_DROP = slot(REG_RING_DROP_A, REG_RECEIVED_A);
  localparam int unsigned C_DELIVERED = slot(REG_DELIVERED_A, REG_RECEIVED_A);
  localparam int unsigned C_FWD_DROPPED = slot(REG_FWD_DROPPED_A, REG_RECEIVED_A);
  localparam int unsigned C_OVERSIZE_CUT = slot(REG_OVERSIZE_CUT_A, REG_RECEIVED_A);
  localparam int unsigned C_SENT_FWD = slot(REG_SENT_FWD_A, REG_RECEIVED_A);
  localparam int unsigned C_SENT_LOCAL = slot(REG_SENT_LOCAL_A, REG_RECEIVED_A);
  localparam int unsigned C_TX_DROP_SIZE = slot(REG_HOST_TX_DROP_SIZE, REG_HOST_TX_DROP_SIZE);
  localparam int unsigned C_TX_STORED = slot(REG_HOST_TX_STORED, REG_HOST_TX_DROP_SIZE);

  // interrupt status bits
  localparam int unsigned IRQ_TS_A = 0;
  localparam int unsigned IRQ_TS_B = 1;
  localparam int unsigned IRQ_RX_AVAIL = 2;
  localparam int unsigned IRQ_RX_DROP = 3;
  localparam int unsigned IRQ_NOT_ADMITTED = 4;
  localparam int unsigned IRQ_TX_DROP = 5;
  localparam int unsigned IRQ_BITS = 6;

  // fields of NODE_CTRL
  localparam int unsigned CTRL_FWD = 8;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic                   is_count_a;
  logic                   is_count_b;
  logic                   is_count_host;
  logic                   is_count;
  logic [COUNT_IDX_W-1:0] count_index;
  logic                   known;
  logic                   read_only;
  logic                   do_write;
  logic                   do_read;

  assign is_count_a = i_loc_addr[15:6] == REG_RECEIVED_A[15:6];
  assign is_count_b = i_loc_addr[15:6] == REG_RECEIVED_B[15:6];
  assign is_count_host = (i_loc_addr[15:2] >= REG_HOST_TX_DROP_SIZE[15:2]) &&
                         (i_loc_addr[15:2] <= REG_HOST_TX_STORED[15:2]);
  assign is_count = is_count_a || is_count_b || is_count_host;

  always_comb begin
    if (is_count_host) begin
      count_index = COUNT_IDX_W'(HOST_COUNT_BASE) + COUNT_IDX_W'(i_loc_addr[2]);
    end else begin
      count_index = COUNT_IDX_W'({is_count_b, i_loc_addr[5:2]});
    end
  end

  always_comb begin
    case (i_loc_addr)
      REG_ID, REG_VERSION, REG_SCRATCH, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_RX_HEADROOM,
      REG_NODE_CTRL, REG_NET_ID, REG_MAC_LO, REG_MAC_HI, REG_MCAST_LO, REG_MCAST_HI,
      REG_RX_PHY_DELAY_A, REG_RX_PHY_DELAY_B, REG_TX_PHY_DELAY_A, REG_TX_PHY_DELAY_B,
      REG_PORT_STATUS, REG_FWD_FILL, REG_RING_STATUS_A, REG_RING_STATUS_B, REG_HOST_TX_FILL,
      REG_HOST_TX_UNSENT,
      REG_TS_A_TAG, REG_TS_A_NS, REG_TS_A_SEC_LO, REG_TS_A_SEC_HI,
      REG_TS_B_TAG, REG_TS_B_NS, REG_TS_B_SEC_LO, REG_TS_B_SEC_HI:
      known = 1'b1;
      default: known = is_count;
    endcase
  end

  always_comb begin
    case (i_loc_addr)
      REG_ID, REG_VERSION, REG_PORT_STATUS, REG_FWD_FILL, REG_RING_STATUS_A, REG_RING_STATUS_B,
      REG_HOST_TX_FILL, REG_HOST_TX_UNSENT,
      REG_TS_A_TAG, REG_TS_A_NS, REG_TS_A_SEC_LO, REG_TS_A_SEC_HI,
      REG_TS_B_TAG, REG_TS_B_NS, REG_TS_B_SEC_LO, REG_TS_B_SEC_HI:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  assign o_loc_err = !known || (i_loc_write && read_only);
  assign do_write  = i_loc_valid && i_loc_write && known && !read_only;
  assign do_read   = i_loc_valid && !i_loc_write && known;

  // ===========================================================================
  // Settings
  // ===========================================================================

  logic [                31:0]       scratch_r;
  logic [        IRQ_BITS-1:0]       irq_enable_r;
  logic [HOST_RING_FILL_W-1:0]       headroom_r;
  logic [          PORT_N-1:0]       port_enable_r;
  logic                              fwd_enable_r;
  logic [        NET_ID_W-1:0]       net_id_r;
  logic [                31:0]       mac_stage_r;
  logic [                47:0]       mac_r;
  logic [                31:0]       mcast_stage_r;
  logic [         MCAST_N-1:0]       mcast_r;
  logic [          PORT_N-1:0][15:0] rx_delay_r;
  logic [          PORT_N-1:0][15:0] tx_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r     <= '0;
      irq_enable_r  <= '0;
      headroom_r    <= HEADROOM_RESET;
      port_enable_r <= PORT_ENABLE_RESET;
      fwd_enable_r  <= 1'b1;
      net_id_r      <= '0;
      mac_stage_r   <= '0;
      mac_r         <= '0;
      mcast_stage_r <= '0;
      mcast_r       <= '0;
      rx_delay_r    <= '0;
      tx_delay_r    <= '0;
    end else if (do_write) begin
      case (i_loc_addr)
        REG_SCRATCH:        scratch_r <= i_loc_wdata;
        REG_IRQ_ENABLE:     irq_enable_r <= i_loc_wdata[IRQ_BITS-1:0];
        REG_RX_HEADROOM:    headroom_r <= i_loc_wdata[HOST_RING_FILL_W-1:0];
        REG_NODE_CTRL: begin
          port_enable_r <= i_loc_wdata[PORT_N-1:0];
          fwd_enable_r  <= i_loc_wdata[CTRL_FWD];
        end
        REG_NET_ID:         net_id_r <= i_loc_wdata[NET_ID_W-1:0];
        REG_MAC_LO:         mac_stage_r <= i_loc_wdata;
        REG_MAC_HI:         mac_r <= {i_loc_wdata[15:0], mac_stage_r};
        REG_MCAST_LO:       mcast_stage_r <= i_loc_wdata;
        REG_MCAST_HI:       mcast_r <= {i_loc_wdata, mcast_stage_r};
        REG_RX_PHY_DELAY_A: rx_delay_r[PORT_A] <= i_loc_wdata[15:0];
        REG_RX_PHY_DELAY_B: rx_delay_r[PORT_B] <= i_loc_wdata[15:0];
        REG_TX_PHY_DELAY_A: tx_delay_r[PORT_A] <= i_loc_wdata[15:0];
        REG_TX_PHY_DELAY_B: tx_delay_r[PORT_B] <= i_loc_wdata[15:0];
        default:            ;
      endcase
    end
  end

  always_comb begin
    o_cfg              = '0;
    o_cfg.own_mac      = mac_r;
    o_cfg.net_id       = net_id_r;
    o_cfg.mcast_filter = mcast_r;
    o_cfg.fwd_enable   = fwd_enable_r;
    o_cfg.port_enable  = port_enable_r;
  end

  assign o_rx_phy_delay_ns = rx_delay_r;
  assign o_tx_phy_delay_ns = tx_delay_r;
  assign o_headroom        = headroom_r;

  // ===========================================================================
  // Egress stamps
  // ===========================================================================

  // The oldest entry of each FIFO waits in a holding register, because the
  // FIFO answers a pop one cycle late and window 0 answers at once.
  logic    [PORT_N-1:0] stamp_take;
  logic    [PORT_N-1:0] held_r;
  logic    [PORT_N-1:0] held_lost_r;
  stamp_t  [PORT_N-1:0] held_stamp_r;
  logic    [PORT_N-1:0] pending_r;
  tstamp_t [PORT_N-1:0] snap_r;

  assign stamp_take[PORT_A] = do_read && (i_loc_addr == REG_TS_A_TAG);
  assign stamp_take[PORT_B] = do_read && (i_loc_addr == REG_TS_B_TAG);

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      o_stamp_pop[port] = (!held_r[port] || stamp_take[port]) && i_stamp_not_empty[port] &&
                          !pending_r[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      held_lost_r <= '0;
      pending_r   <= '0;
      snap_r      <= '0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        pending_r[port] <= o_stamp_pop[port];
        if (pending_r[port]) begin
          held_r[port]      <= i_stamp_valid[port];
          held_lost_r[port] <= i_stamp_lost[port];
        end else if (stamp_take[port]) begin
          held_r[port]      <= 1'b0;
          held_lost_r[port] <= 1'b0;
        end
        if (stamp_take[port]) snap_r[port] <= held_r[port] ? held_stamp_r[port].ts : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      if (pending_r[port]) held_stamp_r[port] <= i_stamp[port];
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [  PORT_N-1:0] ts_level_r;
  logic                rx_avail_r;
  logic                rx_drop_r;
  logic                not_admitted_r;
  logic                tx_drop_r;
  logic                irq_r;
  logic                rx_drop_event;
  logic                not_admitted_event;
  logic                irq_clear;
  logic [IRQ_BITS-1:0] irq_status;

  always_comb begin
    rx_drop_event      = 1'b0;
    not_admitted_event = 1'b0;
    for (int port = 0; port < PORT_N; port++) begin
      rx_drop_event      = rx_drop_event || i_rx_count[port].ring_drop;
      not_admitted_event = not_admitted_event || i_fwd_count[port].not_admitted;
    end
  end

  assign irq_clear = do_write && (i_loc_addr == REG_IRQ_STATUS);

  always_comb begin
    irq_status                   = '0;
    irq_status[IRQ_TS_A]         = ts_level_r[PORT_A];
    irq_status[IRQ_TS_B]         = ts_level_r[PORT_B];
    irq_status[IRQ_RX_AVAIL]     = rx_avail_r;
    irq_status[IRQ_RX_DROP]      = rx_drop_r;
    irq_status[IRQ_NOT_ADMITTED] = not_admitted_r;
    irq_status[IRQ_TX_DROP]      = tx_drop_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_level_r     <= '0;
      rx_avail_r     <= 1'b0;
      rx_drop_r      <= 1'b0;
      not_admitted_r <= 1'b0;
      tx_drop_r      <= 1'b0;
      irq_r          <= 1'b0;
    end else begin
      ts_level_r <= held_r | pending_r | i_stamp_not_empty;
      rx_avail_r <= (i_host_status.ring_frames[PORT_A] != '0) ||
                    (i_host_status.ring_frames[PORT_B] != '0);

      if (rx_drop_event) rx_drop_r <= 1'b1;
      else if (irq_clear && i_loc_wdata[IRQ_RX_DROP]) rx_drop_r <= 1'b0;

      if (not_admitted_event) not_admitted_r <= 1'b1;
      else if (irq_clear && i_loc_wdata[IRQ_NOT_ADMITTED]) not_admitted_r <= 1'b0;

      if (i_htx_count.tx_drop_size) tx_drop_r <= 1'b1;
      else if (irq_clear && i_loc_wdata[IRQ_TX_DROP]) tx_drop_r <= 1'b0;

      irq_r <= |(irq_status & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNT_N-1:0] count_event;
  logic [       31:0] count_rdata;

  always_comb begin
    count_event = '0;
    for (int port = 0; port < PORT_N; port++) begin
      count_event[port*PORT_COUNT_N+C_RECEIVED]     = i_parse_count[port].received;
      count_event[port*PORT_COUNT_N+C_FORWARDED]    = i_fwd_count[port].forwarded;
      count_event[port*PORT_COUNT_N+C_OWN_REMOVED]  = i_parse_count[port].own_removed;
      count_event[port*PORT_COUNT_N+C_FWD_DUP]      = i_dd_count[port].fwd_dup;
      count_event[port*PORT_COUNT_N+C_HOST_DUP]     = i_dd_count[port].host_dup;
      count_event[port*PORT_COUNT_N+C_NOT_ADMITTED] = i_fwd_count[port].not_admitted;
      count_event[port*PORT_COUNT_N+C_STOMPED]      = i_tx_count[port].stomped;
      count_event[port*PORT_COUNT_N+C_UNTAGGED]     = i_parse_count[port].untagged;
      count_event[port*PORT_COUNT_N+C_LSDU_ERR]     = i_parse_count[port].lsdu_err;
      count_event[port*PORT_COUNT_N+C_CRC_ERR]      = i_parse_count[port].crc_err;
      count_event[port*PORT_COUNT_N+C_RING_DROP]    = i_rx_count[port].ring_drop;
      count_event[port*PORT_COUNT_N+C_DELIVERED]    = i_rx_count[port].delivered;
      count_event[port*PORT_COUNT_N+C_FWD_DROPPED]  = i_fwd_count[port].dropped;
      count_event[port*PORT_COUNT_N+C_OVERSIZE_CUT] = i_fwd_count[port].oversize_cut;
      count_event[port*PORT_COUNT_N+C_SENT_FWD]     = i_tx_count[port].sent_fwd;
      count_event[port*PORT_COUNT_N+C_SENT_LOCAL]   = i_tx_count[port].sent_local;
    end
    count_event[HOST_COUNT_BASE+C_TX_DROP_SIZE] = i_htx_count.tx_drop_size;
    count_event[HOST_COUNT_BASE+C_TX_STORED]    = i_htx_count.tx_stored;
  end

  tbr_hsr_regs_count #(
      .COUNT_N(COUNT_N),
      .INDEX_W(COUNT_IDX_W)
  ) u_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(count_event),
      .i_clear(do_write && is_count),
      .i_index(count_index),
      .o_rdata(count_rdata)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    o_loc_rdata = '0;
    if (is_count) begin
      o_loc_rdata = count_rdata;
    end else begin
      case (i_loc_addr)
        REG_ID: o_loc_rdata = ID_VALUE;
        REG_VERSION: o_loc_rdata = VERSION_VALUE;
        REG_SCRATCH: o_loc_rdata = scratch_r;
        REG_IRQ_STATUS: o_loc_rdata = 32'(irq_status);
        REG_IRQ_ENABLE: o_loc_rdata = 32'(irq_enable_r);
        REG_RX_HEADROOM: o_loc_rdata = 32'(headroom_r);
        REG_NODE_CTRL: o_loc_rdata = 32'(port_enable_r) | (32'(fwd_enable_r) << CTRL_FWD);
        REG_NET_ID: o_loc_rdata = 32'(net_id_r);
        REG_MAC_LO: o_loc_rdata = mac_stage_r;
        REG_MAC_HI: o_loc_rdata = 32'(mac_r[47:32]);
        REG_MCAST_LO: o_loc_rdata = mcast_stage_r;
        REG_MCAST_HI: o_loc_rdata = mcast_r[63:32];
        REG_RX_PHY_DELAY_A: o_loc_rdata = 32'(rx_delay_r[PORT_A]);
        REG_RX_PHY_DELAY_B: o_loc_rdata = 32'(rx_delay_r[PORT_B]);
        REG_TX_PHY_DELAY_A: o_loc_rdata = 32'(tx_delay_r[PORT_A]);
        REG_TX_PHY_DELAY_B: o_loc_rdata = 32'(tx_delay_r[PORT_B]);
        REG_PORT_STATUS: o_loc_rdata = 32'(i_up);
        REG_FWD_FILL: o_loc_rdata = 32'(i_fwd_fill[PORT_A]) | (32'(i_fwd_fill[PORT_B]) << 16);
        REG_RING_STATUS_A:
        o_loc_rdata = 32'(i_host_status.ring_fill[PORT_A]) |
                      (32'(i_host_status.ring_frames[PORT_A]) << 16);
        REG_RING_STATUS_B:
        o_loc_rdata = 32'(i_host_status.ring_fill[PORT_B]) |
                      (32'(i_host_status.ring_frames[PORT_B]) << 16);
        REG_HOST_TX_FILL:
        o_loc_rdata = 32'(i_host_status.exp_fill) | (32'(i_host_status.nrm_fill) << 16);
        REG_HOST_TX_UNSENT: o_loc_rdata = 32'(i_host_status.unsent);
        REG_TS_A_TAG: o_loc_rdata = stamp_tag_word(PORT_A);
        REG_TS_A_NS: o_loc_rdata = 32'(snap_r[PORT_A].ns);
        REG_TS_A_SEC_LO: o_loc_rdata = snap_r[PORT_A].sec[31:0];
        REG_TS_A_SEC_HI: o_loc_rdata = 32'(snap_r[PORT_A].sec[SEC_W-1:32]);
        REG_TS_B_TAG: o_loc_rdata = stamp_tag_word(PORT_B);
        REG_TS_B_NS: o_loc_rdata = 32'(snap_r[PORT_B].ns);
        REG_TS_B_SEC_LO: o_loc_rdata = snap_r[PORT_B].sec[31:0];
        REG_TS_B_SEC_HI: o_loc_rdata = 32'(snap_r[PORT_B].sec[SEC_W-1:32]);
        default: o_loc_rdata = '0;
      endcase
    end
  end

  function automatic logic [31:0] stamp_tag_word(input int unsigned port);
    logic [31:0] word;
    word     = '0;
    word[31] = held_r[port];
    word[30] = held_r[port] && held_lost_r[port];
    if (held_r[port]) word[TS_TAG_W-1:0] = held_stamp_r[port].tag;
    return word;
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_err_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_loc_valid && o_loc_err) || !do_write);

  a_rx_drop_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_drop_event |=> rx_drop_r);

  a_not_admitted_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) not_admitted_event |=> not_admitted_r);

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == ($past(
      i_rst_n
  ) && $past(
      |(irq_status & irq_enable_r)
  )));

  for (genvar port = 0; port < PORT_N; port++) begin : g_stamp_sva
    // one pop at a time, and only of a FIFO that holds an entry
    a_pop_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stamp_pop[port] |-> i_stamp_not_empty[port] && !pending_r[port]);

    a_pop_answered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r[port] |-> i_stamp_valid[port]);

    // the holding register is never overwritten before it is read
    a_held_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r[port] && !stamp_take[port] |=> held_r[port] && $stable(
        held_stamp_r[port]
    ));
  end
`endif

endmodule
