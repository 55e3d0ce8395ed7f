// =============================================================================
// tb_clk_ref.sv : time base against its cycle model
// =============================================================================

`timescale 1ns / 1ps

module tb_clk_ref;

  import tbr_pkg::*;
  import clk_ref_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  cfg_req_t   cfg_req;
  cfg_rsp_t   cfg_rsp;
  ptp_time_t  ptp_time;
  mono_time_t mono_time;
  logic       tick_us;
  logic       tick_ms;

  always #0.8695652 clk = !clk;

  tbr_clk u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg_req),
      .o_cfg      (cfg_rsp),
      .o_ptp_time (ptp_time),
      .o_mono_time(mono_time),
      .o_tick_us  (tick_us),
      .o_tick_ms  (tick_ms)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  clk_ref          model = new();
  int unsigned     checks = 0;
  int unsigned     errors = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 4_000_000;
  bit              compare = 1'b0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic string ptp_text(input ptp_time_t value);
    return $sformatf("%0d.%09d+%08h", value.sec, value.ns, value.frac);
  endfunction

  // ===========================================================================
  // Stimulus counts
  // ===========================================================================

  typedef enum int {
    SEEN_STEP_BACK,        // a step moved the seconds by -1
    SEEN_STEP_SAME,
    SEEN_STEP_ONE,
    SEEN_STEP_TWO,
    SEEN_STEP_ON_WRAP,     // a step in a cycle whose rate and carry reach 10^9
    SEEN_STEP_CARRY_WRAP,  // the same, with the carry deciding the wrap
    SEEN_SET_ON_WRAP,
    SEEN_SET_CARRY_WRAP,
    SEEN_SNAP_ON_WRAP,
    SEEN_RATE_ON_WRAP,
    SEEN_WRAP_NO_CARRY,    // a wrap at a rate whose fraction is zero
    SEEN_CARRY_RUN,        // carries in 32 or more consecutive cycles
    SEEN_LOW_WORD,         // seconds carried across bits [47:32]
    SEEN_SECONDS_WRAP,     // seconds passed 2^48 - 1 and 0
    SEEN_STEP_REFUSED,
    SEEN_SET_REFUSED,
    SEEN_SNAPSHOT,
    SEEN_RESET,
    SEEN_COUNT
  } seen_e;

  int unsigned   seen          [SEEN_COUNT];
  int unsigned   carry_run = 0;
  cycle_events_t ack_events;
  bit            acked;

  initial foreach (seen[index]) seen[index] = 0;

  // ===========================================================================
  // Monitor: the model steps once per edge and every port is compared
  // ===========================================================================

  always @(posedge clk) begin
    bit ack;
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog: %0d cycles", cycle);

    ack = cfg_rsp.ack === 1'b1;
    if (compare) begin
      check(!ack || cfg_req.valid, "ack without a request");
      check(!ack || model.edges_high > 0, "ack in a cycle after an edge that sampled the reset");
    end
    model.cycle(ack && cfg_req.valid, cfg_req.write, cfg_req.addr, cfg_req.wdata);

    if (compare) begin
      check(ptp_time === model.ptp(), $sformatf(
            "PTP time %s, model %s", ptp_text(ptp_time), ptp_text(model.ptp())));
      check(mono_time === model.mono(), $sformatf(
            "monotonic time %0d+%08h, model %0d+%08h",
            mono_time.ns,
            mono_time.frac,
            model.mono_ns,
            model.fraction
            ));
      check(tick_us === model.tick_us, $sformatf("tick_us %b, model %b", tick_us, model.tick_us));
      check(tick_ms === model.tick_ms, $sformatf("tick_ms %b, model %b", tick_ms, model.tick_ms));
      if (ack && cfg_req.valid) begin
        check(cfg_rsp.err === model.expect_err, $sformatf(
              "%s %h: err %b, model %b",
              cfg_req.write ? "write" : "read",
              cfg_req.addr,
              cfg_rsp.err,
              model.expect_err
              ));
        if (!cfg_req.write) begin
          check(cfg_rsp.rdata === model.expect_rdata, $sformatf(
                "read %h: %h, model %h", cfg_req.addr, cfg_rsp.rdata, model.expect_rdata));
        end
      end
    end

    // what the cycle did
    carry_run = model.events.carry ? carry_run + 1 : 0;
    if (carry_run == 32) seen[SEEN_CARRY_RUN]++;
    if (model.events.wrap && model.rate_frac == '0 && model.edges_high > QUIET_EDGES) begin
      seen[SEEN_WRAP_NO_CARRY]++;
    end
    if (model.events.low_word) seen[SEEN_LOW_WORD]++;
    if (model.events.seconds_wrap) seen[SEEN_SECONDS_WRAP]++;
    if (model.events.step) begin
      case (model.events.seconds_moved)
        -1: seen[SEEN_STEP_BACK]++;
        0: seen[SEEN_STEP_SAME]++;
        1: seen[SEEN_STEP_ONE]++;
        2: seen[SEEN_STEP_TWO]++;
        default: check(1'b0, "a step moved the seconds by more than two");
      endcase
      if (model.events.wrap) seen[SEEN_STEP_ON_WRAP]++;
      if (model.events.carry_wraps) seen[SEEN_STEP_CARRY_WRAP]++;
    end
    if (model.events.set && model.events.wrap) seen[SEEN_SET_ON_WRAP]++;
    if (model.events.set && model.events.carry_wraps) seen[SEEN_SET_CARRY_WRAP]++;
    if (model.events.snapshot) seen[SEEN_SNAPSHOT]++;
    if (model.events.snapshot && model.events.wrap) seen[SEEN_SNAP_ON_WRAP]++;
    if (model.events.rate && model.events.wrap) seen[SEEN_RATE_ON_WRAP]++;
    if (ack && cfg_req.valid && cfg_req.write && model.expect_err) begin
      if (cfg_req.addr == OFFSET_STEP_NS) seen[SEEN_STEP_REFUSED]++;
      if (cfg_req.addr == OFFSET_SET_NS) seen[SEEN_SET_REFUSED]++;
    end
    if (ack && cfg_req.valid) begin
      acked      = 1'b1;
      ack_events = model.events;
    end

    if (!rst_n) begin
      model.reset();
      compare = 1'b1;
    end else begin
      model.edges_high++;
    end
  end

  // ===========================================================================
  // Configuration bus driver
  // ===========================================================================

  // Holds the request until the edge after its ack and leaves valid low for
  // one cycle plus the gap.
  task automatic access (input bit write, input logic [15:0] address, input logic [31:0] wdata,
                         input int unsigned gap);
    int unsigned waited;
    @(negedge clk);
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = address;
    cfg_req.wdata = wdata;
    acked         = 1'b0;
    waited        = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 64) $fatal(1, "no ack for %h", address);
    end while (!acked);
    cfg_req.valid = 1'b0;
    cfg_req.write = 1'($urandom());
    cfg_req.addr  = 16'($urandom());
    cfg_req.wdata = $urandom();
    repeat (gap) @(negedge clk);
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] wdata,
                       input int unsigned gap = 0);
    access (1'b1, address, wdata, gap);
  endtask

  task automatic read(input logic [15:0] address, input int unsigned gap = 0);
    access (1'b0, address, $urandom(), gap);
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // A reset of some cycles while the bus is idle. A read or rate write may
  // follow at once; a step or set waits until both clocks count.
  task automatic reset_for(input int unsigned cycles);
    @(negedge clk);
    rst_n         = 1'b0;
    cfg_req.valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    seen[SEEN_RESET]++;
  endtask

  // ===========================================================================
  // Operands
  // ===========================================================================

  // fractions that make the carry fire never, always, every other cycle,
  // rarely, at the reset rate and about 100 ppm off it, or anyhow
  function automatic logic [31:0] pick_fraction();
    case ($urandom_range(
        0, 9
    ))
      0: return 32'h0000_0000;
      1, 2: return 32'hFFFF_FFFF;
      3: return 32'h8000_0000;
      4: return 32'h0000_0001;
      5: return 32'hFFFF_FFFE;
      6: return RATE_NOMINAL.frac;
      7: return RATE_NOMINAL.frac + 32'd750_000 - 32'($urandom_range(0, 1_500_000));
      default: return $urandom();
    endcase
  endfunction

  function automatic logic [7:0] pick_rate_ns();
    case ($urandom_range(
        0, 9
    ))
      0: return 8'd0;
      1, 2, 3: return 8'd1;
      4: return 8'd2;
      5: return 8'd254;
      6: return 8'd255;
      default: return 8'($urandom());
    endcase
  endfunction

  function automatic logic [47:0] pick_seconds();
    case ($urandom_range(
        0, 7
    ))
      0: return 48'd0;
      1: return 48'd1;
      2: return 48'h0000_FFFF_FFFF;
      3: return 48'h0001_0000_0000;
      4: return 48'hFFFF_FFFF_FFFF;
      5: return 48'hFFFF_FFFF_FFFE;
      default: return {16'($urandom()), 32'($urandom())};
    endcase
  endfunction

  function automatic logic [31:0] pick_step();
    case ($urandom_range(
        0, 11
    ))
      0: return 32'd0;
      1: return 32'd1;
      2: return -32'sd1;
      3: return 32'd999_999_999;
      4: return -32'sd999_999_999;
      5: return 32'd999_999_998;
      6: return 32'($urandom_range(0, 2000)) - 32'd1000;
      7: return 32'($urandom_range(0, 999_999_999));
      8: return -32'($urandom_range(0, 999_999_999));
      // refused: one past the limit either way, and far outside it
      9: return $urandom_range(0, 1) ? 32'd1_000_000_000 : -32'sd1_000_000_000;
      10: return $urandom_range(0, 1) ? 32'h7FFF_FFFF : 32'h8000_0000;
      default:
      return $urandom_range(
          0, 1
      ) ? 32'($urandom_range(
          1_000_000_000, 32'h7FFF_FFFF
      )) : -32'($urandom_range(
          1_000_000_000, 32'h7FFF_FFFF
      ));
    endcase
  endfunction

  function automatic logic [31:0] pick_set_ns();
    case ($urandom_range(
        0, 9
    ))
      0: return 32'd0;
      1: return 32'd999_999_999;
      2: return 32'd1_000_000_000 - 32'($urandom_range(1, 3000));
      3: return 32'($urandom_range(0, 3000));
      // refused: 10^9 and above, bit 30 or 31 set
      4: return 32'd1_000_000_000 + 32'($urandom_range(0, 73_741_823));
      5: return 32'h4000_0000 | 32'($urandom_range(0, 999_999_999));
      6: return 32'h8000_0000 | 32'($urandom_range(0, 999_999_999));
      default: return 32'($urandom_range(0, 999_999_999));
    endcase
  endfunction

  function automatic int unsigned pick_gap();
    case ($urandom_range(
        0, 5
    ))
      0, 1, 2: return 0;
      3: return 1;
      default: return $urandom_range(2, 12);
    endcase
  endfunction

  // ===========================================================================
  // Random sequence
  // ===========================================================================

  task automatic set_time(input logic [47:0] seconds, input logic [31:0] nanoseconds,
                          input int unsigned gap);
    write(OFFSET_SET_SEC_LO, seconds[31:0], pick_gap());
    write(OFFSET_SET_SEC_HI, {16'($urandom()), seconds[47:32]}, pick_gap());
    write(OFFSET_SET_NS, nanoseconds, gap);
  endtask

  // Time is placed a few cycles before a second boundary, or just after
  // one, and a step, set, snapshot or rate write often follows at once.
  task automatic place_near_boundary();
    longint per_cycle;
    longint target;
    per_cycle = longint'(model.rate_ns) + 1;
    if ($urandom_range(0, 3) == 0) target = longint'($urandom_range(0, 600));
    else
      target = SECOND_NS - per_cycle * longint'($urandom_range(
          1, 16
      )) - longint'($urandom_range(
          0, 300
      ));
    if (target < 0) target = 0;
    set_time(pick_seconds(), 32'(target), 0);
    case ($urandom_range(
        0, 7
    ))
      0, 1, 2: write(OFFSET_STEP_NS, 32'd999_999_999 - 32'($urandom_range(0, 3)), pick_gap());
      3, 4: write(OFFSET_STEP_NS, pick_step(), pick_gap());
      5: write(OFFSET_SET_NS, pick_set_ns(), pick_gap());
      6: read($urandom_range(0, 1) ? OFFSET_PTP_FRAC : OFFSET_MONO_FRAC, pick_gap());
      default: ;
    endcase
  endtask

  task automatic random_sequence(input int unsigned operations);
    logic [15:0] address;
    for (int index = 0; index < operations; index++) begin
      case ($urandom_range(
          0, 19
      ))
        // rate: fraction then nanoseconds, nanoseconds alone with the
        // fraction staged before, or a staged fraction left uncommitted
        0, 1: begin
          write(OFFSET_RATE_FRAC, pick_fraction(), pick_gap());
          write(OFFSET_RATE_NS, {24'($urandom()), pick_rate_ns()}, pick_gap());
        end
        2: write(OFFSET_RATE_NS, {24'($urandom()), pick_rate_ns()}, pick_gap());
        3: write(OFFSET_RATE_FRAC, pick_fraction(), pick_gap());
        4, 5, 6: write(OFFSET_STEP_NS, pick_step(), pick_gap());
        7, 8: set_time(pick_seconds(), pick_set_ns(), pick_gap());
        9: write(OFFSET_SET_NS, pick_set_ns(), pick_gap());
        10, 11: place_near_boundary();
        12, 13: read($urandom_range(0, 1) ? OFFSET_PTP_FRAC : OFFSET_MONO_FRAC, pick_gap());
        14: begin
          address = OFFSET_PTP_NS + 16'(4 * $urandom_range(0, 2));
          if ($urandom_range(0, 1)) address = OFFSET_MONO_NS_LO + 16'(4 * $urandom_range(0, 1));
          read(address, pick_gap());
        end
        15: read(16'(4 * $urandom_range(0, 6)), pick_gap());
        // refused or empty: writes to read-only words, unlisted offsets
        16: begin
          case ($urandom_range(
              0, 3
          ))
            0: write(OFFSET_PTP_FRAC + 16'(4 * $urandom_range(0, 6)), $urandom(), pick_gap());
            1: write(16'h000C, $urandom(), pick_gap());
            2: read(16'h001C, pick_gap());
            default: begin
              address = 16'(4 * $urandom_range(16, 16'h3FFF));
              access ($urandom_range(0, 1), address, $urandom(), pick_gap());
            end
          endcase
        end
        17, 18: run($urandom_range(1, 400));
        default: begin
          if ($urandom_range(0, 99) < 3) begin
            reset_for($urandom_range(1, 6));
            if ($urandom_range(0, 1)) read(16'(4 * $urandom_range(0, 14)), 0);
            else write(OFFSET_RATE_NS, {24'($urandom()), pick_rate_ns()}, 0);
            run(QUIET_EDGES + 1);
          end else begin
            run($urandom_range(1000, 20000));
          end
        end
      endcase
    end
  endtask

  // ===========================================================================
  // Second boundary with a carry on the same cycle
  // ===========================================================================

  typedef enum int {
    ACTION_STEP,
    ACTION_SET,
    ACTION_SNAPSHOT,
    ACTION_RATE
  } action_e;

  // Time is set a little before a second boundary and the action follows
  // with no gap. After each try the set value is moved by what the shown
  // nanoseconds of the action's cycle missed, and a random idle before the
  // next try moves the phase of the carry. A hit is an action on the wrap
  // cycle whose carry, when the rate has a fraction, is what reaches 10^9.
  task automatic wrap_hit(input action_e action, input logic [31:0] operand,
                          input logic [47:0] seconds, input string what);
    bit                  want_carry;
    bit                  hit;
    int unsigned         tries;
    logic          [7:0] rate_ns;
    longint              target;
    longint              value;
    longint              miss;
    cycle_events_t       action_events;

    rate_ns    = model.rate_ns;
    want_carry = model.rate_frac != '0;
    target     = SECOND_NS - longint'(action == ACTION_RATE ? operand[7:0] : rate_ns);
    if (want_carry) target--;
    value = SECOND_NS - 1 - 8 * (longint'(rate_ns) + 1);
    hit   = 1'b0;
    write(OFFSET_SET_SEC_LO, seconds[31:0]);
    write(OFFSET_SET_SEC_HI, 32'(seconds[47:32]));
    for (tries = 0; tries < 200 && !hit; tries++) begin
      run($urandom_range(0, 3));
      write(OFFSET_SET_NS, 32'(value));
      case (action)
        ACTION_STEP: write(OFFSET_STEP_NS, operand);
        ACTION_SET: write(OFFSET_SET_NS, operand);
        ACTION_SNAPSHOT: read(OFFSET_PTP_FRAC);
        default: write(OFFSET_RATE_NS, operand);
      endcase
      action_events = ack_events;
      hit = action_events.wrap && (want_carry ? action_events.carry_wraps : !action_events.carry);
      if (action == ACTION_RATE) write(OFFSET_RATE_NS, 32'(rate_ns));
      miss = target - action_events.before_ns;
      if (miss > SECOND_NS / 2) miss -= SECOND_NS;
      if (miss < -SECOND_NS / 2) miss += SECOND_NS;
      value += miss;
      if (value < 0) value = 0;
      if (value >= SECOND_NS) value = SECOND_NS - 1;
    end
    if (action == ACTION_SNAPSHOT) begin
      read(OFFSET_PTP_NS);
      read(OFFSET_PTP_SEC_LO);
      read(OFFSET_PTP_SEC_HI);
      read(OFFSET_MONO_NS_LO);
    end
    check(hit, $sformatf(
          "stimulus: %s at rate %0d+%08h never met the wrap cycle in %0d tries",
          what,
          model.rate_ns,
          model.rate_frac,
          tries
          ));
    $display("wrap cycle met by %s at rate %0d+%08h, seconds %012h, after %0d tries", what,
             model.rate_ns, model.rate_frac, seconds, tries);
  endtask

  task automatic wrap_sequence();
    logic [7:0] rate_ns[7] = '{8'd0, 8'd1, 8'd1, 8'd1, 8'd1, 8'd255, 8'd2};
    logic [31:0] rate_frac[7] = '{
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h8000_0000,
        32'h0000_0000,
        RATE_NOMINAL.frac,
        32'hFFFF_FFFF,
        32'h0000_0000
    };
    logic [31:0] steps[7] = '{
        32'd999_999_999,
        -32'sd999_999_999,
        32'd1,
        -32'sd1,
        32'd0,
        32'd500_000_000,
        -32'sd500_000_000
    };
    logic [47:0] seconds[4] = '{48'h0000_FFFF_FFFF, 48'hFFFF_FFFF_FFFF, 48'd0, 48'd77};
    int pick;

    pick = 0;
    foreach (rate_ns[rate]) begin
      write(OFFSET_RATE_FRAC, rate_frac[rate]);
      write(OFFSET_RATE_NS, 32'(rate_ns[rate]));
      foreach (steps[index]) begin
        wrap_hit(ACTION_STEP, steps[index], seconds[pick%4], $sformatf(
                 "step %0d", $signed(steps[index])));
        pick++;
      end
      wrap_hit(ACTION_SET, 32'd999_999_999, seconds[pick%4], "set 999999999");
      pick++;
      wrap_hit(ACTION_SET, 32'd0, seconds[pick%4], "set 0");
      pick++;
      wrap_hit(ACTION_SNAPSHOT, 32'd0, seconds[pick%4], "snapshot");
      pick++;
      wrap_hit(ACTION_RATE, rate_ns[rate] == 8'd255 ? 32'd254 : 32'(rate_ns[rate]) + 32'd1,
               seconds[pick%4], "rate change");
      pick++;
      run(200);
    end

    // the most the seconds can move: the largest step on a wrap cycle that
    // already passes 10^9 by some nanoseconds
    write(OFFSET_RATE_FRAC, 32'hFFFF_FFFF);
    write(OFFSET_RATE_NS, 32'd255);
    for (int lead = 0; lead < 2000 && seen[SEEN_STEP_TWO] == 0; lead += 7) begin
      write(OFFSET_SET_SEC_LO, 32'hFFFF_FFFF);
      write(OFFSET_SET_NS, 32'(SECOND_NS - 1) - 32'(lead));
      write(OFFSET_STEP_NS, 32'd999_999_999);
    end
    run(100);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string       test;
    int unsigned operations;

    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("OPS=%d", operations)) operations = 20_000;
    watchdog = 64'(operations) * 2_000 + 2_000_000;

    cfg_req  = '0;
    reset_for($urandom_range(1, 6));
    read(OFFSET_RATE_FRAC);
    run(QUIET_EDGES + 1);

    case (test)
      "random": begin
        random_sequence(operations);
        run(50);
        check(
            seen[SEEN_STEP_BACK] > 0 && seen[SEEN_STEP_SAME] > 0 && seen[SEEN_STEP_ONE] > 0
                && seen[SEEN_STEP_TWO] > 0,
            "stimulus: steps moving the seconds by -1 to 2");
        check(
            seen[SEEN_STEP_ON_WRAP] > 0 && seen[SEEN_SET_ON_WRAP] > 0
                && seen[SEEN_SNAP_ON_WRAP] > 0,
            "stimulus: step, set and snapshot on a wrap cycle");
        check(seen[SEEN_WRAP_NO_CARRY] > 0 && seen[SEEN_CARRY_RUN] > 0,
              "stimulus: rates whose carry never fires and fires in a run");
        check(seen[SEEN_LOW_WORD] > 0 && seen[SEEN_SECONDS_WRAP] > 0,
              "stimulus: seconds across bit 32 and across zero");
        check(seen[SEEN_STEP_REFUSED] > 0 && seen[SEEN_SET_REFUSED] > 0,
              "stimulus: refused steps and sets");
        check(seen[SEEN_SNAPSHOT] > 0 && seen[SEEN_RESET] > 1, "stimulus: snapshots and resets");
      end
      "wrap": begin
        wrap_sequence();
        check(
            seen[SEEN_STEP_CARRY_WRAP] > 0 && seen[SEEN_SET_CARRY_WRAP] > 0
                && seen[SEEN_STEP_TWO] > 0 && seen[SEEN_SECONDS_WRAP] > 0,
            "stimulus: carry, step and set on the wrap cycle");
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    check(model.unmodelled == 0, "stimulus: a step or set while the clocks are held at zero");
    $display("cycles %0d, seen:", cycle);
    for (int index = 0; index < SEEN_COUNT; index++) begin
      seen_e name;
      name = seen_e'(index);
      $display("  %s %0d", name.name(), seen[index]);
    end
    $display("checks=%0d errors=%0d", checks, errors);
    if (errors == 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
