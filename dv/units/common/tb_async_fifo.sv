// =============================================================================
// tb_async_fifo.sv : unit testbench of the async FIFO
// =============================================================================

`timescale 1ps / 1ps

module tb_async_fifo;

  localparam int ENV_N = 3;

  // ends a run that hangs
  localparam longint TIME_MAX = 64'd2_000_000_000;

  logic [ENV_N-1:0] done;
  int               errors[ENV_N];
  int               checks[ENV_N];

  // a receive port: write side at 125 MHz, read side at 575 MHz
  tb_async_fifo_env #(
      .NAME   ("rx"),
      .DEPTH  (16),
      .STAGES (2),
      .WR_HALF(4000),
      .RD_HALF(870)
  ) u_rx (
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  // a transmit lane: write side at 575 MHz, read side at 125 MHz
  tb_async_fifo_env #(
      .NAME   ("tx"),
      .DEPTH  (8),
      .STAGES (2),
      .WR_HALF(870),
      .RD_HALF(4000)
  ) u_tx (
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  // near clocks, the smallest depth and three stages
  tb_async_fifo_env #(
      .NAME   ("even"),
      .DEPTH  (4),
      .STAGES (3),
      .WR_HALF(2500),
      .RD_HALF(2400)
  ) u_even (
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  initial begin
    int total_errors;
    int total_checks;
    fork
      wait (&done);
      begin
        #(TIME_MAX);
        $display("ERROR: timeout, done %b", done);
      end
    join_any
    total_errors = (&done) ? 0 : 1;
    total_checks = 0;
    for (int i = 0; i < ENV_N; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
    end
    if (total_errors == 0 && total_checks > 0) $display("RESULT: PASS checks=%0d", total_checks);
    else $display("RESULT: FAIL checks=%0d errors=%0d", total_checks, total_errors);
    $finish;
  end

endmodule
