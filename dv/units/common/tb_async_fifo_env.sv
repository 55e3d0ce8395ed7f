// =============================================================================
// tb_async_fifo_env.sv : one FIFO under power-up, resets and clock stops
// =============================================================================

`timescale 1ps / 1ps

module tb_async_fifo_env #(
    parameter string       NAME    = "fifo",
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned STAGES  = 2,
    parameter int unsigned WR_HALF = 4000,
    parameter int unsigned RD_HALF = 870
) (
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned WIDTH = SEQ_W + SUM_W;

  // time allowed for a handshake once both clocks run, and for the drain
  localparam longint HANDSHAKE_MAX = 2_000_000;
  localparam longint DRAIN_MAX = 20_000_000;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  bit   wr_run = 1'b1;
  bit   rd_run = 1'b1;

  // each half period is stretched by up to 1/16 at random, so the phase walks
  initial begin
    #($urandom_range(0, 2 * WR_HALF));
    forever begin
      #(WR_HALF + $urandom_range(0, WR_HALF / 16));
      wr_clk = wr_run ? !wr_clk : 1'b0;
    end
  end

  initial begin
    #($urandom_range(0, 2 * RD_HALF));
    forever begin
      #(RD_HALF + $urandom_range(0, RD_HALF / 16));
      rd_clk = rd_run ? !rd_clk : 1'b0;
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic             wr_rst_n = 1'b0;
  logic             wr_valid = 1'b0;
  logic [WIDTH-1:0] wr_data = '0;
  logic             wr_ready;
  logic             wr_flush;
  logic             rd_rst_n = 1'b0;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_ready = 1'b0;
  logic             rd_flush;

  tbr_async_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .STAGES(STAGES)
  ) u_fifo (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_data (wr_data),
      .o_wr_ready(wr_ready),
      .o_wr_flush(wr_flush),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .o_rd_valid(rd_valid),
      .o_rd_data (rd_data),
      .i_rd_ready(rd_ready),
      .o_rd_flush(rd_flush)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s: %0t ps: %s", NAME, $time, what);
    end
  endfunction

  // each word carries a sum of its number, so a word never written shows
  function automatic logic [SUM_W-1:0] sum_of(logic [SEQ_W-1:0] seq);
    return ~(seq[15:0] ^{seq[7:0], seq[31:24]});
  endfunction

  // ===========================================================================
  // Writer: numbered words, each with the time of the edge that took it
  // ===========================================================================

  int unsigned wr_rate = 80;
  bit          wr_stop = 1'b0;
  bit          wr_first = 1'b0;
  longint      push_time       [int unsigned];
  int unsigned next_seq = 0;

  always @(posedge wr_clk) begin
    // the port takes a word at this edge when it was offered and ready
    if (wr_valid && wr_ready) begin
      check(!wr_flush, "word taken during a write flush");
      push_time[next_seq] = $time;
      next_seq++;
    end
    // a word offered is held until taken; one is offered right after a reset
    wr_data <= {next_seq, sum_of(next_seq)};
    if (wr_first) wr_valid <= 1'b1;
    else if (!(wr_valid && !wr_ready)) wr_valid <= !wr_stop && ($urandom_range(1, 100) <= wr_rate);
  end

  // ===========================================================================
  // Reader: every word was written, in order, after the last read flush began
  // ===========================================================================

  int unsigned rd_rate = 80;
  bit          rd_first = 1'b0;
  bit          any_popped = 1'b0;
  int unsigned last_seq;
  int unsigned pops = 0;
  int unsigned gaps = 0;
  bit          rd_in_flush = 1'b1;
  bit          flush_since_pop = 1'b1;
  longint      flush_start = 0;
  longint      rd_prev_edge = 0;

  always @(posedge rd_clk) begin
    logic [SEQ_W-1:0] seq;
    logic [SUM_W-1:0] sum;
    if (rd_valid && rd_ready) begin
      {seq, sum} = rd_data;
      pops++;
      check(!rd_flush, "word handed out during a read flush");
      check(sum == sum_of(seq), $sformatf("word %h was never written", rd_data));
      if (sum == sum_of(seq)) begin
        check(push_time.exists(seq), $sformatf("word %0d read before it was written", seq));
        if (any_popped) begin
          check(seq > last_seq, $sformatf("word %0d read after word %0d", seq, last_seq));
          if (seq != last_seq + 1) begin
            gaps++;
            check(flush_since_pop, $sformatf(
                  "words %0d to %0d lost without a flush", last_seq + 1, seq - 1));
          end
        end
        if (push_time.exists(seq))
          check(push_time[seq] > flush_start, $sformatf(
                "word %0d written at %0t ps read after the flush that began at %0t ps",
                seq,
                push_time[seq],
                flush_start
                ));
        last_seq        = seq;
        any_popped      = 1'b1;
        flush_since_pop = 1'b0;
      end
    end

    // A flush seen now began at the last edge. A reset input seen low takes
    // effect at this edge, after any word read at it.
    if (rd_flush || !rd_rst_n) begin
      if (!rd_in_flush) flush_start = rd_flush ? rd_prev_edge : $time;
      rd_in_flush     = 1'b1;
      flush_since_pop = 1'b1;
    end else begin
      rd_in_flush = 1'b0;
    end

    rd_ready <= rd_first || ($urandom_range(1, 100) <= rd_rate);
    rd_prev_edge = $time;
  end

  // ===========================================================================
  // Resets
  // ===========================================================================

  // Each reset is held for the given number of edges of its own clock. A word
  // is offered (read) in the first cycle after it ends and must be refused.
  task automatic wr_reset(int unsigned cycles);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge wr_clk);
    wr_first = 1'b1;
    @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    #1;
    check(wr_valid && !wr_ready && wr_flush, "write side ready in the first cycle after its reset");
    wr_first = 1'b0;
  endtask

  task automatic rd_reset(int unsigned cycles);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge rd_clk);
    rd_first = 1'b1;
    @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    #1;
    check(rd_ready && !rd_valid && rd_flush, "read side valid in the first cycle after its reset");
    rd_first = 1'b0;
  endtask

  // both flushes end once both clocks run, within the handshake time
  task automatic wait_settled(string after);
    longint start;
    start = $time;
    while ((wr_flush || rd_flush || !wr_rst_n || !rd_rst_n) && ($time - start < HANDSHAKE_MAX))
      #1000;
    check(!wr_flush && !rd_flush, $sformatf("flush still in progress 2 us after %s", after));
  endtask

  // ===========================================================================
  // Stopped clock: the running side stays in its flush
  // ===========================================================================

  // Watches the running side for the given time. Its flush must hold and it
  // must neither take nor hand out a word.
  task automatic hold_check(bit reader_stopped, longint duration, string what);
    longint start;
    start = $time;
    while ($time - start < duration) begin
      if (reader_stopped) begin
        @(posedge wr_clk);
        if (wr_rst_n) check(wr_flush && !wr_ready, $sformatf("write side left its flush %s", what));
      end else begin
        @(posedge rd_clk);
        if (rd_rst_n) check(rd_flush && !rd_valid, $sformatf("read side left its flush %s", what));
      end
    end
  endtask

  // ===========================================================================
  // Power-up
  // ===========================================================================

  string                   stopped;
  int unsigned             combo;
  bit                      forced;

  // The stopped side starts with its request and acknowledge as the
  // combination gives, and a write or read pointer that is not zero. Without
  // a combination it keeps the state it powered up in.
  logic        [PTR_W-1:0] power_ptr;

  task automatic power_up();
    power_ptr = PTR_W'($urandom_range(1, 2 * DEPTH - 1));
    if (!forced) begin
      if (stopped == "wr") wr_run = 1'b0;
      if (stopped == "rd") rd_run = 1'b0;
    end else if (stopped == "wr") begin
      wr_run = 1'b0;
      force u_fifo.wr_req_r = combo[1];
      force u_fifo.wr_ack_r = combo[0];
      force u_fifo.wr_bin_r = power_ptr;
      force u_fifo.wr_gray_r = power_ptr ^ (power_ptr >> 1);
    end else if (stopped == "rd") begin
      rd_run = 1'b0;
      force u_fifo.rd_req_r = combo[1];
      force u_fifo.rd_ack_r = combo[0];
      force u_fifo.rd_bin_r = power_ptr;
      force u_fifo.rd_gray_r = power_ptr ^ (power_ptr >> 1);
    end
    #1;
    release u_fifo.wr_req_r;
    release u_fifo.wr_ack_r;
    release u_fifo.wr_bin_r;
    release u_fifo.wr_gray_r;
    release u_fifo.rd_req_r;
    release u_fifo.rd_ack_r;
    release u_fifo.rd_bin_r;
    release u_fifo.rd_gray_r;

    // the running side leaves its reset, then is watched
    if (stopped == "wr") begin
      repeat ($urandom_range(1, 6)) @(posedge rd_clk);
      rd_rst_n <= 1'b1;
      hold_check(1'b0, 64'(400 * 2 * RD_HALF), "while the write clock has not run");
      check(pops == 0, "words read while the write clock has not run");
      wr_run = 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge wr_clk);
      wr_rst_n <= 1'b1;
    end else if (stopped == "rd") begin
      repeat ($urandom_range(1, 6)) @(posedge wr_clk);
      wr_rst_n <= 1'b1;
      hold_check(1'b1, 64'(400 * 2 * WR_HALF), "while the read clock has not run");
      check(next_seq == 0, "words taken while the read clock has not run");
      rd_run = 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge rd_clk);
      rd_rst_n <= 1'b1;
    end else begin
      fork
        begin
          repeat ($urandom_range(1, 6)) @(posedge wr_clk);
          wr_rst_n <= 1'b1;
        end
        begin
          repeat ($urandom_range(1, 6)) @(posedge rd_clk);
          rd_rst_n <= 1'b1;
        end
      join
    end
    wait_settled("power-up");
  endtask

  // ===========================================================================
  // Events under traffic
  // ===========================================================================

  // a short reset, often a single cycle
  function automatic int unsigned reset_length();
    return ($urandom_range(0, 2) == 0) ? 1 : $urandom_range(1, 8);
  endfunction

  // A reset of one side is followed by a second reset of either side while
  // the first handshake is still running.
  task automatic reset_again(bit first_wr, bit second_wr);
    fork
      if (first_wr) wr_reset(reset_length());
      else rd_reset(reset_length());
    join_none
    #1;
    while (first_wr ? wr_rst_n : rd_rst_n) #100;
    while (!(first_wr ? wr_rst_n : rd_rst_n)) #100;
    #($urandom_range(0, 12 * (second_wr ? WR_HALF : RD_HALF)));
    if (second_wr) wr_reset(reset_length());
    else rd_reset(reset_length());
    wait fork;
  endtask

  // One clock stops; the other side is reset while it is stopped and must
  // stay in its flush until the clock runs again.
  task automatic stop_and_reset(bit stop_rd, bit reset_other);
    @(posedge (stop_rd ? rd_clk : wr_clk));
    if (stop_rd) rd_run = 1'b0;
    else wr_run = 1'b0;
    if (reset_other) begin
      if (stop_rd) wr_reset(reset_length());
      else rd_reset(reset_length());
      hold_check(stop_rd, 64'($urandom_range(100, 1500)) * 1000, "while the far clock is stopped");
    end else begin
      #(64'($urandom_range(100, 1500)) * 1000);
    end
    if (stop_rd) rd_run = 1'b1;
    else wr_run = 1'b1;
  endtask

  // One clock stops while a handshake that the other side started is still
  // running, then the other side is reset again. The acknowledge of the
  // stopped side may be frozen high, from the earlier handshake.
  task automatic stop_in_handshake(bit stop_rd);
    fork
      if (stop_rd) wr_reset(reset_length());
      else rd_reset(reset_length());
    join_none
    #1;
    while (stop_rd ? wr_rst_n : rd_rst_n) #100;
    #($urandom_range(0, 16 * (stop_rd ? RD_HALF : WR_HALF)));
    @(posedge (stop_rd ? rd_clk : wr_clk));
    if (stop_rd) rd_run = 1'b0;
    else wr_run = 1'b0;
    wait fork;
    if (stop_rd) wr_reset(reset_length());
    else rd_reset(reset_length());
    hold_check(stop_rd, 64'($urandom_range(100, 1500)) * 1000, "while the far clock is stopped");
    if (stop_rd) rd_run = 1'b1;
    else wr_run = 1'b1;
  endtask

  localparam int unsigned KIND_N = 12;

  int unsigned kind_count[KIND_N];

  task automatic event_round();
    int unsigned kind;
    string       what;
    kind = $urandom_range(0, KIND_N - 1);
    kind_count[kind]++;
    case (kind)
      0: begin
        what = "a write reset";
        wr_reset(reset_length());
      end
      1: begin
        what = "a read reset";
        rd_reset(reset_length());
      end
      2: begin
        what = "a write reset again in its handshake";
        reset_again(1'b1, 1'b1);
      end
      3: begin
        what = "a read reset again in its handshake";
        reset_again(1'b0, 1'b0);
      end
      4: begin
        what = "a read reset in a write handshake";
        reset_again(1'b1, 1'b0);
      end
      5: begin
        what = "a write reset in a read handshake";
        reset_again(1'b0, 1'b1);
      end
      6: begin
        what = "resets of both sides together";
        fork
          wr_reset(reset_length());
          rd_reset(reset_length());
        join
      end
      7: begin
        what = "a write reset while the read clock is stopped";
        stop_and_reset(1'b1, 1'b1);
      end
      8: begin
        what = "a read reset while the write clock is stopped";
        stop_and_reset(1'b0, 1'b1);
      end
      9: begin
        what = "a read clock stopped in a write handshake";
        stop_in_handshake(1'b1);
      end
      10: begin
        what = "a write clock stopped in a read handshake";
        stop_in_handshake(1'b0);
      end
      default: begin
        what = "a stopped clock";
        stop_and_reset($urandom_range(0, 1), 1'b0);
      end
    endcase
    wait_settled(what);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic wait_drained();
    longint start;
    start = $time;
    while ((wr_valid || !any_popped || (last_seq != next_seq - 1)) && ($time - start < DRAIN_MAX))
      #1000;
  endtask

  initial begin
    int unsigned rounds;
    done   = 1'b0;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("STOPPED=%s", stopped)) stopped = "none";
    forced = $value$plusargs("COMBO=%d", combo);
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;

    power_up();

    for (int unsigned round = 0; round < rounds; round++) begin
      wr_rate = $urandom_range(10, 100);
      rd_rate = $urandom_range(10, 100);
      #(64'($urandom_range(50, 2000)) * 1000);
      event_round();
    end

    // drain: every word written since the last flush is read, once
    #(64'($urandom_range(200, 1000)) * 1000);
    wr_stop = 1'b1;
    rd_rate = 100;
    wait_drained();
    check(next_seq > 0 && any_popped && last_seq == next_seq - 1, $sformatf(
          "last word read %0d, last written %0d", last_seq, next_seq - 1));
    check(pops > 200, $sformatf("only %0d words read", pops));
    if (rounds >= 10 * KIND_N) begin
      foreach (kind_count[kind]) begin
        check(kind_count[kind] > 0, $sformatf("event %0d never ran", kind));
      end
    end
    $display("%s: %0d words written, %0d read, %0d gaps after flushes, %0d checks, %0d errors",
             NAME, next_seq, pops, gaps, checks, errors);
    done = 1'b1;
  end

endmodule
