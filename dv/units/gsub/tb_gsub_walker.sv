// =============================================================================
// tb_gsub_walker.sv : unit testbench of the GOOSE BER walker
// =============================================================================

`timescale 1ns / 1ps

module tb_gsub_walker;

  import tbr_pkg::*;
  import tbr_gsub_pkg::*;

  `include "dv/tests/cases/gsub_cases.svh"

  localparam real CLK_NS = 1.739;
  localparam int WATCHDOG = 2_000_000;

  // ===========================================================================
  // Case tables
  // ===========================================================================

  logic [  7:0] frame_bytes[  GSUB_BYTE_N];
  logic [255:0] frame_rec  [ GSUB_FRAME_N];
  logic [543:0] config_rec [GSUB_CONFIG_N];

  function automatic int rec_len(int f);
    return int'(frame_rec[f][239:224]);
  endfunction

  function automatic int rec_cfg(int f);
    return int'(frame_rec[f][223:216]);
  endfunction

  function automatic int rec_outcome(int f);
    return int'(frame_rec[f][215:208]);
  endfunction

  function automatic logic rec_sub_valid(int f);
    return frame_rec[f][200];
  endfunction

  function automatic logic rec_subscribed(int f);
    return frame_rec[f][201];
  endfunction

  function automatic int rec_offset(int f);
    return int'(frame_rec[f][63:32]);
  endfunction

  function automatic sub_cfg_t cfg_of(int c);
    sub_cfg_t cfg;
    cfg.enable   = config_rec[c][536];
    cfg.count    = config_rec[c][533:528];
    cfg.data_tag = config_rec[c][527:520];
    cfg.pdu_tag  = config_rec[c][519:512];
    return cfg;
  endfunction

  // the record holds word 0 (scalars) first, then STG_MEMBER0 to 15
  function automatic logic [15:0] member_of(int c, int j);
    return config_rec[c][512-32*(1+j/2)+16*(j%2)+:16];
  endfunction

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================

  logic                        i_clk = 1'b0;
  logic                        i_rst_n = 1'b0;
  rx_word_t                    word;
  logic                        cls_valid;
  logic                        cls_sub_valid;
  logic         [   SUB_W-1:0] cls_sub;
  logic         [   SUB_W-1:0] cfg_sub;
  sub_cfg_t                    cfg;
  logic                        mem_req;
  logic         [MWORD_AW-1:0] mem_addr;
  logic                        mem_gnt;
  logic         [ MWORD_W-1:0] mem_data;
  logic                        busy;
  logic         [   SUB_W-1:0] busy_sub;
  walk_result_t                result;
  logic                        result_ready = 1'b1;
  logic                        start_lost;

  always #(CLK_NS / 2.0) i_clk = ~i_clk;

  tbr_gsub_walker u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_word         (word),
      .i_cls_valid    (cls_valid),
      .i_cls_sub_valid(cls_sub_valid),
      .i_cls_sub      (cls_sub),
      .o_cfg_sub      (cfg_sub),
      .i_cfg          (cfg),
      .o_mem_req      (mem_req),
      .o_mem_addr     (mem_addr),
      .i_mem_gnt      (mem_gnt),
      .i_mem_data     (mem_data),
      .i_busy         (busy),
      .i_busy_sub     (busy_sub),
      .o_result       (result),
      .i_result_ready (result_ready),
      .o_start_lost   (start_lost)
  );

  // ===========================================================================
  // Configuration and member store: subscription s uses configuration s
  // ===========================================================================

  int     deny_pct = 0;
  int     hold_pct = 0;
  int     checks = 0;
  int     errors = 0;
  longint cycle = 0;

  always_comb begin
    if (int'(cfg_sub) < GSUB_CONFIG_N) cfg = cfg_of(int'(cfg_sub));
    else cfg = '0;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  logic allow_r = 1'b1;

  always @(posedge i_clk) allow_r <= ($urandom_range(99) >= deny_pct);

  assign mem_gnt = mem_req && allow_r;

  // results held back at random while hold_pct is set
  always @(posedge i_clk) result_ready <= (hold_pct == 0) || ($urandom_range(99) >= hold_pct);

  always @(posedge i_clk) begin
    if (mem_req && mem_gnt) begin
      int c;
      int k;
      c = int'(mem_addr[MWORD_AW-1:MWORD_IDX_W]);
      k = int'(mem_addr[MWORD_IDX_W-1:0]);
      for (int m = 0; m < 4; m++) mem_data[16*m+:16] <= member_of(c, 4 * k + m);
    end else begin
      mem_data <= 'x;
    end
  end

  // ===========================================================================
  // Expected results, checked in frame order
  // ===========================================================================

  int exp_frame[$];
  int exp_kind [$];  // 0 table, 3 overrun, 4 abort

  always @(posedge i_clk) begin
    if (i_rst_n && result.valid) begin
      int f;
      int kind;
      if (exp_frame.size() == 0) begin
        $error("result without a frame");
        errors++;
      end else begin
        f    = exp_frame.pop_front();
        kind = exp_kind.pop_front();
        check_result(f, kind);
      end
    end
  end

  task automatic check_result(int f, int kind);
    logic subscribed;
    int   outcome;
    subscribed = rec_subscribed(f);
    outcome    = (kind == 0) ? rec_outcome(f) : kind;
    checks++;
    if (result.subscribed !== subscribed) begin
      $error("frame %0d: subscribed %0b, expected %0b", f, result.subscribed, subscribed);
      errors++;
      return;
    end
    if (!subscribed) return;
    checks++;
    if (int'(result.outcome) != outcome) begin
      $error("frame %0d: outcome %0d, expected %0d", f, result.outcome, outcome);
      errors++;
      return;
    end
    if (result.sub !== SUB_W'(rec_cfg(f))) begin
      $error("frame %0d: subscription %0d", f, result.sub);
      errors++;
    end
    if (outcome != 0) return;
    checks++;
    if (result.stnum !== frame_rec[f][191:160] || result.sqnum !== frame_rec[f][159:128]
        || result.tal_ms !== frame_rec[f][127:96] || result.data !== frame_rec[f][95:64]) begin
      $error("frame %0d: st %0h sq %0h tal %0h data %0h, expected %0h %0h %0h %0h", f,
             result.stnum, result.sqnum, result.tal_ms, result.data, frame_rec[f][191:160],
             frame_rec[f][159:128], frame_rec[f][127:96], frame_rec[f][95:64]);
      errors++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // one frame: words every spacing cycles (0 random 18 or 19), classification
  // a random 1 to CLS_LAT_MAX cycles after its header word
  task automatic send_frame(int f, int kind, int spacing, int busy_at);
    int len;
    int off;
    int nwords;
    int hdr_word;
    int cls_at;
    int gap;
    len      = rec_len(f);
    off      = rec_offset(f);
    nwords   = (len + 3) / 4;
    hdr_word = (frame_bytes[off+12] == 8'h81 && frame_bytes[off+13] == 8'h00) ? 5 : 4;
    if (hdr_word >= nwords) hdr_word = nwords - 1;
    cls_at = -1;
    exp_frame.push_back(f);
    exp_kind.push_back(kind);
    for (int w = 0; w < nwords; w++) begin
      word <= word_of(off, len, w);
      if (w == hdr_word) cls_at = 1 + $urandom_range(CLS_LAT_MAX - 1);
      gap = (spacing == 0) ? 18 + $urandom_range(1) : spacing;
      for (int c = 0; c < gap; c++) begin
        @(posedge i_clk);
        if (c == 0 && (gap > 1 || w == nwords - 1)) word <= '0;
        tick_cls(f, cls_at);
        if (cls_at > 0) cls_at--;
        if (busy_at >= 0) begin
          busy     <= (busy_at < 12);
          busy_sub <= SUB_W'(rec_cfg(f));
          busy_at--;
        end else begin
          busy <= 1'b0;
        end
      end
    end
    while (cls_at >= 0) begin
      @(posedge i_clk);
      tick_cls(f, cls_at);
      cls_at--;
    end
    busy <= 1'b0;
  endtask

  task automatic tick_cls(int f, int cls_at);
    cls_valid <= (cls_at == 0);
    if (cls_at == 0) begin
      cls_sub_valid <= rec_sub_valid(f);
      cls_sub       <= SUB_W'(rec_cfg(f));
    end
  endtask

  // a signal gets at most one nonblocking write per time step, because the
  // order of two writes from one process is not kept by every simulator
  task automatic idle(int n);
    for (int c = 0; c < n; c++) begin
      @(posedge i_clk);
      if (c == 0 && n > 1) begin
        word      <= '0;
        cls_valid <= 1'b0;
      end
    end
  endtask

  function automatic rx_word_t word_of(int off, int len, int w);
    rx_word_t word_v;
    int       nb;
    nb            = (len - 4 * w >= 4) ? 4 : len - 4 * w;
    word_v        = '0;
    word_v.valid  = 1'b1;
    word_v.sof    = (w == 0);
    word_v.eof    = (4 * w + nb == len);
    word_v.nbytes = 3'(nb);
    for (int b = 0; b < 4; b++) word_v.data[8*b+:8] = (b < nb) ? frame_bytes[off+4*w+b] : 8'h00;
    return word_v;
  endfunction

  task automatic drain();
    int guard;
    guard = 0;
    while (exp_frame.size() != 0 && guard < 2000) begin
      @(posedge i_clk);
      guard++;
    end
    if (exp_frame.size() != 0) begin
      $error("%0d results missing", exp_frame.size());
      errors++;
      exp_frame.delete();
      exp_kind.delete();
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int n_good;
  int n_other;

  initial begin
    $readmemh("dv/tests/cases/gsub_bytes.hex", frame_bytes);
    $readmemh("dv/tests/cases/gsub_frames.hex", frame_rec);
    $readmemh("dv/tests/cases/gsub_configs.hex", config_rec);
    word          = '0;
    cls_valid     = 1'b0;
    cls_sub_valid = 1'b0;
    cls_sub       = '0;
    busy          = 1'b0;
    busy_sub      = '0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);

    // every frame at the port's word rate, interframe gaps of 20 byte times
    for (int f = 0; f < GSUB_FRAME_N; f++) begin
      send_frame(f, 0, 0, -1);
      idle(92);
    end
    drain();

    // every frame again with member fetches refused and results held back half
    // the time, and minimum gaps
    deny_pct = 50;
    hold_pct = 50;
    for (int f = 0; f < GSUB_FRAME_N; f++) begin
      send_frame(f, 0, 0, -1);
      idle(80 + $urandom_range(20));
    end
    drain();
    deny_pct = 0;
    hold_pct = 0;

    // a burst of INBUF_N back-to-back words is absorbed, a frame of the
    // sparse configuration sent back to back overruns
    for (int f = 0; f < 6; f++) begin
      send_burst(f, INBUF_N);
      idle(92);
      send_frame(sparse_frame(f), 3, 1, -1);
      idle(92);
    end
    drain();

    // a commit of the subscription while a frame is walked aborts it
    for (int f = 0; f < 6; f++) begin
      send_frame(f, 4, 0, 150 + 40 * f);
      idle(92);
      send_frame(f, 0, 0, -1);
      idle(92);
    end
    drain();

    // reset in mid-frame, then a frame in the first cycle after it
    fork
      send_frame(0, 0, 0, -1);
    join_none
    repeat (200) @(posedge i_clk);
    disable fork;
    i_rst_n   <= 1'b0;
    word      <= '0;
    cls_valid <= 1'b0;
    exp_frame.delete();
    exp_kind.delete();
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    send_frame(1, 0, 0, -1);
    idle(92);
    send_frame(2, 0, 0, -1);
    drain();

    n_good  = 0;
    n_other = 0;
    for (int f = 0; f < GSUB_FRAME_N; f++) begin
      if (rec_outcome(f) == 0) n_good++;
      else n_other++;
    end
    $display("walker: %0d frames (%0d good, %0d malformed or cut) checked twice", GSUB_FRAME_N,
             n_good, n_other);
    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL checks=%0d errors=%0d", checks, errors);
    $finish;
  end

  // the k-th frame of the sparse configuration, counted from 0 with wrap
  function automatic int sparse_frame(int k);
    int found[$];
    for (int f = 0; f < GSUB_FRAME_N; f++) begin
      if (rec_cfg(f) == GSUB_C_SPARSE && rec_len(f) > 4 * (2 * INBUF_N + 8)) found.push_back(f);
    end
    if (found.size() == 0) $fatal(1, "no frame of the sparse configuration long enough");
    return found[k%found.size()];
  endfunction

  // first n words back to back, the rest at the word rate
  task automatic send_burst(int f, int n);
    int len;
    int off;
    int nwords;
    int hdr_word;
    int cls_at;
    len      = rec_len(f);
    off      = rec_offset(f);
    nwords   = (len + 3) / 4;
    hdr_word = 4;
    cls_at   = -1;
    exp_frame.push_back(f);
    exp_kind.push_back(0);
    for (int w = 0; w < nwords; w++) begin
      int gap;
      word <= word_of(off, len, w);
      if (w == hdr_word) cls_at = 1;
      gap = (w < n - 1) ? 1 : 18;
      for (int c = 0; c < gap; c++) begin
        @(posedge i_clk);
        if (c == 0 && (gap > 1 || w == nwords - 1)) word <= '0;
        tick_cls(f, cls_at);
        if (cls_at >= 0) cls_at--;
      end
    end
    idle(2);
  endtask

endmodule
