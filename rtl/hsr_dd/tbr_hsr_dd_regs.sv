// =============================================================================
// tbr_hsr_dd_regs.sv : HSR duplicate discard settings and counters
// =============================================================================

module tbr_hsr_dd_regs
  import tbr_pkg::*;
  import tbr_hsr_dd_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  cfg_req_t i_cfg,
    output cfg_rsp_t o_cfg,

    input logic [     CNT_N-1:0] i_event,
    input logic [AGED_INC_W-1:0] i_aged,
    input logic [     STASH_W:0] i_stash_used,

    output logic [TIME_W-1:0] o_forget
);

  // ===========================================================================
  // Access decode
  // ===========================================================================

  logic                        done_r;
  logic                        start;
  logic                        is_write;
  logic [CFG_ADDR_W-1:0]       addr;
  logic                        hit_forget;
  logic                        hit_stash;
  logic [     CNT_N-1:0]       hit_cnt;
  logic                        forget_ok;
  logic                        bad;
  logic [          31:0]       rdata;
  logic [     CNT_N-1:0][31:0] count_r;

  assign start = i_cfg.valid && !done_r;
  assign is_write = i_cfg.write;
  assign addr = {i_cfg.addr[CFG_ADDR_W-1:2], 2'b00};
  assign hit_forget = (addr == REG_FORGET);
  assign hit_stash = (addr == REG_STASH_USED);
  assign hit_cnt[CNT_OUT_OF_WINDOW] = (addr == REG_OUT_OF_WINDOW);
  assign hit_cnt[CNT_TABLE_FULL] = (addr == REG_TABLE_FULL);
  assign hit_cnt[CNT_NODE_NEW] = (addr == REG_NODE_NEW);
  assign hit_cnt[CNT_AGED_OUT] = (addr == REG_AGED_OUT);
  assign forget_ok  = (i_cfg.wdata[31:16] == '0) && (i_cfg.wdata[15:0] != '0) &&
                      (i_cfg.wdata[15:0] <= FORGET_MAX);

  always_comb begin
    bad = 1'b0;
    if (!(hit_forget || hit_stash || (|hit_cnt))) bad = 1'b1;
    if (is_write && hit_stash) bad = 1'b1;
    if (is_write && hit_forget && !forget_ok) bad = 1'b1;
  end

  always_comb begin
    rdata = '0;
    if (hit_forget) rdata[TIME_W-1:0] = o_forget;
    if (hit_stash) rdata[STASH_W:0] = i_stash_used;
    for (int cnt = 0; cnt < CNT_N; cnt++) begin
      if (hit_cnt[cnt]) rdata = count_r[cnt];
    end
    if (bad) rdata = '0;
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      o_cfg  <= '0;
    end else begin
      o_cfg.ack   <= start;
      o_cfg.err   <= start && bad;
      o_cfg.rdata <= (start && !is_write) ? rdata : '0;
      if (start) done_r <= 1'b1;
      else if (!i_cfg.valid) done_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Settings
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_forget <= FORGET_RESET;
    end else if (start && is_write && !bad && hit_forget) begin
      o_forget <= i_cfg.wdata[TIME_W-1:0];
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A sweep adds at most nine, so saturation is decided from bits [31:4] all
  // ones and a carry out of the low four bits, beside the adder.
  for (genvar cnt = 0; cnt < CNT_N; cnt++) begin : g_count
    logic [AGED_INC_W-1:0] inc;
    logic                  overflow;
    logic                  clear_r;

    assign inc      = (cnt == CNT_AGED_OUT) ? i_aged : AGED_INC_W'(i_event[cnt]);
    assign overflow = (&count_r[cnt][31:4]) && ((AGED_INC_W'(count_r[cnt][3:0]) + inc) > 5'd15);

    // the clear is registered and acts in the acknowledge cycle
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        clear_r      <= 1'b0;
        count_r[cnt] <= '0;
      end else begin
        clear_r <= start && is_write && hit_cnt[cnt];
        if (clear_r) count_r[cnt] <= 32'(inc);
        else if (overflow) count_r[cnt] <= '1;
        else count_r[cnt] <= count_r[cnt] + 32'(inc);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // one acknowledge per request
  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.ack |=> !o_cfg.ack);

  a_forget_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_forget != '0) && (o_forget <= FORGET_MAX));
`endif

endmodule
