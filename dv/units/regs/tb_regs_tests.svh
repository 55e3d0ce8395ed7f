// =============================================================================
// tb_regs_tests.svh : test sequences of the tbr_regs testbench
// =============================================================================

// ===========================================================================
// Reset checks and the access in the first cycle after reset
// ===========================================================================

bit reset_seen_r;

always @(posedge clk) begin
  if (!rst_n && reset_seen_r) begin
    check(!awready && !wready && !arready, "AXI4-Lite ready high during reset");
    check(!tvalid, "tvalid high during reset");
    check(!bvalid && !rvalid, "AXI4-Lite response during reset");
    for (int unit = 1; unit < UNIT_N; unit++) begin
      check(!cfg_req[unit].valid, "cfg request during reset");
    end
  end
  reset_seen_r <= !rst_n;
end

// AW, W and AR to SCRATCH are raised in the first cycle after the reset, so
// the write and the read become pending in the same cycle
task automatic reset_then_access(int cycles, logic [31:0] value);
  bit          got_b;
  bit          got_r;
  logic [31:0] read_data;
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n   <= 1'b1;
  awvalid <= 1'b1;
  awaddr  <= A_SCRATCH;
  wvalid  <= 1'b1;
  wdata   <= value;
  wstrb   <= 4'hF;
  arvalid <= 1'b1;
  araddr  <= A_SCRATCH;
  bready  <= 1'b1;
  rready  <= 1'b1;
  fork
    begin
      do @(posedge clk); while (!awready);
      awvalid <= 1'b0;
    end
    begin
      do @(posedge clk); while (!wready);
      wvalid <= 1'b0;
    end
    begin
      do @(posedge clk); while (!arready);
      arvalid <= 1'b0;
    end
  join
  got_b = 1'b0;
  got_r = 1'b0;
  while (!got_b || !got_r) begin
    @(posedge clk);
    if (bvalid && bready) begin
      got_b = 1'b1;
      check(bresp == AXI_RESP_OKAY, "first write after reset: bresp");
      bready <= 1'b0;
    end
    if (rvalid && rready) begin
      got_r     = 1'b1;
      read_data = rdata;
      check(rresp == AXI_RESP_OKAY, "first read after reset: rresp");
      rready <= 1'b0;
    end
  end
  check(
      read_data == value, $sformatf(
      "read pending with the write in one cycle saw %08h, expected the write %08h", read_data, value
      ));
endtask

// ===========================================================================
// AXI4-Lite, window 0 and the configuration bus
// ===========================================================================

task automatic test_axil();
  logic [31:0] value;
  logic [31:0] shadow       [UNIT_N] [64];
  logic [ 1:0] resp;
  bit          ok;
  int          cfg_before;
  logic [19:0] unimplemented[     9];

  unimplemented = '{
      20'h0000C,
      20'h0001C,
      20'h00028,
      20'h0005C,
      20'h00130,
      20'h001B0,
      20'h00200,
      20'h0FFFC,
      20'h000F0
  };
  tready_pct = 100;
  reset_then_access(3, 32'hA5A5_0001);

  // identification and read-only registers
  rd_check(A_ID, 32'h5442_5250, AXI_RESP_OKAY, "ID");
  rd_check(A_VERSION, 32'h0001_0000, AXI_RESP_OKAY, "VERSION");
  wr_check(A_ID, 32'h1234_5678, AXI_RESP_SLVERR, "ID is read-only");
  rd_check(A_ID, 32'h5442_5250, AXI_RESP_OKAY, "ID after write");
  rd_check(A_RING_STATUS_A, 32'h0, AXI_RESP_OKAY, "ring A idle");
  wr_check(A_RING_STATUS_B, 32'hFFFF_FFFF, AXI_RESP_SLVERR, "ring status is read-only");
  rd_check(A_RING_STATUS_B, 32'h0, AXI_RESP_OKAY, "ring B idle");
  rd_check(A_TS_A_NS, 32'h0, AXI_RESP_OKAY, "no time stamp yet");
  rd_check(A_TS_A_SEC_HI, 32'h0, AXI_RESP_OKAY, "no time stamp yet");
  for (int idx = 0; idx < N_COUNTERS; idx++) begin
    rd_check(A_COUNT_B + 20'(4 * idx), 32'h0, AXI_RESP_OKAY, "counter after reset");
    wr_check(A_COUNT_A + 20'(4 * idx), 32'h55, AXI_RESP_OKAY, "counter clear");
    rd_check(A_COUNT_A + 20'(4 * idx), 32'h0, AXI_RESP_OKAY, "counter after clear");
  end

  // read-write registers
  rd_check(A_SCRATCH, 32'hA5A5_0001, AXI_RESP_OKAY, "SCRATCH from the first access");
  for (int i = 0; i < 8; i++) begin
    value = $urandom;
    wr_check(A_SCRATCH, value, AXI_RESP_OKAY, "SCRATCH");
    rd_check(A_SCRATCH, value, AXI_RESP_OKAY, "SCRATCH");
  end
  rd_check(A_RX_HEADROOM, 32'(HEADROOM_DEF), AXI_RESP_OKAY, "RX_HEADROOM reset");
  wr_check(A_RX_HEADROOM, 32'hFFFF_FFFF, AXI_RESP_OKAY, "RX_HEADROOM");
  rd_check(A_RX_HEADROOM, 32'h0000_1FFF, AXI_RESP_OKAY, "RX_HEADROOM field");
  wr_check(A_RX_HEADROOM, 32'(HEADROOM_DEF), AXI_RESP_OKAY, "RX_HEADROOM");
  wr_check(A_IRQ_ENABLE, 32'hFFFF_FFF0, AXI_RESP_OKAY, "IRQ_ENABLE");
  rd_check(A_IRQ_ENABLE, 32'h0, AXI_RESP_OKAY, "IRQ_ENABLE field");
  wr_check(A_PHY_DELAY_A, 32'hDEAD_0123, AXI_RESP_OKAY, "PHY_DELAY_A");
  wr_check(A_PHY_DELAY_B, 32'h0000_FEDC, AXI_RESP_OKAY, "PHY_DELAY_B");
  rd_check(A_PHY_DELAY_A, 32'h0000_0123, AXI_RESP_OKAY, "PHY_DELAY_A");
  rd_check(A_PHY_DELAY_B, 32'h0000_FEDC, AXI_RESP_OKAY, "PHY_DELAY_B");
  check(phy_delay[PORT_A] == 16'h0123, "o_phy_delay_ns A");
  check(phy_delay[PORT_B] == 16'hFEDC, "o_phy_delay_ns B");

  // address bits [1:0] are ignored
  value = $urandom;
  wr_check(A_SCRATCH + 20'h3, value, AXI_RESP_OKAY, "SCRATCH unaligned");
  rd_check(A_SCRATCH + 20'h1, value, AXI_RESP_OKAY, "SCRATCH unaligned");

  // unimplemented window-0 addresses
  foreach (unimplemented[i]) begin
    rd_check(unimplemented[i], 32'h0, AXI_RESP_SLVERR, "unimplemented");
    wr_check(unimplemented[i], 32'hFFFF_FFFF, AXI_RESP_SLVERR, "unimplemented");
  end
  rd_check(A_SCRATCH, value, AXI_RESP_OKAY, "SCRATCH untouched by SLVERR writes");

  // partial strobes: SLVERR, nothing written or forwarded
  cfg_before = cfg_requests;
  for (int strb = 0; strb < 15; strb++) begin
    axi_write(A_SCRATCH, 32'h0BAD_0BAD, 4'(strb), resp, ok);
    check(ok && (resp == AXI_RESP_SLVERR), $sformatf("wstrb %h: resp %0d", strb, resp));
    axi_write(20'h30010, 32'h0BAD_0BAD, 4'(strb), resp, ok);
    check(ok && (resp == AXI_RESP_SLVERR), $sformatf("cfg wstrb %h: resp %0d", strb, resp));
  end
  check(cfg_requests == cfg_before, "a partial-strobe write reached the cfg bus");
  rd_check(A_SCRATCH, value, AXI_RESP_OKAY, "SCRATCH untouched by partial strobes");

  // reserved windows
  for (int win = 7; win < 16; win++) begin
    rd_check({4'(win), 16'h0004}, 32'h0, AXI_RESP_DECERR, "reserved window");
    wr_check({4'(win), 16'h0004}, 32'h1, AXI_RESP_DECERR, "reserved window");
    axi_write({4'(win), 16'h0008}, 32'h1, 4'h3, resp, ok);
    check(ok && (resp == AXI_RESP_DECERR), "reserved window with partial strobe");
  end
  check(cfg_requests == cfg_before, "a reserved-window access reached the cfg bus");

  // configuration bus windows, with acknowledges from the first cycle on
  cfg_lat_max = 6;
  for (int unit = 1; unit < UNIT_N; unit++) begin
    for (int i = 0; i < 64; i++) shadow[unit][i] = cfg_mem[unit][i];
  end
  for (int i = 0; i < 60; i++) begin
    int          unit;
    int          word;
    logic [15:0] offset;
    unit   = rand_range(1, UNIT_N - 1);
    word   = rand_range(0, 63);
    offset = 16'(4 * word) | 16'($urandom_range(3));
    if (chance(50)) begin
      value = $urandom;
      wr_check({4'(unit), offset}, value, AXI_RESP_OKAY, "cfg write");
      shadow[unit][word] = value;
    end else begin
      rd_check({4'(unit), offset}, shadow[unit][word], AXI_RESP_OKAY, "cfg read");
    end
    check(cfg_mem[unit][word] == shadow[unit][word], "cfg memory after access");
  end
  for (int unit = 1; unit < UNIT_N; unit++) begin
    rd_check({4'(unit), 16'h0100}, 32'h0, AXI_RESP_SLVERR, "cfg err read");
    wr_check({4'(unit), 16'h8000}, 32'h1, AXI_RESP_SLVERR, "cfg err write");
  end

  // a write stream and a read stream at once on disjoint addresses
  axi_delay_max = 4;
  cfg_lat_max   = 10;
  fork
    begin
      for (int i = 0; i < 40; i++) begin
        int unit;
        int word;
        unit  = rand_range(1, UNIT_N - 1);
        word  = rand_range(0, 31);
        value = $urandom;
        if (chance(20)) begin
          wr_check(A_SCRATCH, value, AXI_RESP_OKAY, "stream SCRATCH");
        end else begin
          wr_check({4'(unit), 16'(4 * word)}, value, AXI_RESP_OKAY, "stream cfg write");
          shadow[unit][word] = value;
        end
      end
    end
    begin
      for (int i = 0; i < 40; i++) begin
        int unit;
        int word;
        unit = rand_range(1, UNIT_N - 1);
        word = rand_range(32, 63);
        case (rand_range(
            0, 3
        ))
          0: rd_check(A_ID, 32'h5442_5250, AXI_RESP_OKAY, "stream ID");
          1: rd_check({4'd9, 16'h0}, 32'h0, AXI_RESP_DECERR, "stream DECERR");
          default:
          rd_check({4'(unit), 16'(4 * word)}, shadow[unit][word], AXI_RESP_OKAY, "stream cfg read");
        endcase
      end
    end
  join
  for (int unit = 1; unit < UNIT_N; unit++) begin
    for (int word = 0; word < 64; word++) begin
      check(cfg_mem[unit][word] == shadow[unit][word], $sformatf(
            "cfg unit %0d word %0d after the streams", unit, word));
    end
  end

  // interrupt levels and enables
  wr_check(A_IRQ_ENABLE, 32'hF, AXI_RESP_OKAY, "IRQ_ENABLE");
  irq_in[IRQ_SUB] = 1'b1;
  repeat (3) @(posedge clk);
  check(irq_out, "o_irq with the supervision level enabled");
  rd_check(A_IRQ_STATUS, 32'h4, AXI_RESP_OKAY, "IRQ_STATUS.SUB");
  wr_check(A_IRQ_STATUS, 32'hF, AXI_RESP_OKAY, "IRQ_STATUS level bits ignore W1C");
  rd_check(A_IRQ_STATUS, 32'h4, AXI_RESP_OKAY, "IRQ_STATUS.SUB after W1C");
  wr_check(A_IRQ_ENABLE, 32'hB, AXI_RESP_OKAY, "IRQ_ENABLE without SUB");
  repeat (3) @(posedge clk);
  check(!irq_out, "o_irq with the supervision level disabled");
  irq_in[IRQ_SUB] = 1'b0;
  irq_in[IRQ_TX]  = 1'b1;
  repeat (3) @(posedge clk);
  check(irq_out, "o_irq with the transmit level enabled");
  rd_check(A_IRQ_STATUS, 32'h8, AXI_RESP_OKAY, "IRQ_STATUS.TX");
  irq_in[IRQ_TX] = 1'b0;
  repeat (3) @(posedge clk);
  check(!irq_out, "o_irq after the transmit level fell");
  wr_check(A_IRQ_ENABLE, 32'h0, AXI_RESP_OKAY, "IRQ_ENABLE");

  // reset while a forwarded write waits for its acknowledge
  cfg_stall = 1'b1;
  fork
    begin
      axi_write(20'h20040, 32'h1, 4'hF, resp, ok);
      check(!ok, "a write cut by reset got a response");
    end
    begin
      while (!cfg_req[2].valid) @(posedge clk);
      repeat (5) @(posedge clk);
      cfg_stall = 1'b0;
      reset_then_access(2, 32'h0F0F_0F0F);
    end
  join
  rd_check(A_SCRATCH, 32'h0F0F_0F0F, AXI_RESP_OKAY, "SCRATCH after reset");
  rd_check(A_PHY_DELAY_A, 32'h0, AXI_RESP_OKAY, "PHY_DELAY_A after reset");
  check(phy_delay == '0, "o_phy_delay_ns after reset");
  rd_check(A_RX_HEADROOM, 32'(HEADROOM_DEF), AXI_RESP_OKAY, "RX_HEADROOM after reset");
  rd_check({4'd3, 16'h0010}, shadow[3][4], AXI_RESP_OKAY, "cfg read after reset");

  // one more write and read pending in the same cycle, with the bus idle
  repeat (5) @(posedge clk);
  awvalid <= 1'b1;
  awaddr  <= {4'd5, 16'h0020};
  wvalid  <= 1'b1;
  wdata   <= 32'h600D_F00D;
  wstrb   <= 4'hF;
  arvalid <= 1'b1;
  araddr  <= {4'd5, 16'h0020};
  fork
    begin
      do @(posedge clk); while (!awready);
      awvalid <= 1'b0;
    end
    begin
      do @(posedge clk); while (!wready);
      wvalid <= 1'b0;
    end
    begin
      do @(posedge clk); while (!arready);
      arvalid <= 1'b0;
    end
  join
  fork
    begin
      bready <= 1'b1;
      do @(posedge clk); while (!bvalid);
      bready <= 1'b0;
    end
    begin
      rready <= 1'b1;
      do @(posedge clk); while (!rvalid);
      check(rdata == 32'h600D_F00D, $sformatf("cfg read after same-cycle write: %08h", rdata));
      rready <= 1'b0;
    end
  join
endtask

// ===========================================================================
// Random receive traffic with backpressure phases
// ===========================================================================

task automatic status_poll(ref bit stop);
  logic [31:0] value;
  while (!stop) begin
    rd_value(chance(50) ? A_RING_STATUS_A : A_RING_STATUS_B, value);
    check(value[12:0] <= 13'd4096 && value[24:16] <= 9'd256, $sformatf(
          "ring status out of range: %08h", value));
    repeat (rand_range(20, 200)) @(posedge clk);
  end
endtask

task automatic test_rx_random();
  bit stop;
  stop = 1'b0;
  do_reset(4);
  repeat (2) @(posedge clk);
  fork
    begin
      run_traffic(700, 3);
      stop = 1'b1;
    end
    begin
      while (!stop) begin
        case (rand_range(
            0, 5
        ))
          0: begin
            tready_pct = 0;
            long_pct   = 30;
            repeat (rand_range(8000, 16000)) @(posedge clk);
          end
          1: begin
            tready_pct = 5;
            repeat (rand_range(2000, 6000)) @(posedge clk);
          end
          2: begin
            tready_pct = 40;
            repeat (rand_range(1000, 3000)) @(posedge clk);
          end
          default: begin
            tready_pct = 100;
            long_pct   = 5;
            repeat (rand_range(1000, 3000)) @(posedge clk);
          end
        endcase
      end
    end
    status_poll(stop);
  join
  tready_pct = 90;
  wait_idle(200_000);
  check_counters();
  check_quiet_status();
  report_traffic();
  check(m_frames_out > 100, "too few frames delivered");
  check(m_count[PORT_A][C_HEADROOM] + m_count[PORT_B][C_HEADROOM] > 0, "no headroom drop happened");
  check(m_same_cycle > 0, "no same-cycle verdicts happened");
endtask

// ===========================================================================
// Headroom rule for normal and express frames
// ===========================================================================

function automatic rx_frame plain_frame(int port, int length, bit express, bit with_rct = 1'b0,
                                        logic [15:0] seq = 16'h0, logic [47:0] src = 48'h0);
  rx_frame frame;
  frame = new_frame(port, length, (src == 48'h0) ? 48'h0200_0000_0077 : src, with_rct, seq);
  frame.cls.to_host = 1'b1;
  frame.cls.express = express;
  frame.status = '0;
  return frame;
endfunction

task automatic send_and_settle(int cycles);
  while ((frame_q[PORT_A].size() != 0) || (frame_q[PORT_B].size() != 0) ||
           (cur_frame[PORT_A] != null) || (cur_frame[PORT_B] != null))
    @(posedge clk);
  repeat (cycles) @(posedge clk);
endtask

task automatic test_rx_headroom();
  int          drops_before;
  int          express_kept;
  int          prp_out;
  logic [31:0] value;

  dd_reject_pct = 0;
  frame_gap_min = 40;
  frame_gap_max = 60;
  word_gap      = 1;
  tready_pct    = 0;
  do_reset(4);
  repeat (2) @(posedge clk);
  wr_check(A_RX_HEADROOM, 32'd1000, AXI_RESP_OKAY, "RX_HEADROOM");
  model_headroom = 1000;
  wr_check(A_IRQ_ENABLE, 32'h3, AXI_RESP_OKAY, "IRQ_ENABLE");

  // normal frames up to the threshold: the first one above it is dropped
  for (int i = 0; i < 20; i++) frame_q[PORT_A].push_back(plain_frame(PORT_A, 256, 1'b0));
  send_and_settle(100);
  check(m_count[PORT_A][C_HEADROOM] > 0, "no normal frame dropped above the headroom");
  check(irq_out, "o_irq with frames available and a drop");
  rd_value(A_RING_STATUS_A, value);
  check(value[12:0] <= 13'd1000, $sformatf("ring A fill %0d above the threshold", value[12:0]));

  // express frames go on until the ring is full
  drops_before = m_count[PORT_A][C_ROOM];
  for (int i = 0; i < 60; i++) frame_q[PORT_A].push_back(plain_frame(PORT_A, 256, 1'b1));
  send_and_settle(100);
  express_kept = m_count[PORT_A][C_NON_PRP];
  check(m_count[PORT_A][C_ROOM] > drops_before, "no express frame dropped at full ring");
  check(m_max_fill[PORT_A] > 4000, $sformatf("ring A reached only %0d words", m_max_fill[PORT_A]));

  // a ring held above its headroom: each PRP frame still reaches the host once
  prp_out = m_count[PORT_A][C_PRP] + m_count[PORT_B][C_PRP];
  for (int i = 0; i < 10; i++) begin
    prp_seq++;
    frame_q[PORT_A].push_back(plain_frame(PORT_A, 200, 1'b0, 1'b1, prp_seq, 48'h0200_0000_0042));
    frame_q[PORT_B].push_back(plain_frame(PORT_B, 200, 1'b0, 1'b1, prp_seq, 48'h0200_0000_0042));
  end
  send_and_settle(100);
  check(m_count[PORT_A][C_PRP] + m_count[PORT_B][C_PRP] - prp_out == 10,
        "PRP frames lost while ring A was above its headroom");
  check(m_count[PORT_B][C_PRP] == 10, "ring B did not take the copies ring A dropped");

  // drain, then clear the sticky drop bit
  tready_pct = 100;
  wait_idle(50_000);
  rd_value(A_IRQ_STATUS, value);
  check(value[1], "IRQ_STATUS.RX_DROP after drops");
  wr_check(A_IRQ_STATUS, 32'h2, AXI_RESP_OKAY, "IRQ_STATUS W1C");
  m_drop_flag = 1'b0;
  repeat (3) @(posedge clk);
  check(!irq_out, "o_irq after the drop bit was cleared");

  // headroom 0 drops every normal frame, 4096 keeps them until the ring is full
  tready_pct = 0;
  wr_check(A_RX_HEADROOM, 32'd0, AXI_RESP_OKAY, "RX_HEADROOM 0");
  model_headroom = 0;
  drops_before   = m_count[PORT_B][C_HEADROOM];
  for (int i = 0; i < 5; i++) frame_q[PORT_B].push_back(plain_frame(PORT_B, 100, 1'b0));
  for (int i = 0; i < 3; i++) frame_q[PORT_B].push_back(plain_frame(PORT_B, 100, 1'b1));
  send_and_settle(100);
  check(m_count[PORT_B][C_HEADROOM] - drops_before == 5, "headroom 0 kept a normal frame");
  tready_pct = 100;
  wait_idle(50_000);
  tready_pct = 0;
  wr_check(A_RX_HEADROOM, 32'd4096, AXI_RESP_OKAY, "RX_HEADROOM 4096");
  model_headroom = 4096;
  drops_before   = m_count[PORT_B][C_HEADROOM];
  for (int i = 0; i < 14; i++) frame_q[PORT_B].push_back(plain_frame(PORT_B, FRAME_MAX, 1'b0));
  send_and_settle(100);
  check(m_count[PORT_B][C_HEADROOM] == drops_before, "headroom 4096 dropped for headroom");
  check(m_count[PORT_B][C_ROOM] > 0, "a full ring took a maximum frame");
  tready_pct = 70;
  wait_idle(100_000);
  check_counters();
  check_quiet_status();
  report_traffic();
endtask

// ===========================================================================
// Same-cycle verdicts, commit order, busy ring and header writes
// ===========================================================================

task automatic test_rx_sync();
  rx_frame frame;
  int      lat;
  do_reset(4);
  repeat (2) @(posedge clk);
  dd_reject_pct = 0;
  tready_pct    = 60;
  word_gap      = 0;

  // identical timing on both ports with a fixed verdict latency
  for (int round = 0; round < 6; round++) begin
    lat        = rand_range(1, DD_LAT_MAX);
    dd_lat_min = lat;
    dd_lat_max = lat;
    sync_pct   = 0;
    for (int i = 0; i < 8; i++) begin
      int length;
      length = rand_range(FRAME_MIN, 200);
      for (int port = 0; port < PORT_N; port++) begin
        frame            = plain_frame(port, length, chance(50));
        frame.gap_before = 30;
        frame_q[port].push_back(frame);
      end
    end
    send_and_settle(60);
  end
  check(m_same_cycle >= 40, $sformatf("only %0d same-cycle verdicts", m_same_cycle));

  // next frame on the edge of the busy time: one cycle early, then just in time
  for (int round = 0; round < 6; round++) begin
    lat        = rand_range(1, 6);
    dd_lat_min = lat;
    dd_lat_max = lat;
    for (int i = 0; i < 6; i++) begin
      frame            = plain_frame(PORT_A, rand_range(FRAME_MIN, 120), 1'b1);
      frame.gap_before = (i % 3 == 1) ? lat + 1 : lat + 2;
      frame_q[PORT_A].push_back(frame);
      frame            = plain_frame(PORT_B, rand_range(FRAME_MIN, 120), 1'b0);
      frame.gap_before = (i % 3 == 1) ? lat + 1 : lat + 2;
      frame_q[PORT_B].push_back(frame);
    end
    send_and_settle(60);
  end
  check(m_busy_drops >= 20, $sformatf("only %0d busy drops", m_busy_drops));

  // back-to-back short frames: a verdict waits for the previous header
  dd_lat_min = 1;
  dd_lat_max = 1;
  for (int i = 0; i < 30; i++) begin
    frame            = plain_frame(PORT_A, FRAME_MIN, 1'b0);
    frame.gap_before = 3;
    frame_q[PORT_A].push_back(frame);
  end
  send_and_settle(60);
  check(m_hdr_waits > 0, "no verdict waited for the header writer");

  // verdicts of short bad frames still open when a kept frame ends
  for (int round = 0; round < 40; round++) begin
    lat        = rand_range(12, DD_LAT_MAX);
    dd_lat_min = lat;
    dd_lat_max = lat;
    for (int i = 0; i < rand_range(1, 3); i++) begin
      frame            = new_frame(PORT_A, rand_range(1, 8), 48'h0200_0000_0033, 1'b0, 16'h0);
      frame.gap_before = (i == 0) ? lat + 4 : rand_range(0, 2);
      frame_q[PORT_A].push_back(frame);
    end
    frame            = plain_frame(PORT_A, rand_range(FRAME_MIN, 80), 1'b0);
    frame.gap_before = rand_range(0, 3);
    frame_q[PORT_A].push_back(frame);
    send_and_settle(lat + 4);
  end

  // mixed latencies: commit order across the rings follows the verdicts
  dd_lat_min    = 1;
  dd_lat_max    = DD_LAT_MAX;
  sync_pct      = 50;
  word_gap      = 2;
  frame_gap_min = 5;
  frame_gap_max = 40;
  run_traffic(200, 3);
  wait_idle(100_000);
  check_counters();
  check_quiet_status();
  report_traffic();
endtask

// ===========================================================================
// Core reset in mid-traffic
// ===========================================================================

task automatic test_rx_reset();
  bit stop;
  stop = 1'b0;
  do_reset(4);
  repeat (2) @(posedge clk);
  frame_gap_min = 10;
  frame_gap_max = 60;
  fork
    begin
      run_traffic(400, 3);
      stop = 1'b1;
    end
    begin
      while (!stop) begin
        repeat (rand_range(1500, 5000)) @(posedge clk);
        tready_pct = rand_range(0, 100);
        if (!stop) begin
          if (chance(50)) do_reset(rand_range(1, 4));
          else reset_then_access(rand_range(1, 4), $urandom);
        end
      end
    end
  join
  tready_pct = 100;
  wait_idle(200_000);
  check_counters();
  check_quiet_status();
  report_traffic();
endtask

// ===========================================================================
// Long frames through a fast reader: the rings wrap many times
// ===========================================================================

task automatic test_rx_wrap();
  do_reset(4);
  repeat (2) @(posedge clk);
  tready_pct    = 100;
  len_min       = 600;
  len_max       = FRAME_MAX;
  long_pct      = 40;
  err_pct       = 4;
  word_gap      = 1;
  frame_gap_min = 5;
  frame_gap_max = 30;
  run_traffic(300, 3);
  wait_idle(200_000);
  check_counters();
  check_quiet_status();
  report_traffic();
  for (int port = 0; port < PORT_N; port++) begin
    check(m_advance[port] > 3 * RING_WORDS, $sformatf(
          "port %0d committed only %0d words", port, m_advance[port]));
  end
endtask

// ===========================================================================
// Registers under traffic: headroom boundary, frame limit, time stamps,
// counter saturation and the frame-available interrupt
// ===========================================================================

task automatic set_headroom(int words);
  wr_check(A_RX_HEADROOM, 32'(words), AXI_RESP_OKAY, "RX_HEADROOM");
  model_headroom = words;
endtask

task automatic test_rx_regs();
  rx_frame        frame;
  rx_frame        first;
  logic    [31:0] value;
  int             kept_before;

  dd_reject_pct = 0;
  dd_lat_min    = 1;
  dd_lat_max    = 3;
  word_gap      = 1;
  frame_gap_min = 20;
  frame_gap_max = 30;
  tready_pct    = 0;
  do_reset(4);
  repeat (2) @(posedge clk);

  // a 256-byte frame fills 68 words at its end word: kept at 68, dropped at 67
  wr_check(A_IRQ_ENABLE, 32'h1, AXI_RESP_OKAY, "IRQ_ENABLE");
  set_headroom(67);
  frame_q[PORT_A].push_back(plain_frame(PORT_A, 256, 1'b0));
  send_and_settle(40);
  check(m_count[PORT_A][C_HEADROOM] == 1, "fill 68 kept at headroom 67");
  check(!irq_out, "o_irq without a frame");
  set_headroom(68);
  frame_q[PORT_A].push_back(plain_frame(PORT_A, 256, 1'b0));
  send_and_settle(40);
  check(m_count[PORT_A][C_NON_PRP] == 1, "fill 68 dropped at headroom 68");
  check(irq_out, "o_irq with a frame available");

  // the second frame ends at 67 + 68 words
  set_headroom(134);
  frame_q[PORT_A].push_back(plain_frame(PORT_A, 256, 1'b0));
  send_and_settle(40);
  check(m_count[PORT_A][C_HEADROOM] == 2, "fill 135 kept at headroom 134");
  set_headroom(135);
  frame_q[PORT_A].push_back(plain_frame(PORT_A, 256, 1'b0));
  send_and_settle(40);
  check(m_count[PORT_A][C_NON_PRP] == 2, "fill 135 dropped at headroom 135");
  rd_check(A_RING_STATUS_A, {7'b0, 9'd2, 3'b0, 13'd134}, AXI_RESP_OKAY, "ring A status");
  tready_pct = 100;
  wait_idle(20_000);
  check(!irq_out, "o_irq after the frames were read");

  // a frame on ring B alone raises RX_AVAIL
  tready_pct = 0;
  frame_q[PORT_B].push_back(plain_frame(PORT_B, 120, 1'b1));
  send_and_settle(40);
  check(irq_out, "o_irq with a frame available on ring B");
  rd_check(A_IRQ_STATUS, {30'b0, m_drop_flag, 1'b1}, AXI_RESP_OKAY,
           "IRQ_STATUS.RX_AVAIL for ring B");
  tready_pct = 100;
  wait_idle(20_000);
  check(!irq_out, "o_irq after the ring B frame was read");

  // the ring holds at most 256 accepted frames
  tready_pct = 0;
  set_headroom(4096);
  kept_before = m_count[PORT_B][C_NON_PRP];
  for (int i = 0; i < 300; i++) begin
    frame            = plain_frame(PORT_B, 24, 1'b0);
    frame.gap_before = 8;
    frame_q[PORT_B].push_back(frame);
  end
  send_and_settle(40);
  check(m_count[PORT_B][C_NON_PRP] - kept_before == 256, "frame limit of 256 not kept");
  check(m_count[PORT_B][C_ROOM] == 44, "frames beyond 256 not dropped for room");
  rd_value(A_RING_STATUS_B, value);
  check(value[24:16] == 9'd256, $sformatf("ring B holds %0d frames", value[24:16]));
  tready_pct = 100;
  wait_idle(50_000);

  // a one-word frame right after a frame not for the host takes no class
  // from it
  for (int i = 0; i < 4; i++) begin
    frame             = plain_frame(PORT_A, 100, 1'b0);
    frame.cls.to_host = 1'b0;
    frame_q[PORT_A].push_back(frame);
    frame = new_frame(PORT_A, rand_range(1, 4), 48'h0200_0000_0099, 1'b0, 16'h0);
    frame_q[PORT_A].push_back(frame);
  end
  send_and_settle(40);

  // time stamp snapshot across a later frame
  first = plain_frame(PORT_A, 100, 1'b0);
  frame_q[PORT_A].push_back(first);
  send_and_settle(20);
  rd_check(A_TS_A_NS, {2'b10, first.ts.ns}, AXI_RESP_OKAY, "TS_A_NS");
  frame = plain_frame(PORT_A, 100, 1'b0);
  frame_q[PORT_A].push_back(frame);
  send_and_settle(20);
  rd_check(A_TS_A_SEC_LO, first.ts.sec[31:0], AXI_RESP_OKAY, "TS_A_SEC_LO snapshot");
  wr_check(A_TS_A_NS, 32'h0, AXI_RESP_SLVERR, "TS_A_NS is read-only");
  rd_check(A_TS_A_SEC_HI, 32'(first.ts.sec[47:32]), AXI_RESP_OKAY, "TS_A_SEC_HI snapshot");
  rd_check(A_TS_A_NS, {2'b10, frame.ts.ns}, AXI_RESP_OKAY, "TS_A_NS new");
  rd_check(A_TS_A_SEC_LO, frame.ts.sec[31:0], AXI_RESP_OKAY, "TS_A_SEC_LO new");
  rd_check(A_TS_A_SEC_HI, 32'(frame.ts.sec[47:32]), AXI_RESP_OKAY, "TS_A_SEC_HI new");

  // saturation, from a value set into the counter
  @(negedge clk);
  force u_dut.u_file.count_r[1][0] = 32'hFFFF_FFFE;
  @(negedge clk);
  release u_dut.u_file.count_r[1][0];
  for (int i = 0; i < 3; i++) frame_q[PORT_B].push_back(plain_frame(PORT_B, 80, 1'b0));
  send_and_settle(20);
  rd_check(A_COUNT_B, 32'hFFFF_FFFF, AXI_RESP_OKAY, "RX_GOOD saturates");
  wr_check(A_COUNT_B, 32'h0, AXI_RESP_OKAY, "RX_GOOD clear");
  m_count[PORT_B][C_GOOD] = 0;
  rd_check(A_COUNT_B, 32'h0, AXI_RESP_OKAY, "RX_GOOD after clear");

  wait_idle(20_000);
  check_counters();
  check_quiet_status();
  report_traffic();
endtask

// ===========================================================================
// Counter clears against frame ends in nearby cycles
// ===========================================================================

// A frame end at cycle E is counted in cycle E + 1 and read from E + 2. A
// clear acts in the cycle before bvalid rises, so a clear in cycle E + 1 or
// earlier leaves the frame counted and a later one clears it.
task automatic test_count_clear();
  rx_frame        frame;
  logic    [31:0] value;
  longint         end_cycle;
  longint         clear_cycle;
  int             same_cycle;
  int             kept;
  int             cleared;
  bit             watching;
  bit             bvalid_before;

  dd_reject_pct = 0;
  word_gap      = 0;
  frame_gap_min = 4;
  frame_gap_max = 4;
  axi_delay_max = 0;
  tready_pct    = 100;
  do_reset(4);
  repeat (2) @(posedge clk);

  watching      = 1'b1;
  bvalid_before = 1'b0;
  fork
    while (watching) begin
      @(posedge clk);
      if (rx_end[PORT_A].valid) end_cycle = cycle;
      if (bvalid && !bvalid_before) clear_cycle = cycle - 1;
      bvalid_before = bvalid;
    end
  join_none

  same_cycle = 0;
  kept       = 0;
  cleared    = 0;
  for (int trial = 0; trial < 48; trial++) begin
    frame = plain_frame(PORT_A, 64, 1'b0);
    frame_q[PORT_A].push_back(frame);
    do @(posedge clk); while (!(rx_word[PORT_A].valid && rx_word[PORT_A].sof));
    repeat (4 + trial % 24) @(posedge clk);
    wr_check(A_COUNT_A, 32'h0, AXI_RESP_OKAY, "RX_GOOD_A clear");
    wait_idle(5_000);
    if (clear_cycle == end_cycle + 1) same_cycle++;
    if (clear_cycle <= end_cycle + 1) begin
      kept++;
      m_count[PORT_A][C_GOOD] = 1;
    end else begin
      cleared++;
      m_count[PORT_A][C_GOOD] = 0;
    end
    rd_check(A_COUNT_A, 32'(m_count[PORT_A][C_GOOD]), AXI_RESP_OKAY, $sformatf(
             "RX_GOOD_A with its clear %0d cycles after the frame end", clear_cycle - end_cycle));
  end
  watching = 1'b0;
  check(same_cycle > 0 && kept > same_cycle && cleared > 0, $sformatf(
        "clear timing not covered: %0d in the counting cycle, %0d kept, %0d cleared",
        same_cycle,
        kept,
        cleared
        ));
  $display("count clear: %0d in the counting cycle, %0d kept, %0d cleared", same_cycle, kept,
           cleared);
  check_counters();
endtask
