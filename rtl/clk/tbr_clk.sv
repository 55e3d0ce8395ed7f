// =============================================================================
// tbr_clk.sv : PTP and monotonic time base with its registers
// =============================================================================

module tbr_clk
  import tbr_pkg::*;
  import tbr_clk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_req_t i_cfg,
    output cfg_rsp_t o_cfg,

    output ptp_time_t  o_ptp_time,
    output mono_time_t o_mono_time,
    output logic       o_tick_us,
    output logic       o_tick_ms
);

  localparam logic signed [NS_SUM_W-1:0] WRAP[4] = '{WRAP_NONE, WRAP_UP, WRAP_DOWN, WRAP_UP2};

  // ===========================================================================
  // Request latch
  // ===========================================================================

  logic                  busy_r;
  logic                  decode_r;
  logic                  ack_r;
  logic                  err_r;
  logic [          31:0] rdata_r;
  logic                  req_write_r;
  logic [CFG_ADDR_W-1:0] req_addr_r;
  logic [          31:0] req_wdata_r;
  logic [           2:0] ack_wait_r;
  logic                  accept;

  assign accept = i_cfg.valid && !busy_r && !ack_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      req_write_r <= i_cfg.write;
      req_addr_r  <= {i_cfg.addr[CFG_ADDR_W-1:2], 2'b00};
      req_wdata_r <= i_cfg.wdata;
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic                       hit_rate_frac;
  logic                       hit_rate_ns;
  logic                       hit_step;
  logic                       hit_set_lo;
  logic                       hit_set_hi;
  logic                       hit_set_ns;
  logic                       hit_ptp_frac;
  logic                       hit_ptp_ns;
  logic                       hit_ptp_sec_lo;
  logic                       hit_ptp_sec_hi;
  logic                       hit_mono_frac;
  logic                       hit_mono_lo;
  logic                       hit_mono_hi;
  logic                       hit_read_only;
  logic                       hit_any;
  logic signed [NS_SUM_W-1:0] step_value;
  logic                       step_ok;
  logic                       set_ok;
  logic                       capture;

  assign hit_rate_frac = (req_addr_r == REG_RATE_FRAC);
  assign hit_rate_ns = (req_addr_r == REG_RATE_NS);
  assign hit_step = (req_addr_r == REG_STEP_NS);
  assign hit_set_lo = (req_addr_r == REG_SET_SEC_LO);
  assign hit_set_hi = (req_addr_r == REG_SET_SEC_HI);
  assign hit_set_ns = (req_addr_r == REG_SET_NS);
  assign hit_ptp_frac = (req_addr_r == REG_PTP_FRAC);
  assign hit_ptp_ns = (req_addr_r == REG_PTP_NS);
  assign hit_ptp_sec_lo = (req_addr_r == REG_PTP_SEC_LO);
  assign hit_ptp_sec_hi = (req_addr_r == REG_PTP_SEC_HI);
  assign hit_mono_frac = (req_addr_r == REG_MONO_FRAC);
  assign hit_mono_lo = (req_addr_r == REG_MONO_NS_LO);
  assign hit_mono_hi = (req_addr_r == REG_MONO_NS_HI);

  assign hit_read_only  = hit_ptp_frac || hit_ptp_ns || hit_ptp_sec_lo || hit_ptp_sec_hi
                        || hit_mono_frac || hit_mono_lo || hit_mono_hi;
  assign hit_any        = hit_read_only || hit_rate_frac || hit_rate_ns || hit_step
                        || hit_set_lo || hit_set_hi || hit_set_ns;

  assign step_value = NS_SUM_W'($signed(req_wdata_r));
  assign step_ok = (step_value <= STEP_MAX) && (step_value >= -STEP_MAX);
  assign set_ok = (req_wdata_r < 32'(NS_PER_SEC));
  assign capture = decode_r && !req_write_r && (hit_ptp_frac || hit_mono_frac);

  // ===========================================================================
  // Registers
  // ===========================================================================

  rate_t                       rate_r;
  logic        [   FRAC_W-1:0] rate_frac_stage_r;
  logic        [    SEC_W-1:0] set_sec_r;
  logic        [     NS_W-1:0] set_ns_r;
  logic                        set_go_r;
  logic                        step_go_r;
  logic signed [ NS_SUM_W-1:0] step_off_r        [4];
  tstamp_t                     snap_ptp_r;
  logic        [MONO_NS_W-1:0] snap_mono_r;

  logic                        do_write;
  logic                        bad;
  logic        [          2:0] wait_nxt;

  assign do_write = decode_r && req_write_r;
  assign bad      = decode_r && (!hit_any || (req_write_r && hit_read_only)
                                 || (req_write_r && hit_step && !step_ok)
                                 || (req_write_r && hit_set_ns && !set_ok));

  always_comb begin
    wait_nxt = '0;
    if (do_write && !bad) begin
      if (hit_rate_ns) wait_nxt = 3'(RATE_ACK_DELAY);
      else if (hit_step) wait_nxt = 3'(STEP_ACK_DELAY);
      else if (hit_set_ns) wait_nxt = 3'(SET_ACK_DELAY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_r            <= RATE_NOMINAL;
      rate_frac_stage_r <= RATE_NOMINAL.frac;
      set_sec_r         <= '0;
      set_go_r          <= 1'b0;
      step_go_r         <= 1'b0;
      snap_ptp_r        <= '0;
      snap_mono_r       <= '0;
    end else begin
      set_go_r  <= do_write && !bad && hit_set_ns;
      step_go_r <= do_write && !bad && hit_step;

      if (do_write && hit_rate_frac) rate_frac_stage_r <= req_wdata_r;
      if (do_write && hit_rate_ns) rate_r <= '{ns: req_wdata_r[7:0], frac: rate_frac_stage_r};
      if (do_write && hit_set_lo) set_sec_r[31:0] <= req_wdata_r;
      if (do_write && hit_set_hi) set_sec_r[SEC_W-1:32] <= req_wdata_r[SEC_W-33:0];

      if (capture) begin
        snap_ptp_r  <= '{sec: o_ptp_time.sec, ns: o_ptp_time.ns};
        snap_mono_r <= o_mono_time.ns;
      end
    end
  end

  // The wrap offsets with the rate added follow the rate one cycle later, so
  // a step's offsets take a single addition. A step request is decoded at
  // least RATE_ACK_DELAY cycles after a rate write.
  logic signed [NS_SUM_W-1:0] wrap_rate_r[4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < 4; k++) wrap_rate_r[k] <= WRAP[k] + $signed({25'd0, RATE_NOMINAL.ns});
    end else begin
      for (int k = 0; k < 4; k++) wrap_rate_r[k] <= WRAP[k] + $signed({25'd0, rate_r.ns});
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode_r) begin
      set_ns_r <= req_wdata_r[NS_W-1:0];
      for (int k = 0; k < 4; k++) begin
        step_off_r[k] <= step_value + wrap_rate_r[k];
      end
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  logic [31:0] rdata_nxt;

  always_comb begin
    rdata_nxt = '0;
    if (!req_write_r) begin
      if (hit_rate_frac) rdata_nxt = rate_r.frac;
      if (hit_rate_ns) rdata_nxt = 32'(rate_r.ns);
      if (hit_set_lo) rdata_nxt = set_sec_r[31:0];
      if (hit_set_hi) rdata_nxt = 32'(set_sec_r[SEC_W-1:32]);
      if (hit_ptp_frac) rdata_nxt = o_ptp_time.frac;
      if (hit_ptp_ns) rdata_nxt = 32'(snap_ptp_r.ns);
      if (hit_ptp_sec_lo) rdata_nxt = snap_ptp_r.sec[31:0];
      if (hit_ptp_sec_hi) rdata_nxt = 32'(snap_ptp_r.sec[SEC_W-1:32]);
      if (hit_mono_frac) rdata_nxt = o_mono_time.frac;
      if (hit_mono_lo) rdata_nxt = snap_mono_r[31:0];
      if (hit_mono_hi) rdata_nxt = 32'(snap_mono_r[MONO_NS_W-1:32]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      decode_r   <= 1'b0;
      ack_r      <= 1'b0;
      err_r      <= 1'b0;
      ack_wait_r <= '0;
    end else begin
      decode_r <= accept;

      if (accept) busy_r <= 1'b1;
      else if ((decode_r && (wait_nxt == '0)) || (ack_wait_r == 3'd1)) busy_r <= 1'b0;

      ack_r <= (decode_r && (wait_nxt == '0)) || (ack_wait_r == 3'd1);
      err_r <= bad;

      if (decode_r) ack_wait_r <= wait_nxt;
      else if (ack_wait_r != '0) ack_wait_r <= ack_wait_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode_r) rdata_r <= bad ? '0 : rdata_nxt;
  end

  assign o_cfg.ack   = ack_r;
  assign o_cfg.err   = ack_r && err_r;
  assign o_cfg.rdata = ack_r ? rdata_r : '0;

  // ===========================================================================
  // Time
  // ===========================================================================

  tbr_clk_time u_time (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rate     (rate_r),
      .i_step_go  (step_go_r),
      .i_step_off (step_off_r),
      .i_set_go   (set_go_r),
      .i_set_sec  (set_sec_r),
      .i_set_ns   (set_ns_r),
      .o_ptp_time (o_ptp_time),
      .o_mono_time(o_mono_time),
      .o_tick_us  (o_tick_us),
      .o_tick_ms  (o_tick_ms)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // ack is a single-cycle pulse inside a request
  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.ack |=> !o_cfg.ack);

  a_ack_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.ack |-> i_cfg.valid);

  // one request at a time, every one answered
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> busy_r ##1 (busy_r || ack_r));

  // the bus keeps a request stable until its ack
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (busy_r && !ack_r) |-> (i_cfg.valid && $stable(
      i_cfg.addr
  ) && $stable(
      i_cfg.wdata
  )));

  // a step never meets wrap offsets of an older rate
  a_step_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (do_write && hit_rate_ns) |=> !decode_r);
`endif

endmodule
