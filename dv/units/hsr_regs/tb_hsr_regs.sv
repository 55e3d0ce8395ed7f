// =============================================================================
// tb_hsr_regs.sv : unit testbench of tbr_hsr_regs
// =============================================================================

module tb_hsr_regs;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_tx_pkg::stamp_t;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int unsigned COUNT_N = 34;
  localparam int unsigned WIN_N = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                                  clk;
  logic                                                  rst_n;

  logic                                                  awvalid;
  logic                                                  awready;
  logic             [     AXIL_ADDR_W-1:0]               awaddr;
  logic                                                  wvalid;
  logic                                                  wready;
  logic             [                31:0]               wdata;
  logic             [                 3:0]               wstrb;
  logic                                                  bvalid;
  logic                                                  bready;
  logic             [                 1:0]               bresp;
  logic                                                  arvalid;
  logic                                                  arready;
  logic             [     AXIL_ADDR_W-1:0]               araddr;
  logic                                                  rvalid;
  logic                                                  rready;
  logic             [                31:0]               rdata;
  logic             [                 1:0]               rresp;

  cfg_req_t         [           WIN_N-1:1]               cfg_req;
  cfg_rsp_t         [           WIN_N-1:1]               cfg_rsp;
  hsr_cfg_t                                              cfg;
  logic             [          PORT_N-1:0][        15:0] rx_delay;
  logic             [          PORT_N-1:0][        15:0] tx_delay;
  logic             [HOST_RING_FILL_W-1:0]               headroom;
  ptp_time_t                                             ptp_time;
  logic             [          PORT_N-1:0]               up;
  logic             [          PORT_N-1:0][FWD_ADDR_W:0] fwd_fill;
  hsr_host_status_t                                      host_status;
  logic             [          PORT_N-1:0]               stamp_pop;
  logic             [          PORT_N-1:0]               stamp_valid;
  logic             [          PORT_N-1:0]               stamp_lost;
  stamp_t           [          PORT_N-1:0]               stamp;
  logic             [          PORT_N-1:0]               stamp_not_empty;
  hsr_parse_count_t [          PORT_N-1:0]               parse_count;
  hsr_dd_count_t    [          PORT_N-1:0]               dd_count;
  hsr_fwd_count_t   [          PORT_N-1:0]               fwd_count;
  hsr_tx_count_t    [          PORT_N-1:0]               tx_count;
  hsr_rx_count_t    [          PORT_N-1:0]               rx_count;
  hsr_htx_count_t                                        htx_count;
  logic                                                  irq;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tbr_hsr_regs u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axil_awvalid   (awvalid),
      .o_axil_awready   (awready),
      .i_axil_awaddr    (awaddr),
      .i_axil_wvalid    (wvalid),
      .o_axil_wready    (wready),
      .i_axil_wdata     (wdata),
      .i_axil_wstrb     (wstrb),
      .o_axil_bvalid    (bvalid),
      .i_axil_bready    (bready),
      .o_axil_bresp     (bresp),
      .i_axil_arvalid   (arvalid),
      .o_axil_arready   (arready),
      .i_axil_araddr    (araddr),
      .o_axil_rvalid    (rvalid),
      .i_axil_rready    (rready),
      .o_axil_rdata     (rdata),
      .o_axil_rresp     (rresp),
      .o_clk_cfg        (cfg_req[HSR_UNIT_CLK]),
      .i_clk_cfg        (cfg_rsp[HSR_UNIT_CLK]),
      .o_dd_cfg         (cfg_req[HSR_UNIT_DD]),
      .i_dd_cfg         (cfg_rsp[HSR_UNIT_DD]),
      .o_cfg            (cfg),
      .o_rx_phy_delay_ns(rx_delay),
      .o_tx_phy_delay_ns(tx_delay),
      .o_headroom       (headroom),
      .i_ptp_time       (ptp_time),
      .i_up             (up),
      .i_fwd_fill       (fwd_fill),
      .i_host_status    (host_status),
      .o_stamp_pop      (stamp_pop),
      .i_stamp_valid    (stamp_valid),
      .i_stamp_lost     (stamp_lost),
      .i_stamp          (stamp),
      .i_stamp_not_empty(stamp_not_empty),
      .i_parse_count    (parse_count),
      .i_dd_count       (dd_count),
      .i_fwd_count      (fwd_count),
      .i_tx_count       (tx_count),
      .i_rx_count       (rx_count),
      .i_htx_count      (htx_count),
      .o_irq            (irq)
  );

  // ===========================================================================
  // Register map, as generated from the register list
  // ===========================================================================

  `include "tbr_hsr_tb_regs_map.svh"

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint cycle;
  int     checks;
  int     errors;
  string  test_name;

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // Units of windows 1 and 2
  // ===========================================================================

  // each answers after a random delay; offset 0xFFFC is refused with err
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } cfg_log_t;

  cfg_log_t cfg_log  [WIN_N] [$];
  int       cfg_wait [WIN_N];
  bit       cfg_busy [WIN_N];
  int       cfg_acked[WIN_N];
  cfg_req_t cfg_held [WIN_N];

  function automatic logic [31:0] unit_rdata(int unit, logic [15:0] addr);
    return {8'hC0 + 8'(unit), 8'h5A, addr};
  endfunction

  always @(posedge clk) begin
    for (int unit = 1; unit < WIN_N; unit++) begin
      cfg_rsp[unit] <= '0;
      if (!rst_n) begin
        cfg_busy[unit]  = 1'b0;
        cfg_acked[unit] = 0;
      end else if (cfg_acked[unit] == 2) begin
        cfg_acked[unit] = 1;
      end else if (cfg_acked[unit] == 1) begin
        // the request drops in the cycle after the ack
        check(!cfg_req[unit].valid, $sformatf("window %0d: valid held after its ack", unit));
        cfg_acked[unit] = 0;
      end else if (cfg_req[unit].valid && !cfg_busy[unit]) begin
        cfg_busy[unit] = 1'b1;
        cfg_wait[unit] = rand_range(0, 4);
        cfg_held[unit] = cfg_req[unit];
      end else if (cfg_busy[unit]) begin
        check(
            cfg_req[unit].valid && (cfg_req[unit].write == cfg_held[unit].write) &&
              (cfg_req[unit].addr == cfg_held[unit].addr),
            $sformatf("window %0d: request changed before its ack", unit));
        if (cfg_wait[unit] == 0) begin
          cfg_rsp[unit].ack   <= 1'b1;
          cfg_rsp[unit].err   <= cfg_held[unit].addr == 16'hFFFC;
          cfg_rsp[unit].rdata <= cfg_held[unit].write ? '0 : unit_rdata(unit, cfg_held[unit].addr);
          cfg_log[unit].push_back('{cfg_held[unit].write, cfg_held[unit].addr, cfg_held[unit].wdata
                                  });
          cfg_busy[unit]  = 1'b0;
          cfg_acked[unit] = 2;
        end else begin
          cfg_wait[unit]--;
        end
      end
    end
  end

  // ===========================================================================
  // Egress stamp FIFOs of the transmit ports
  // ===========================================================================

  typedef struct {
    stamp_t value;
    bit     lost;
  } stamp_entry_t;

  stamp_entry_t fifo_q[PORT_N] [$];
  stamp_entry_t push_q[PORT_N] [$];
  int           pops  [PORT_N];

  always @(posedge clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      stamp_valid[port] <= 1'b0;
      stamp_lost[port]  <= 1'b0;
      stamp[port]       <= stamp_t'({$urandom, $urandom, $urandom});
      if (!rst_n) begin
        fifo_q[port].delete();
      end else begin
        if (stamp_pop[port]) begin
          pops[port]++;
          check(fifo_q[port].size() != 0, "pop of an empty stamp FIFO");
          if (fifo_q[port].size() != 0) begin
            stamp_entry_t entry;
            entry = fifo_q[port].pop_front();
            stamp_valid[port] <= 1'b1;
            stamp_lost[port]  <= entry.lost;
            stamp[port]       <= entry.value;
          end
        end
        while (push_q[port].size() != 0) fifo_q[port].push_back(push_q[port].pop_front());
      end
      stamp_not_empty[port] <= rst_n && (fifo_q[port].size() != 0);
    end
  end

  // ===========================================================================
  // Count events
  // ===========================================================================

  // counter names in the order of the register list
  string               count_name  [COUNT_N];
  logic  [COUNT_N-1:0] ev_now;
  logic  [COUNT_N-1:0] ev_on_clear;
  logic  [COUNT_N-1:0] ev;
  logic  [       15:0] clear_addr;

  initial begin
    automatic
    string
    base[16] = '{
        "RECEIVED",
        "FORWARDED",
        "OWN_REMOVED",
        "FWD_DUP",
        "HOST_DUP",
        "NOT_ADMITTED",
        "STOMPED",
        "UNTAGGED",
        "LSDU_ERR",
        "CRC_ERR",
        "RING_DROP",
        "DELIVERED",
        "FWD_DROPPED",
        "OVERSIZE_CUT",
        "SENT_FWD",
        "SENT_LOCAL"
    };
    for (int i = 0; i < 16; i++) begin
      count_name[i]    = {base[i], "_A"};
      count_name[16+i] = {base[i], "_B"};
    end
    count_name[32] = "HOST_TX_DROP_SIZE";
    count_name[33] = "HOST_TX_STORED";
  end

  // an armed event fires in the cycle that window 0 executes the write
  always_comb begin
    for (int i = 0; i < COUNT_N; i++) begin
      ev[i] = ev_now[i] || (ev_on_clear[i] && u_dut.loc_valid && u_dut.loc_write &&
                            (u_dut.loc_addr == clear_addr));
    end
  end

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      int b;
      b                             = 16 * port;
      parse_count[port].received    = ev[b+0];
      fwd_count[port].forwarded     = ev[b+1];
      parse_count[port].own_removed = ev[b+2];
      dd_count[port].fwd_dup        = ev[b+3];
      dd_count[port].host_dup       = ev[b+4];
      fwd_count[port].not_admitted  = ev[b+5];
      tx_count[port].stomped        = ev[b+6];
      parse_count[port].untagged    = ev[b+7];
      parse_count[port].lsdu_err    = ev[b+8];
      parse_count[port].crc_err     = ev[b+9];
      rx_count[port].ring_drop      = ev[b+10];
      rx_count[port].delivered      = ev[b+11];
      fwd_count[port].dropped       = ev[b+12];
      fwd_count[port].oversize_cut  = ev[b+13];
      tx_count[port].sent_fwd       = ev[b+14];
      tx_count[port].sent_local     = ev[b+15];
    end
    htx_count.tx_drop_size = ev[32];
    htx_count.tx_stored    = ev[33];
  end

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    fork
      begin
        repeat (rand_range(0, 2)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        repeat (rand_range(0, 2)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    forever begin
      bready <= ($urandom % 3) != 0;
      @(posedge clk);
      if (bvalid && bready) begin
        resp = bresp;
        break;
      end
    end
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    repeat (rand_range(0, 2)) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    forever begin
      rready <= ($urandom % 3) != 0;
      @(posedge clk);
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        break;
      end
    end
    rready <= 1'b0;
  endtask

  task automatic wr_check(input logic [19:0] addr, input logic [31:0] data,
                          input logic [1:0] expect_resp, input string what = "");
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check(resp == expect_resp, $sformatf(
          "write %05h %s: resp %0d expected %0d", addr, what, resp, expect_resp));
  endtask

  task automatic rd_check(input logic [19:0] addr, input logic [31:0] expect_data,
                          input logic [1:0] expect_resp, input string what = "");
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check((resp == expect_resp) && (data == expect_data), $sformatf(
          "read %05h %s: %08h resp %0d expected %08h resp %0d",
          addr,
          what,
          data,
          resp,
          expect_data,
          expect_resp
          ));
  endtask

  task automatic rd_value(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("read %05h: resp %0d", addr, resp));
  endtask

  function automatic logic [19:0] addr_of(string name);
    if (!reg_map.exists(name)) begin
      fail($sformatf("register %s is not in the map", name));
      return '0;
    end
    return 20'(reg_map[name]);
  endfunction

  `include "tb_hsr_regs_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  initial begin
    cycle       = 0;
    checks      = 0;
    errors      = 0;
    rst_n       = 1'b0;
    awvalid     = 1'b0;
    wvalid      = 1'b0;
    bready      = 1'b0;
    arvalid     = 1'b0;
    rready      = 1'b0;
    awaddr      = '0;
    araddr      = '0;
    wdata       = '0;
    wstrb       = '0;
    ptp_time    = '0;
    up          = '0;
    fwd_fill    = '0;
    host_status = '0;
    ev_now      = '0;
    ev_on_clear = '0;
    clear_addr  = '0;
    for (int port = 0; port < PORT_N; port++) pops[port] = 0;
    define_registers();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset";
    do_reset();
    case (test_name)
      "reset":    test_reset();
      "settings": test_settings();
      "access":   test_access();
      "count":    test_count();
      "stamp":    test_stamp();
      "irq":      test_irq();
      default:    fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
