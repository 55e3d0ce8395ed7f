// =============================================================================
// clk_ref_pkg.sv : cycle model of the time base and its window
// =============================================================================

package clk_ref_pkg;

  import tbr_pkg::*;

  // ===========================================================================
  // Window 1
  // ===========================================================================

  localparam logic [15:0] OFFSET_RATE_FRAC = 16'h0000;
  localparam logic [15:0] OFFSET_RATE_NS = 16'h0004;
  localparam logic [15:0] OFFSET_STEP_NS = 16'h0008;
  localparam logic [15:0] OFFSET_SET_SEC_LO = 16'h0010;
  localparam logic [15:0] OFFSET_SET_SEC_HI = 16'h0014;
  localparam logic [15:0] OFFSET_SET_NS = 16'h0018;
  localparam logic [15:0] OFFSET_PTP_FRAC = 16'h0020;
  localparam logic [15:0] OFFSET_PTP_NS = 16'h0024;
  localparam logic [15:0] OFFSET_PTP_SEC_LO = 16'h0028;
  localparam logic [15:0] OFFSET_PTP_SEC_HI = 16'h002C;
  localparam logic [15:0] OFFSET_MONO_FRAC = 16'h0030;
  localparam logic [15:0] OFFSET_MONO_NS_LO = 16'h0034;
  localparam logic [15:0] OFFSET_MONO_NS_HI = 16'h0038;

  // ===========================================================================
  // Counting rules
  // ===========================================================================

  localparam longint SECOND_NS = 1_000_000_000;
  localparam longint STEP_LIMIT_NS = 999_999_999;
  localparam int unsigned MICROSECOND_NS = 1_000;
  localparam int unsigned MILLISECOND_NS = 1_000_000;

  // edges after the reset at which both clocks still show zero
  localparam int unsigned QUIET_EDGES = 3;

  // what happened in one cycle, for the checks of the stimulus
  typedef struct {
    bit     carry;          // the fraction carried into the nanoseconds
    bit     wrap;           // rate and carry alone reach 10^9
    bit     carry_wraps;    // without the carry the sum would stay below 10^9
    bit     step;
    bit     set;
    bit     snapshot;
    bit     rate;
    int     seconds_moved;  // by the rate, carry and step together
    bit     low_word;       // seconds [47:32] changed other than by a set
    bit     seconds_wrap;   // seconds passed 2^48 - 1 to 0 or back
    longint before_ns;      // PTP nanoseconds shown in the cycle before
  } cycle_events_t;

  // ===========================================================================
  // Model
  // ===========================================================================

  // The state after cycle() holds what the ports show in that cycle. The
  // nanoseconds and seconds are kept apart and normalized with explicit
  // carries, one cycle at a time, as the specification states the rule.
  class clk_ref;

    // PTP time, monotonic time and the ticks of the current cycle
    logic          [47:0] seconds;
    longint               nanoseconds;
    logic          [31:0] fraction;
    logic          [47:0] mono_ns;
    int unsigned          us_remainder;
    int unsigned          ms_remainder;
    bit                   tick_us;
    bit                   tick_ms;

    // registers
    logic          [ 7:0] rate_ns;
    logic          [31:0] rate_frac;
    logic          [31:0] staged_frac;
    logic          [47:0] staged_seconds;
    ptp_time_t            snap_ptp;
    mono_time_t           snap_mono;

    // edges with the reset released since the last edge that sampled it low
    int unsigned          edges_high;

    // response due for the access acknowledged in this cycle
    bit                   expect_err;
    logic          [31:0] expect_rdata;

    cycle_events_t        events;

    // a step or set acknowledged while the clocks are held at zero, which
    // the specification leaves open and the stimulus must avoid
    int unsigned          unmodelled;

    function new();
      unmodelled = 0;
      reset();
    endfunction

    function void reset();
      seconds        = '0;
      nanoseconds    = 0;
      fraction       = '0;
      mono_ns        = '0;
      us_remainder   = 0;
      ms_remainder   = 0;
      tick_us        = 1'b0;
      tick_ms        = 1'b0;
      rate_ns        = RATE_NOMINAL.ns;
      rate_frac      = RATE_NOMINAL.frac;
      staged_frac    = RATE_NOMINAL.frac;
      staged_seconds = '0;
      snap_ptp       = '0;
      snap_mono      = '0;
      edges_high     = 0;
      expect_err     = 1'b0;
      expect_rdata   = '0;
      events         = '{default: 0};
    endfunction

    function ptp_time_t ptp();
      ptp_time_t value;
      value.sec  = seconds;
      value.ns   = 30'(nanoseconds);
      value.frac = fraction;
      return value;
    endfunction

    function mono_time_t mono();
      mono_time_t value;
      value.ns   = mono_ns;
      value.frac = fraction;
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------

    // Decodes one acknowledged access, sets the expected response and applies
    // everything but a step or a set, which it hands back to cycle().
    function void access (input bit write, input logic [15:0] address, input logic [31:0] wdata,
                          input ptp_time_t shown_ptp, input mono_time_t shown_mono,
                          output bit do_step, output longint step_ns, output bit do_set,
                          output logic [29:0] set_ns);
      do_step      = 1'b0;
      do_set       = 1'b0;
      step_ns      = 0;
      set_ns       = '0;
      expect_err   = 1'b0;
      expect_rdata = '0;

      case (address)
        OFFSET_RATE_FRAC: begin
          if (write) staged_frac = wdata;
          else expect_rdata = rate_frac;
        end
        OFFSET_RATE_NS: begin
          if (write) begin
            rate_ns     = wdata[7:0];
            rate_frac   = staged_frac;
            events.rate = 1'b1;
          end else begin
            expect_rdata = {24'h0, rate_ns};
          end
        end
        OFFSET_STEP_NS: begin
          if (write) begin
            step_ns = longint'($signed(wdata));
            if (step_ns > STEP_LIMIT_NS || step_ns < -STEP_LIMIT_NS) expect_err = 1'b1;
            else do_step = 1'b1;
          end
        end
        OFFSET_SET_SEC_LO: begin
          if (write) staged_seconds[31:0] = wdata;
          else expect_rdata = staged_seconds[31:0];
        end
        OFFSET_SET_SEC_HI: begin
          if (write) staged_seconds[47:32] = wdata[15:0];
          else expect_rdata = {16'h0, staged_seconds[47:32]};
        end
        OFFSET_SET_NS: begin
          if (write) begin
            if (wdata >= 32'(SECOND_NS)) begin
              expect_err = 1'b1;
            end else begin
              do_set = 1'b1;
              set_ns = wdata[29:0];
            end
          end
        end
        OFFSET_PTP_FRAC, OFFSET_MONO_FRAC: begin
          if (write) begin
            expect_err = 1'b1;
          end else begin
            snap_ptp        = shown_ptp;
            snap_mono       = shown_mono;
            events.snapshot = 1'b1;
            expect_rdata    = (address == OFFSET_PTP_FRAC) ? shown_ptp.frac : shown_mono.frac;
          end
        end
        OFFSET_PTP_NS: begin
          if (write) expect_err = 1'b1;
          else expect_rdata = {2'b00, snap_ptp.ns};
        end
        OFFSET_PTP_SEC_LO: begin
          if (write) expect_err = 1'b1;
          else expect_rdata = snap_ptp.sec[31:0];
        end
        OFFSET_PTP_SEC_HI: begin
          if (write) expect_err = 1'b1;
          else expect_rdata = {16'h0, snap_ptp.sec[47:32]};
        end
        OFFSET_MONO_NS_LO: begin
          if (write) expect_err = 1'b1;
          else expect_rdata = snap_mono.ns[31:0];
        end
        OFFSET_MONO_NS_HI: begin
          if (write) expect_err = 1'b1;
          else expect_rdata = {16'h0, snap_mono.ns[47:32]};
        end
        default: expect_err = 1'b1;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // One core cycle
    // -------------------------------------------------------------------------

    // The request is the bus as sampled at the edge that ends the cycle, and
    // ack is the acknowledge of that cycle.
    function void cycle(input bit ack, input bit write, input logic [15:0] address,
                        input logic [31:0] wdata);
      ptp_time_t          shown_ptp;
      mono_time_t         shown_mono;
      bit                 do_step;
      bit                 do_set;
      longint             step_ns;
      logic        [29:0] set_ns;
      logic        [32:0] fraction_sum;
      int unsigned        whole_ns;
      longint             ns_sum;
      int                 moved;
      logic        [47:0] old_seconds;

      shown_ptp        = ptp();
      shown_mono       = mono();
      events           = '{default: 0};
      events.before_ns = nanoseconds;
      tick_us          = 1'b0;
      tick_ms          = 1'b0;
      do_step          = 1'b0;
      do_set           = 1'b0;

      // the access acts first, so a new rate is R(A)
      if (ack) begin
        access (write, address, wdata, shown_ptp, shown_mono, do_step, step_ns, do_set, set_ns);
      end
      events.step = do_step;
      events.set  = do_set;

      if (edges_high <= QUIET_EDGES) begin
        if (do_step || do_set) unmodelled++;
        return;
      end

      // fraction and its carry, shared by both clocks
      fraction_sum = {1'b0, fraction} + {1'b0, rate_frac};
      fraction     = fraction_sum[31:0];
      events.carry = fraction_sum[32];
      whole_ns     = int'(rate_ns) + int'(fraction_sum[32]);

      // monotonic time and its ticks
      mono_ns      = mono_ns + 48'(whole_ns);
      us_remainder += whole_ns;
      if (us_remainder >= MICROSECOND_NS) begin
        us_remainder -= MICROSECOND_NS;
        tick_us = 1'b1;
      end
      ms_remainder += whole_ns;
      if (ms_remainder >= MILLISECOND_NS) begin
        ms_remainder -= MILLISECOND_NS;
        tick_ms = 1'b1;
      end

      // PTP nanoseconds with the step, then the seconds
      ns_sum             = nanoseconds + longint'(whole_ns);
      events.wrap        = ns_sum >= SECOND_NS;
      events.carry_wraps = events.carry && (ns_sum == SECOND_NS);
      if (do_step) ns_sum += step_ns;
      moved = 0;
      while (ns_sum >= SECOND_NS) begin
        ns_sum -= SECOND_NS;
        moved++;
      end
      while (ns_sum < 0) begin
        ns_sum += SECOND_NS;
        moved--;
      end
      events.seconds_moved = moved;

      old_seconds = seconds;
      if (do_set) begin
        seconds     = staged_seconds;
        nanoseconds = longint'(set_ns);
      end else begin
        seconds = seconds + 48'(longint'(moved));
        nanoseconds = ns_sum;
        events.low_word = seconds[47:32] != old_seconds[47:32];
        events.seconds_wrap = (moved > 0 && seconds < old_seconds)
            || (moved < 0 && seconds > old_seconds);
      end
    endfunction

  endclass

endpackage
