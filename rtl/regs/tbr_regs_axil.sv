// =============================================================================
// tbr_regs_axil.sv : AXI4-Lite slave, access executor and cfg bus
// =============================================================================

module tbr_regs_axil
  import tbr_pkg::*;
  import tbr_regs_pkg::*;
#(
    parameter int unsigned WIN_N = UNIT_N
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                     i_awvalid,
    output logic                     o_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_awaddr,
    input  logic                     i_wvalid,
    output logic                     o_wready,
    input  logic [  AXIL_DATA_W-1:0] i_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_wstrb,
    output logic                     o_bvalid,
    input  logic                     i_bready,
    output logic [              1:0] o_bresp,
    input  logic                     i_arvalid,
    output logic                     o_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_araddr,
    output logic                     o_rvalid,
    input  logic                     i_rready,
    output logic [  AXIL_DATA_W-1:0] o_rdata,
    output logic [              1:0] o_rresp,

    // window 0
    output logic                  o_loc_valid,
    output logic                  o_loc_write,
    output logic [REG_ADDR_W-1:0] o_loc_addr,
    output logic [          31:0] o_loc_wdata,
    input  logic [          31:0] i_loc_rdata,
    input  logic                  i_loc_err,

    // windows 1 to WIN_N-1
    output cfg_req_t [WIN_N-1:1] o_cfg,
    input  cfg_rsp_t [WIN_N-1:1] i_cfg
);

  localparam int unsigned WIN_W = AXIL_ADDR_W - CFG_ADDR_W;
  localparam logic [WIN_W-1:0] WIN_LAST = WIN_W'(WIN_N - 1);
  localparam logic [3:0] STRB_FULL = 4'hF;

  // ===========================================================================
  // Address and data capture
  // ===========================================================================

  logic                   aw_have_r;
  logic [AXIL_ADDR_W-1:0] awaddr_r;
  logic                   w_have_r;
  logic [           31:0] wdata_r;
  logic [            3:0] wstrb_r;
  logic                   wr_done_r;
  logic                   bvalid_r;
  logic [            1:0] bresp_r;
  logic                   awready_r;
  logic                   wready_r;

  logic                   ar_have_r;
  logic [AXIL_ADDR_W-1:0] araddr_r;
  logic                   rd_done_r;
  logic                   rvalid_r;
  logic [            1:0] rresp_r;
  logic [           31:0] rdata_r;
  logic                   arready_r;

  logic                   aw_take;
  logic                   w_take;
  logic                   ar_take;
  logic                   b_take;
  logic                   r_take;
  logic                   aw_have_nxt;
  logic                   w_have_nxt;
  logic                   ar_have_nxt;

  assign aw_take     = i_awvalid && awready_r;
  assign w_take      = i_wvalid && wready_r;
  assign ar_take     = i_arvalid && arready_r;
  assign b_take      = bvalid_r && i_bready;
  assign r_take      = rvalid_r && i_rready;

  // each register stays full until its response has been taken
  assign aw_have_nxt = b_take ? 1'b0 : (aw_have_r || aw_take);
  assign w_have_nxt  = b_take ? 1'b0 : (w_have_r || w_take);
  assign ar_have_nxt = r_take ? 1'b0 : (ar_have_r || ar_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_have_r <= 1'b0;
      w_have_r  <= 1'b0;
      ar_have_r <= 1'b0;
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      arready_r <= 1'b0;
    end else begin
      aw_have_r <= aw_have_nxt;
      w_have_r  <= w_have_nxt;
      ar_have_r <= ar_have_nxt;
      awready_r <= !aw_have_nxt;
      wready_r  <= !w_have_nxt;
      arready_r <= !ar_have_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) awaddr_r <= i_awaddr;
    if (w_take) begin
      wdata_r <= i_wdata;
      wstrb_r <= i_wstrb;
    end
    if (ar_take) araddr_r <= i_araddr;
  end

  // ===========================================================================
  // Executor
  // ===========================================================================

  typedef enum logic [1:0] {
    OUT_LOCAL,
    OUT_SLVERR,
    OUT_DECERR,
    OUT_CFG
  } outcome_e;

  logic                       cfg_busy_r;
  logic                       cfg_valid_r;
  logic                       cfg_write_r;
  logic     [ CFG_ADDR_W-1:0] cfg_addr_r;
  logic     [           31:0] cfg_wdata_r;
  logic     [      WIN_W-1:0] cfg_unit_r;

  logic                       wr_pend;
  logic                       rd_pend;
  logic                       start_wr;
  logic                       start_rd;
  logic                       start;
  logic     [AXIL_ADDR_W-1:0] acc_addr;
  logic     [      WIN_W-1:0] acc_win;
  outcome_e                   outcome;
  logic                       forward;
  logic                       now_done;
  logic     [            1:0] now_resp;
  logic     [           31:0] now_rdata;

  assign wr_pend  = aw_have_r && w_have_r && !wr_done_r;
  assign rd_pend  = ar_have_r && !rd_done_r;
  assign start_wr = !cfg_busy_r && wr_pend;
  assign start_rd = !cfg_busy_r && rd_pend && !wr_pend;
  assign start    = start_wr || start_rd;
  assign acc_addr = start_wr ? awaddr_r : araddr_r;
  assign acc_win  = acc_addr[AXIL_ADDR_W-1:CFG_ADDR_W];

  // byte lanes of the address are ignored
  logic unused_byte_addr;
  assign unused_byte_addr = ^acc_addr[1:0];

  always_comb begin
    if (acc_win > WIN_LAST) outcome = OUT_DECERR;
    else if (start_wr && wstrb_r != STRB_FULL) outcome = OUT_SLVERR;
    else if (acc_win == '0) outcome = OUT_LOCAL;
    else outcome = OUT_CFG;
  end

  // Window 0 takes the same registered request as the other windows and
  // answers it in its first cycle, so the decode of the AXI registers never
  // reaches the register file in the cycle of the executor's choice.
  assign forward     = (outcome == OUT_LOCAL) || (outcome == OUT_CFG);
  assign o_loc_valid = cfg_valid_r && (cfg_unit_r == '0);
  assign o_loc_write = cfg_write_r;
  assign o_loc_addr  = cfg_addr_r;
  assign o_loc_wdata = cfg_wdata_r;

  always_comb begin
    now_done  = start && !forward;
    now_rdata = '0;
    case (outcome)
      OUT_SLVERR: now_resp = AXI_RESP_SLVERR;
      default:    now_resp = AXI_RESP_DECERR;
    endcase
  end

  // answer of window 0 or of the addressed unit
  logic        cfg_ack;
  logic        cfg_err;
  logic [31:0] cfg_rdata;

  always_comb begin
    cfg_ack   = cfg_unit_r == '0;
    cfg_err   = i_loc_err;
    cfg_rdata = i_loc_rdata;
    for (int unit = 1; unit < WIN_N; unit++) begin
      if (cfg_unit_r == WIN_W'(unit)) begin
        cfg_ack   = i_cfg[unit].ack;
        cfg_err   = i_cfg[unit].err;
        cfg_rdata = i_cfg[unit].rdata;
      end
    end
    cfg_ack = cfg_ack && cfg_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_busy_r  <= 1'b0;
      cfg_valid_r <= 1'b0;
      wr_done_r   <= 1'b0;
      rd_done_r   <= 1'b0;
      bvalid_r    <= 1'b0;
      rvalid_r    <= 1'b0;
    end else begin
      if (b_take) begin
        bvalid_r  <= 1'b0;
        wr_done_r <= 1'b0;
      end
      if (r_take) begin
        rvalid_r  <= 1'b0;
        rd_done_r <= 1'b0;
      end

      if (start) begin
        if (start_wr) wr_done_r <= 1'b1;
        else rd_done_r <= 1'b1;
      end

      if (now_done) begin
        if (start_wr) bvalid_r <= 1'b1;
        else rvalid_r <= 1'b1;
      end

      if (start && forward) begin
        cfg_busy_r  <= 1'b1;
        cfg_valid_r <= 1'b1;
      end else if (cfg_ack) begin
        cfg_busy_r  <= 1'b0;
        cfg_valid_r <= 1'b0;
        if (cfg_write_r) bvalid_r <= 1'b1;
        else rvalid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (now_done) begin
      if (start_wr) bresp_r <= now_resp;
      else begin
        rresp_r <= now_resp;
        rdata_r <= now_rdata;
      end
    end else if (cfg_ack) begin
      if (cfg_write_r) bresp_r <= cfg_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      else begin
        rresp_r <= cfg_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        rdata_r <= cfg_err ? 32'b0 : cfg_rdata;
      end
    end

    if (start && forward) begin
      cfg_write_r <= start_wr;
      cfg_addr_r  <= {acc_addr[CFG_ADDR_W-1:2], 2'b00};
      cfg_wdata_r <= wdata_r;
      cfg_unit_r  <= acc_win;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unit = 1; unit < WIN_N; unit++) begin
      o_cfg[unit].valid = cfg_valid_r && (cfg_unit_r == WIN_W'(unit));
      o_cfg[unit].write = cfg_write_r;
      o_cfg[unit].addr  = cfg_addr_r;
      o_cfg[unit].wdata = cfg_wdata_r;
    end
  end

  // The response registers carry no reset, so each response reads OKAY
  // while its valid is low to keep the outputs known from reset.
  assign o_awready = awready_r;
  assign o_wready  = wready_r;
  assign o_arready = arready_r;
  assign o_bvalid  = bvalid_r;
  assign o_bresp   = bvalid_r ? bresp_r : AXI_RESP_OKAY;
  assign o_rvalid  = rvalid_r;
  assign o_rresp   = rvalid_r ? rresp_r : AXI_RESP_OKAY;
  assign o_rdata   = rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic            b_stall_r;
  logic     [ 1:0] b_stall_resp_r;
  logic            r_stall_r;
  logic     [33:0] r_stall_beat_r;
  logic            cfg_hold_r;
  cfg_req_t        cfg_hold_req_r;
  cfg_req_t        cfg_now_req;

  assign cfg_now_req = '{
          valid: cfg_valid_r,
          write: cfg_write_r,
          addr: cfg_addr_r,
          wdata: cfg_wdata_r
      };
  logic cfg_acked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_stall_r   <= 1'b0;
      r_stall_r   <= 1'b0;
      cfg_hold_r  <= 1'b0;
      cfg_acked_r <= 1'b0;
    end else begin
      b_stall_r   <= bvalid_r && !i_bready;
      r_stall_r   <= rvalid_r && !i_rready;
      cfg_hold_r  <= cfg_valid_r && !cfg_ack;
      cfg_acked_r <= cfg_ack;
    end
    b_stall_resp_r <= bresp_r;
    r_stall_beat_r <= {rresp_r, rdata_r};
    cfg_hold_req_r <= cfg_now_req;
  end

  // responses are held unchanged until taken
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !b_stall_r || (bvalid_r && (bresp_r == b_stall_resp_r)));

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !r_stall_r || (rvalid_r && ({rresp_r, rdata_r} == r_stall_beat_r)));

  // one response per direction: a response only for an executed access
  a_b_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !bvalid_r || (wr_done_r && aw_have_r && w_have_r));

  a_r_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rvalid_r || (rd_done_r && ar_have_r));

  // a cfg request is held stable until its ack, then drops for a cycle
  // write data of a read is never loaded, so it is compared on writes only
  a_cfg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cfg_hold_r || (cfg_valid_r && cfg_hold_req_r.valid
                    && (cfg_hold_req_r.write == cfg_now_req.write)
                    && (cfg_hold_req_r.addr == cfg_now_req.addr)
                    && (!cfg_now_req.write || (cfg_hold_req_r.wdata == cfg_now_req.wdata))));

  a_cfg_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cfg_acked_r || !cfg_valid_r);

  // at most one unit sees a request
  logic [WIN_N-1:1] cfg_valid_any;

  always_comb begin
    for (int unit = 1; unit < WIN_N; unit++) cfg_valid_any[unit] = o_cfg[unit].valid;
  end

  a_cfg_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cfg_valid_any));

  a_cfg_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cfg_valid_r || (cfg_unit_r <= WIN_LAST));

`ifndef FORMAL
  // master side of the handshakes: a valid is held until its ready
  a_aw_master :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_awvalid && !o_awready) |=> i_awvalid && $stable(
      i_awaddr
  ));

  a_w_master :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wvalid && !o_wready) |=> i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ));

  a_ar_master :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_arvalid && !o_arready) |=> i_arvalid && $stable(
      i_araddr
  ));

  // units answer only a request of their own
  for (genvar unit = 1; unit < WIN_N; unit++) begin : g_cfg_sva
    a_ack_own :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg[unit].ack |-> o_cfg[unit].valid);
  end
`endif
`endif

endmodule
