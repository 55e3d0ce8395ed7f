// =============================================================================
// tb_gmii_rx.sv : unit testbench of both receive ports
// =============================================================================

`timescale 1fs / 1fs

module tb_gmii_rx
  import tbr_pkg::*;
#(
    // start-word spacing of the ports, and the header spacing that the units
    // behind them need
    parameter int unsigned SOF_SPACING = CLS_LAT_MAX,
    parameter int unsigned HDR_SPACING = CLS_LAT_MAX + 1
);

  // 575 MHz core clock in femtoseconds
  localparam longint unsigned CORE_HALF = 64'd869_565;

  logic                  core_clk = 1'b0;
  logic                  core_clk_en = 1'b1;
  logic                  core_rst_n = 1'b0;
  logic                  start = 1'b0;
  logic                  finish = 1'b0;
  logic            [1:0] done;
  logic            [1:0] final_done;
  int                    errors              [2];
  int                    checks              [2];
  longint                err_min             [2];
  longint                err_max             [2];
  int                    stamps              [2];
  string                 mode;
  longint unsigned       cycles = 0;
  longint unsigned       watchdog;
  int unsigned           core_resets = 0;
  int unsigned           core_stalls = 0;
  int unsigned           seed_a = $urandom();
  int unsigned           seed_b = $urandom();

  initial begin
    #($urandom_range(0, 1_739_130));
    forever begin
      #(CORE_HALF);
      core_clk = core_clk_en ? !core_clk : 1'b0;
    end
  end

  always @(posedge core_clk) begin
    cycles++;
    if (cycles > watchdog) $fatal(1, "watchdog: %0d core cycles", cycles);
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  tb_gmii_rx_port #(
      .PORT       (0),
      .LAN_ID     (LAN_ID_A),
      .SOF_SPACING(SOF_SPACING),
      .HDR_SPACING(HDR_SPACING)
  ) u_port_a (
      .seed            (seed_a),
      .core_clk        (core_clk),
      .core_clk_en     (core_clk_en),
      .core_rst_n      (core_rst_n),
      .start           (start),
      .finish          (finish),
      .done            (done[0]),
      .final_done      (final_done[0]),
      .errors          (errors[0]),
      .checks          (checks[0]),
      .stamp_err_min_fs(err_min[0]),
      .stamp_err_max_fs(err_max[0]),
      .stamps          (stamps[0])
  );

  tb_gmii_rx_port #(
      .PORT       (1),
      .LAN_ID     (LAN_ID_B),
      .SOF_SPACING(SOF_SPACING),
      .HDR_SPACING(HDR_SPACING)
  ) u_port_b (
      .seed            (seed_b),
      .core_clk        (core_clk),
      .core_clk_en     (core_clk_en),
      .core_rst_n      (core_rst_n),
      .start           (start),
      .finish          (finish),
      .done            (done[1]),
      .final_done      (final_done[1]),
      .errors          (errors[1]),
      .checks          (checks[1]),
      .stamp_err_min_fs(err_min[1]),
      .stamp_err_max_fs(err_max[1]),
      .stamps          (stamps[1])
  );

  // ===========================================================================
  // Core resets and core clock stalls under traffic
  // ===========================================================================

  task automatic core_reset(input int unsigned length);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    core_resets++;
    repeat (length) @(negedge core_clk);
    core_rst_n = 1'b1;
  endtask

  initial begin
    int unsigned frames;
    if (!$value$plusargs("MODE=%s", mode)) mode = "frames";
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 300;
    watchdog = 64'(frames) * 12_000 + 200_000;

    repeat ($urandom_range(2, 8)) @(negedge core_clk);
    core_rst_n = 1'b1;
    start      = 1'b1;

    fork
      begin
        wait (&done);
      end
      begin
        if (mode == "resets") begin
          forever begin
            #(64'($urandom_range(5_000, 30_000)) * 64'd1_000_000);
            core_reset(($urandom_range(0, 1) == 0) ? 1 : $urandom_range(2, 12));
          end
        end else if (mode == "overflow") begin
          forever begin
            #(64'($urandom_range(2_000, 20_000)) * 64'd1_000_000);
            core_clk_en = 1'b0;
            core_stalls++;
            // long stalls fill the FIFO, short ones meet a frame in flight
            if ($urandom_range(0, 1)) #(64'($urandom_range(600, 4_000)) * 64'd1_000_000);
            else #(64'($urandom_range(20, 300)) * 64'd1_000_000);
            core_clk_en = 1'b1;
          end
        end else begin
          wait (1'b0);
        end
      end
    join_any
    disable fork;
    core_rst_n  = 1'b1;
    core_clk_en = 1'b1;

    // drain, then the ports check what is left
    repeat (4000) @(posedge core_clk);
    finish = 1'b1;
    wait (&final_done);
    report();
    $finish;
  end

  task automatic report();
    int     total_checks;
    int     total_errors;
    longint worst;
    real    worst_ns;
    total_checks = checks[0] + checks[1];
    total_errors = errors[0] + errors[1];
    worst        = 0;
    for (int p = 0; p < 2; p++) begin
      if (stamps[p] > 0) begin
        if (-err_min[p] > worst) worst = -err_min[p];
        if (err_max[p] > worst) worst = err_max[p];
      end
    end
    worst_ns = real'(worst) / 1.0e6;
    if (stamps[0] + stamps[1] > 0) begin
      $display("MEASURE gmii_rx_stamp_error_%s %0.3f ns (target 4)", mode, worst_ns);
      if (worst_ns > 4.0) $error("ingress stamp error %0.3f ns over the 4 ns target", worst_ns);
    end
    $display("core resets %0d, core clock stalls %0d", core_resets, core_stalls);
    if (mode == "resets" && core_resets == 0) begin
      $error("no core reset in a reset test");
      total_errors++;
    end
    if (mode == "overflow" && core_stalls == 0) begin
      $error("no core clock stall in an overflow test");
      total_errors++;
    end
    $display("checks=%0d errors=%0d", total_checks, total_errors);
    if (total_errors == 0 && worst_ns <= 4.0 && total_checks > 0)
      $display("RESULT: PASS checks=%0d", total_checks);
    else $display("RESULT: FAIL checks=%0d errors=%0d", total_checks, total_errors);
  endtask

endmodule
