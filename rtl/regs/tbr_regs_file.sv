// =============================================================================
// tbr_regs_file.sv : window 0 registers, counters and interrupts
// =============================================================================

module tbr_regs_file
  import tbr_pkg::*;
  import tbr_regs_pkg::*;
  import tbr_regs_map_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // access from the executor, answered in the same cycle
    input  logic                  i_loc_valid,
    input  logic                  i_loc_write,
    input  logic [REG_ADDR_W-1:0] i_loc_addr,
    input  logic [          31:0] i_loc_wdata,
    output logic [          31:0] o_loc_rdata,
    output logic                  o_loc_err,

    // receive events and ring status
    input count_event_t [PORT_N-1:0]               i_count,
    input logic         [PORT_N-1:0]               i_ts_valid,
    input tstamp_t      [PORT_N-1:0]               i_ts,
    input logic         [PORT_N-1:0][  FILL_W-1:0] i_fill,
    input logic         [PORT_N-1:0][FRAMES_W-1:0] i_frames,
    input logic         [ IRQ_N-1:0]               i_irq,

    // settings
    output logic [FILL_W-1:0]       o_headroom,
    output logic [PORT_N-1:0][15:0] o_phy_delay_ns,
    output logic                    o_irq
);

  localparam int unsigned CNT_IDX_W = 5;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic                 is_count;
  logic                 count_port;
  logic [CNT_IDX_W-1:0] count_idx;
  logic                 known;
  logic                 read_only;
  logic                 do_write;
  logic                 do_read;

  assign is_count   = ((i_loc_addr[15:7] == REG_RX_GOOD_A[15:7]) ||
                       (i_loc_addr[15:7] == REG_RX_GOOD_B[15:7])) &&
                      (32'(i_loc_addr[6:2]) < COUNT_N);
  assign count_port = i_loc_addr[7] == REG_RX_GOOD_B[7];
  assign count_idx = i_loc_addr[6:2];

  always_comb begin
    case (i_loc_addr)
      REG_ID, REG_VERSION, REG_SCRATCH, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_RX_HEADROOM,
      REG_RING_STATUS_A, REG_RING_STATUS_B, REG_PHY_DELAY_A, REG_PHY_DELAY_B,
      REG_TS_A_NS, REG_TS_A_SEC_LO, REG_TS_A_SEC_HI,
      REG_TS_B_NS, REG_TS_B_SEC_LO, REG_TS_B_SEC_HI:
      known = 1'b1;
      default: known = is_count;
    endcase
  end

  // a write of a read-only register is refused like an unimplemented one
  always_comb begin
    case (i_loc_addr)
      REG_ID, REG_VERSION, REG_RING_STATUS_A, REG_RING_STATUS_B,
      REG_TS_A_NS, REG_TS_A_SEC_LO, REG_TS_A_SEC_HI,
      REG_TS_B_NS, REG_TS_B_SEC_LO, REG_TS_B_SEC_HI:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  assign o_loc_err = !known || (i_loc_write && read_only);
  assign do_write  = i_loc_valid && i_loc_write && known && !read_only;
  assign do_read   = i_loc_valid && !i_loc_write && known;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  logic [        31:0]       scratch_r;
  logic [IRQ_BITS-1:0]       irq_enable_r;
  logic [  FILL_W-1:0]       headroom_r;
  logic [  PORT_N-1:0][15:0] phy_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r    <= '0;
      irq_enable_r <= '0;
      headroom_r   <= HEADROOM_RESET;
      phy_delay_r  <= '0;
    end else if (do_write) begin
      case (i_loc_addr)
        REG_SCRATCH:     scratch_r <= i_loc_wdata;
        REG_IRQ_ENABLE:  irq_enable_r <= i_loc_wdata[IRQ_BITS-1:0];
        REG_RX_HEADROOM: headroom_r <= i_loc_wdata[FILL_W-1:0];
        REG_PHY_DELAY_A: phy_delay_r[PORT_A] <= i_loc_wdata[15:0];
        REG_PHY_DELAY_B: phy_delay_r[PORT_B] <= i_loc_wdata[15:0];
        default:         ;
      endcase
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic                rx_drop_r;
  logic                rx_avail_r;
  logic [   IRQ_N-1:0] irq_level_r;
  logic                irq_r;
  logic                drop_event;
  logic [IRQ_BITS-1:0] irq_status;

  always_comb begin
    drop_event = 1'b0;
    for (int port = 0; port < PORT_N; port++) begin
      drop_event = drop_event || i_count[port][CNT_HOST_DROP_ROOM] ||
                   i_count[port][CNT_HOST_DROP_HEADROOM];
    end
  end

  always_comb begin
    irq_status                   = '0;
    irq_status[IRQ_BIT_RX_AVAIL] = rx_avail_r;
    irq_status[IRQ_BIT_RX_DROP]  = rx_drop_r;
    irq_status[IRQ_BIT_SUB]      = irq_level_r[IRQ_SUB];
    irq_status[IRQ_BIT_TX]       = irq_level_r[IRQ_TX];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_drop_r   <= 1'b0;
      rx_avail_r  <= 1'b0;
      irq_level_r <= '0;
      irq_r       <= 1'b0;
    end else begin
      if (drop_event) begin
        rx_drop_r <= 1'b1;
      end else if (do_write && (i_loc_addr == REG_IRQ_STATUS) && i_loc_wdata[IRQ_BIT_RX_DROP]) begin
        rx_drop_r <= 1'b0;
      end
      rx_avail_r  <= (i_frames[PORT_A] != '0) || (i_frames[PORT_B] != '0);
      irq_level_r <= i_irq;
      irq_r       <= |(irq_status & irq_enable_r);
    end
  end

  // ===========================================================================
  // Time stamps
  // ===========================================================================

  tstamp_t [PORT_N-1:0]            ts_r;
  logic    [PORT_N-1:0]            ts_seen_r;
  logic    [PORT_N-1:0][SEC_W-1:0] ts_snap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r      <= '0;
      ts_seen_r <= '0;
      ts_snap_r <= '0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        if (i_ts_valid[port]) begin
          ts_r[port]      <= i_ts[port];
          ts_seen_r[port] <= 1'b1;
        end
      end
      if (do_read && (i_loc_addr == REG_TS_A_NS)) ts_snap_r[PORT_A] <= ts_r[PORT_A].sec;
      if (do_read && (i_loc_addr == REG_TS_B_NS)) ts_snap_r[PORT_B] <= ts_r[PORT_B].sec;
    end
  end

  // ===========================================================================
  // Receive counters
  // ===========================================================================

  logic [PORT_N-1:0][COUNT_N-1:0][31:0] count_r;
  logic [PORT_N-1:0][COUNT_N-1:0]       count_clear;
  logic [PORT_N-1:0][COUNT_N-1:0][31:0] count_nxt;

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      for (int idx = 0; idx < COUNT_N; idx++) begin
        count_clear[port][idx] = do_write && is_count && (count_port == 1'(port)) &&
                                 (count_idx == CNT_IDX_W'(idx));
      end
    end
  end

  // The increment is formed from the counter alone and the clear picks last,
  // so the decode of an AXI write only drives the final select.
  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      for (int idx = 0; idx < COUNT_N; idx++) begin
        logic [31:0] counted;
        counted = count_r[port][idx];
        if (i_count[port][idx] && (count_r[port][idx] != '1)) counted = count_r[port][idx] + 1'b1;
        if (count_clear[port][idx]) count_nxt[port][idx] = 32'(i_count[port][idx]);
        else count_nxt[port][idx] = counted;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        for (int idx = 0; idx < COUNT_N; idx++) begin
          count_r[port][idx] <= count_nxt[port][idx];
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    o_loc_rdata = '0;
    if (is_count) begin
      for (int idx = 0; idx < COUNT_N; idx++) begin
        if (count_idx == CNT_IDX_W'(idx)) o_loc_rdata = count_r[count_port][idx];
      end
    end else begin
      case (i_loc_addr)
        REG_ID:            o_loc_rdata = ID_VALUE;
        REG_VERSION:       o_loc_rdata = VERSION_VALUE;
        REG_SCRATCH:       o_loc_rdata = scratch_r;
        REG_IRQ_STATUS:    o_loc_rdata = 32'(irq_status);
        REG_IRQ_ENABLE:    o_loc_rdata = 32'(irq_enable_r);
        REG_RX_HEADROOM:   o_loc_rdata = 32'(headroom_r);
        REG_RING_STATUS_A: o_loc_rdata = {7'b0, i_frames[PORT_A], 3'b0, i_fill[PORT_A]};
        REG_RING_STATUS_B: o_loc_rdata = {7'b0, i_frames[PORT_B], 3'b0, i_fill[PORT_B]};
        REG_PHY_DELAY_A:   o_loc_rdata = 32'(phy_delay_r[PORT_A]);
        REG_PHY_DELAY_B:   o_loc_rdata = 32'(phy_delay_r[PORT_B]);
        REG_TS_A_NS:       o_loc_rdata = {ts_seen_r[PORT_A], 1'b0, ts_r[PORT_A].ns};
        REG_TS_A_SEC_LO:   o_loc_rdata = ts_snap_r[PORT_A][31:0];
        REG_TS_A_SEC_HI:   o_loc_rdata = 32'(ts_snap_r[PORT_A][SEC_W-1:32]);
        REG_TS_B_NS:       o_loc_rdata = {ts_seen_r[PORT_B], 1'b0, ts_r[PORT_B].ns};
        REG_TS_B_SEC_LO:   o_loc_rdata = ts_snap_r[PORT_B][31:0];
        REG_TS_B_SEC_HI:   o_loc_rdata = 32'(ts_snap_r[PORT_B][SEC_W-1:32]);
        default:           o_loc_rdata = '0;
      endcase
    end
  end

  assign o_headroom     = headroom_r;
  assign o_phy_delay_ns = phy_delay_r;
  assign o_irq          = irq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a drop sets RX_DROP even in the cycle of a clearing write
  a_drop_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_event |=> rx_drop_r);

  // o_irq follows the enabled status bits by one cycle, and a reset cycle
  // clears it even when the bits were set in that cycle
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == ($past(
      i_rst_n
  ) && $past(
      |(irq_status & irq_enable_r)
  )));

  // an unimplemented address is never written
  a_err_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_loc_valid && o_loc_err) || !do_write);
`endif

endmodule
