// =============================================================================
// tb_gmii_rx_port.sv : GMII source, PTP model and checker of one port
// =============================================================================

`timescale 1fs / 1fs

module tb_gmii_rx_port
  import tbr_pkg::*;
#(
    parameter int unsigned       PORT        = 0,
    parameter logic        [3:0] LAN_ID      = LAN_ID_A,
    parameter int unsigned       SOF_SPACING = CLS_LAT_MAX,
    parameter int unsigned       HDR_SPACING = CLS_LAT_MAX + 1
) (
    input  int unsigned seed,
    input  logic        core_clk,
    input  logic        core_clk_en,
    input  logic        core_rst_n,
    input  logic        start,
    input  logic        finish,
    output logic        done,
    output logic        final_done,
    output int          errors,
    output int          checks,
    output longint      stamp_err_min_fs,
    output longint      stamp_err_max_fs,
    output int          stamps
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam longint unsigned FS_PER_NS = 64'd1_000_000;
  localparam logic [127:0] FS_PER_SEC = 128'd1_000_000_000_000_000;
  localparam longint STAMP_LIMIT = 64'sd4_000_000;  // 4 ns

  // the specified spread: half a core period either way plus the rounding
  // to whole nanoseconds, with 10 ps for the clock models
  localparam longint STAMP_SPREAD = 64'sd869_565 + 64'sd500_000 + 64'sd10_000;
  localparam int unsigned CUT_LEN = 1536;

  // ===========================================================================
  // Expected frame
  // ===========================================================================

  class rx_frame;
    int unsigned id;
    logic [7:0] data[$];  // bytes sent after the SFD
    int er_index;  // byte sent with rx_er, -1 for none
    longint unsigned sfd_time;  // fs, rx edge that samples the SFD
    logic [127:0] ptp_off;  // fs added to simulation time
    logic [15:0] phy;
    bit may_drop;
    bit may_abort;
    bit may_overflow;
    bit stamp_check;
    longint unsigned late_until;  // fs, latest capture after a core stall
  endclass

  rx_frame        exp_q    [  $];

  // ===========================================================================
  // CRC-32, table driven
  // ===========================================================================

  logic    [31:0] crc_table[256];

  initial begin
    for (int n = 0; n < 256; n++) begin
      logic [31:0] c;
      c = 32'(n);
      repeat (8) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      crc_table[n] = c;
    end
  end

  function automatic logic [31:0] crc_of(ref logic [7:0] bytes[$], input int n);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < n; i++) c = crc_table[8'(c)^bytes[i]] ^ (c >> 8);
    return c;
  endfunction

  // ===========================================================================
  // Clocks, reset and DUT
  // ===========================================================================

  logic                   rx_clk = 1'b0;
  logic                   rx_rst_n = 1'b0;
  logic            [ 7:0] rxd = '0;
  logic                   rx_dv = 1'b0;
  logic                   rx_er = 1'b0;
  ptp_time_t              ptp_time;
  logic            [15:0] phy_delay = '0;
  rx_word_t               word;
  rx_hdr_t                hdr;
  rx_end_t                frame_end;
  longint unsigned        rx_period;
  int                     ppm;

  initial begin
    longint unsigned phase;
    #1;
    void'($urandom(seed));
    if (!$value$plusargs($sformatf("PPM_%0d=%%d", PORT), ppm)) ppm = $urandom_range(0, 200) - 100;
    rx_period = longint'(8_000_000.0 * (1.0 + real'(ppm) * 1.0e-6));
    phase     = $urandom_range(0, 8_000_000);
    $display("port %0d: rx period %0d fs (%0d ppm), phase %0d fs", PORT, rx_period, ppm, phase);
    #(phase);
    forever begin
      #(rx_period / 2) rx_clk = 1'b1;
      #(rx_period - rx_period / 2) rx_clk = 1'b0;
    end
  end

  tbr_gmii_rx #(
      .LAN_ID     (LAN_ID),
      .SOF_SPACING(SOF_SPACING)
  ) u_dut (
      .i_rx_clk      (rx_clk),
      .i_rx_rst_n    (rx_rst_n),
      .i_rxd         (rxd),
      .i_rx_dv       (rx_dv),
      .i_rx_er       (rx_er),
      .i_clk         (core_clk),
      .i_rst_n       (core_rst_n),
      .i_ptp_time    (ptp_time),
      .i_phy_delay_ns(phy_delay),
      .o_word        (word),
      .o_hdr         (hdr),
      .o_end         (frame_end)
  );

  // ===========================================================================
  // PTP time: simulation time plus an offset that the source moves between
  // frames, published after each core edge as the time of that edge
  // ===========================================================================

  logic [127:0] ptp_off = 128'd1 * FS_PER_SEC;

  function automatic ptp_time_t ptp_of_fs(input logic [127:0] fs);
    ptp_time_t         t;
    logic      [127:0] rem;
    t.sec  = 48'(fs / FS_PER_SEC);
    rem    = fs % FS_PER_SEC;
    t.ns   = 30'(rem / 128'(FS_PER_NS));
    t.frac = 32'(((rem % 128'(FS_PER_NS)) << 32) / 128'(FS_PER_NS));
    return t;
  endfunction

  always @(posedge core_clk) ptp_time <= ptp_of_fs(ptp_off + 128'($time));

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned     sent = 0;
  int unsigned     delivered = 0;
  int unsigned     dropped = 0;
  int unsigned     aborted = 0;
  int unsigned     overflowed = 0;
  int unsigned     bad_status = 0;
  int unsigned     tagged_frames = 0;
  int unsigned     borrow_stamps = 0;
  int unsigned     rx_resets = 0;
  int unsigned     late_stamps = 0;

  longint unsigned sfd_log               [$];
  longint unsigned core_grace_until = 0;
  longint unsigned rx_grace_until = 0;
  longint unsigned stall_start = 0;
  longint unsigned stall_grace_until = 0;
  bit              moving_offsets = 1'b1;
  bit              short_gaps = 1'b0;
  int unsigned     runt_run = 0;
  int unsigned     round_left = 0;
  bit              round_close = 1'b0;
  int unsigned     normal_left = 0;
  int unsigned     rounds_done = 0;

  initial begin
    errors           = 0;
    checks           = 0;
    stamps           = 0;
    stamp_err_min_fs = 0;
    stamp_err_max_fs = 0;
    done             = 1'b0;
    final_done       = 1'b0;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("port %0d at %0t: %s", PORT, $time, what);
    end
  endtask

  // ===========================================================================
  // Events that may lose frames
  // ===========================================================================

  // a core reset loses every frame not yet delivered and the next ones
  always @(negedge core_rst_n) begin
    foreach (exp_q[i]) exp_q[i].may_drop = 1'b1;
  end

  always @(posedge core_rst_n) core_grace_until = $time + 64'd400_000_000;

  // a stopped core clock can fill the FIFO, and cannot stamp
  always @(negedge core_clk_en) begin
    stall_start = $time;
    foreach (exp_q[i]) begin
      exp_q[i].may_drop     = 1'b1;
      exp_q[i].may_overflow = 1'b1;
      if (exp_q[i].sfd_time + 64'd40_000_000 > $time) exp_q[i].stamp_check = 1'b0;
    end
  end

  // With a single SFD around the stall, its stamp is held up but still the
  // frame's own, taken after the SFD and within a few cycles of the restart.
  // Two or more toggles during a stall can cancel, so their stamps are not
  // checked.
  always @(posedge core_clk_en) begin
    int unsigned in_window;
    stall_grace_until = $time + 64'd400_000_000;
    in_window         = 0;
    foreach (sfd_log[i]) if (sfd_log[i] + 64'd40_000_000 > stall_start) in_window++;
    if (in_window == 1) begin
      foreach (exp_q[i]) begin
        if (exp_q[i].sfd_time + 64'd40_000_000 > stall_start) begin
          exp_q[i].late_until = $time + 64'd30_000_000;
        end
      end
    end
  end

  task automatic rx_reset_pulse(input int unsigned cycles);
    @(negedge rx_clk);
    rx_rst_n = 1'b0;
    rx_resets++;
    foreach (exp_q[i]) begin
      exp_q[i].may_drop  = 1'b1;
      exp_q[i].may_abort = 1'b1;
    end
    repeat (cycles) @(negedge rx_clk);
    rx_rst_n       = 1'b1;
    rx_grace_until = $time + 40 * rx_period;
  endtask

  // ===========================================================================
  // Frame generation
  // ===========================================================================

  typedef struct {
    int unsigned length;        // bytes with FCS before any change
    bit          vlan;
    bit          bad_crc;
    int          truncate;      // bytes kept, -1 for all
    int          er_index;
    int unsigned preamble;
    int unsigned gap;
    int          pre_kind;      // 0 normal, 1 no SFD, 2 garbage, 3 rx_er in preamble
    int          rx_reset_at;   // byte index, -1 for none
    int unsigned rx_reset_len;
  } frame_plan_t;

  function automatic void build_bytes(input int unsigned id, input frame_plan_t plan,
                                      ref logic [7:0] data[$]);
    logic        [31:0] fcs;
    logic        [15:0] ethertype;
    int unsigned        body;
    data.delete();
    body = (plan.length > 4) ? plan.length - 4 : plan.length;
    for (int i = 0; i < body; i++) data.push_back(8'($urandom()));
    if (body > 0) data[0] = id[7:0];
    if (body > 1) data[1] = id[15:8];
    case ($urandom_range(
        0, 3
    ))
      0:       ethertype = 16'h88B8;
      1:       ethertype = 16'h88FB;
      2:       ethertype = 16'h0800;
      default: ethertype = 16'($urandom_range(16'h0600, 16'h80FF));
    endcase
    if (plan.vlan) begin
      if (body > 12) data[12] = 8'h81;
      if (body > 13) data[13] = 8'h00;
      if (body > 16) data[16] = ethertype[15:8];
      if (body > 17) data[17] = ethertype[7:0];
    end else begin
      if (body > 12) data[12] = ethertype[15:8];
      if (body > 13) data[13] = ethertype[7:0];
    end
    if (plan.length > 4) begin
      fcs = ~crc_of(data, data.size());
      for (int i = 0; i < 4; i++) data.push_back(fcs[8*i+:8]);
    end
    if (plan.bad_crc) data[$urandom_range(0, data.size()-1)] ^= 8'(1 << $urandom_range(0, 7));
    if (plan.truncate >= 0) while (data.size() > plan.truncate) void'(data.pop_back());
  endfunction

  // ===========================================================================
  // GMII source
  // ===========================================================================

  task automatic drive(input logic [7:0] value, input logic dv, input logic er);
    @(negedge rx_clk);
    rxd   = value;
    rx_dv = dv;
    rx_er = er;
  endtask

  // place the next SFD near a second boundary or anywhere, and pick a PHY
  // delay, while no stamp is in flight
  task automatic move_offset(input int unsigned bytes_to_sfd);
    longint unsigned         sfd_guess;
    logic            [127:0] target_fs;
    int unsigned             target_ns;
    case ($urandom_range(
        0, 4
    ))
      0:       phy_delay = '0;
      1, 2:    phy_delay = 16'($urandom_range(0, 2000));
      default: phy_delay = 16'($urandom());
    endcase
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: target_ns = $urandom_range(0, 32'(phy_delay) + 60);
      4:          target_ns = 999_999_999 - $urandom_range(0, 100);
      default:    target_ns = $urandom_range(0, 999_999_999);
    endcase
    sfd_guess = $time + 64'(bytes_to_sfd) * rx_period;
    target_fs = 128'($urandom_range(1, 32'hFFFF)) * FS_PER_SEC + 128'(target_ns) * FS_PER_NS +
        128'($urandom_range(0, 999_999));
    ptp_off = target_fs - 128'(sfd_guess);
  endtask

  function automatic logic [7:0] garbage_byte();
    logic [7:0] value;
    value = 8'($urandom());
    return (value == 8'h55 || value == 8'hD5) ? 8'h00 : value;
  endfunction

  task automatic send(input frame_plan_t plan);
    rx_frame           f;
    logic        [7:0] data        [$];
    int unsigned       id;
    bit                reset_fired;

    id = sent;
    sent++;
    build_bytes(id, plan, data);

    // gap, with the offset moved half way
    for (int i = 0; i < plan.gap; i++) begin
      if (moving_offsets && i == plan.gap / 2 && core_clk_en && ($time > stall_grace_until)) begin
        move_offset(plan.gap - i + plan.preamble + 1);
      end
      drive(8'($urandom()), 1'b0, 1'($urandom_range(0, 15) == 0));
    end

    // preamble and its faults
    for (int i = 0; i < plan.preamble; i++) drive(8'h55, 1'b1, 1'b0);
    case (plan.pre_kind)
      1:       return;
      2: begin
        drive(garbage_byte(), 1'b1, 1'b0);
        if (data.size() > 0) begin
          drive(8'hD5, 1'b1, 1'b0);
          foreach (data[i]) drive(data[i], 1'b1, 1'b0);
        end
        return;
      end
      3: begin
        drive(8'h55, 1'b1, 1'b1);
        drive(8'hD5, 1'b1, 1'b0);
        foreach (data[i]) drive(data[i], 1'b1, 1'b0);
        return;
      end
      default: ;
    endcase

    // SFD, sampled on the next rising edge
    drive(8'hD5, 1'b1, 1'b0);
    @(posedge rx_clk);
    f             = new();
    f.id          = id;
    f.data        = data;
    f.er_index    = plan.er_index;
    f.sfd_time    = $time;
    f.ptp_off     = ptp_off;
    f.phy         = phy_delay;
    f.stamp_check = 1'b1;
    sfd_log.push_back($time);
    if (sfd_log.size() > 16) void'(sfd_log.pop_front());
    f.late_until = 0;
    f.may_drop     = !core_rst_n || ($time < core_grace_until) || !rx_rst_n
                   || ($time < rx_grace_until) || !core_clk_en || ($time < stall_grace_until);
    f.may_overflow = !core_clk_en || ($time < stall_grace_until);
    if (!core_clk_en || ($time < stall_grace_until)) f.stamp_check = 1'b0;
    // below the minimum gap a runt may carry the stamp of a later frame
    if (short_gaps && data.size() < 64) f.stamp_check = 1'b0;
    if (data.size() > 0) exp_q.push_back(f);

    // frame bytes, with a receive reset part way through
    reset_fired = 1'b0;
    foreach (data[i]) begin
      if (i == plan.rx_reset_at) begin
        fork
          rx_reset_pulse(plan.rx_reset_len);
        join_none
        reset_fired = 1'b1;
      end
      drive(data[i], 1'b1, (i == plan.er_index));
    end
    drive(8'($urandom()), 1'b0, 1'b0);
    if (reset_fired) wait (rx_rst_n);
  endtask

  // ===========================================================================
  // Traffic mixes
  // ===========================================================================

  function automatic frame_plan_t plan_frame(input string mode);
    frame_plan_t p;
    int unsigned pick;
    p.vlan         = ($urandom_range(0, 9) < 3);
    p.bad_crc      = 1'b0;
    p.truncate     = -1;
    p.er_index     = -1;
    p.preamble     = 7;
    p.gap          = 12;
    p.pre_kind     = 0;
    p.rx_reset_at  = -1;
    p.rx_reset_len = 1;
    pick           = $urandom_range(0, 99);
    if (pick < 15) p.length = 64;
    else if (pick < 22) p.length = 1536;
    else if (pick < 27) p.length = 1537 + $urandom_range(0, 3) * $urandom_range(0, 40);
    else if (pick < 35) p.length = 60 + $urandom_range(0, 3);
    else if (pick < 45) p.length = $urandom_range(1, 24);
    else if (pick < 55) p.length = $urandom_range(65, 100);
    else p.length = $urandom_range(64, 1536);

    if (mode == "b2b") begin
      p.length = ($urandom_range(0, 3) == 0) ? $urandom_range(64, 200) : 64;
      return p;
    end

    if ($urandom_range(0, 9) == 0) p.bad_crc = 1'b1;
    if ($urandom_range(0, 19) == 0) p.truncate = $urandom_range(0, p.length);
    if ($urandom_range(0, 19) == 0) p.er_index = $urandom_range(0, p.length);
    if ($urandom_range(0, 3) == 0) p.preamble = $urandom_range(0, 15);
    if ($urandom_range(0, 2) == 0) p.gap = $urandom_range(12, 40);
    case ($urandom_range(
        0, 49
    ))
      0:       p.pre_kind = 1;
      1:       p.pre_kind = 2;
      2:       p.pre_kind = 3;
      default: p.pre_kind = 0;
    endcase
    if (mode == "overflow" && $urandom_range(0, 3) == 0) p.length = $urandom_range(1, 16);
    if (mode == "tight") begin
      p.gap      = $urandom_range(1, 11);
      p.preamble = $urandom_range(0, 3);
      if ($urandom_range(0, 1)) p.length = $urandom_range(1, 12);
      else p.length = $urandom_range(64, 300);
    end
    // bursts of runts with one idle byte and no preamble build a backlog behind
    // the end-record spacing, so start words follow end words at once; a
    // burst ends after six runts, short of a FIFO overflow
    if (mode == "runts") begin
      p.gap      = 1;
      p.preamble = 0;
      p.pre_kind = 0;
      p.truncate = -1;
      if (runt_run >= 6 || $urandom_range(0, 7) == 0) begin
        p.length = $urandom_range(64, 120);
        runt_run = 0;
      end else begin
        p.length = $urandom_range(1, 4);
        runt_run++;
      end
    end
    // rounds of two to twelve one-byte frames with one idle byte and no
    // preamble, each closed by a frame of 64 to 94 bytes with the same gap,
    // and up to three frames at the standard gap before the next round
    if (mode == "rounds") begin
      p.bad_crc  = 1'b0;
      p.truncate = -1;
      p.er_index = -1;
      p.pre_kind = 0;
      if (round_left == 0 && !round_close && normal_left == 0) round_left = $urandom_range(2, 12);
      if (round_left > 0) begin
        p.length   = 1;
        p.gap      = 0;
        p.preamble = 0;
        round_left--;
        round_close = (round_left == 0);
      end else if (round_close) begin
        p.length    = $urandom_range(64, 94);
        p.gap       = 0;
        p.preamble  = 0;
        round_close = 1'b0;
        normal_left = $urandom_range(0, 3);
        rounds_done++;
      end else begin
        p.length   = $urandom_range(64, 200);
        p.gap      = 12;
        p.preamble = 7;
        normal_left--;
      end
    end
    if (mode == "resets" && $urandom_range(0, 5) == 0) begin
      p.rx_reset_at  = $urandom_range(0, p.length);
      p.rx_reset_len = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(2, 20);
    end
    return p;
  endfunction

  initial begin
    string       mode;
    int unsigned frames;
    if (!$value$plusargs("MODE=%s", mode)) mode = "frames";
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 300;
    #1;
    void'($urandom(seed + 1));
    moving_offsets = (mode != "tight") && (mode != "runts") && (mode != "rounds");
    short_gaps     = (mode == "runts") || (mode == "rounds");
    if (!moving_offsets) phy_delay = 16'($urandom_range(0, 3000));
    wait (start);
    repeat (3) @(negedge rx_clk);
    rx_rst_n = 1'b1;
    repeat (20) @(negedge rx_clk);
    for (int n = 0; n < frames; n++) begin
      send(plan_frame(mode));
      if (mode == "resets" && $urandom_range(0, 15) == 0) begin
        rx_reset_pulse($urandom_range(1, 3));
        repeat (2) drive(8'h00, 1'b0, 1'b0);
      end
    end
    repeat (30) drive(8'h00, 1'b0, 1'b0);
    done = 1'b1;
  end

  // ===========================================================================
  // Core-side monitor
  // ===========================================================================

  logic            [7:0] got                [$];
  bit                    got_open = 1'b0;
  bit                    got_hdr = 1'b0;
  int unsigned           got_hdr_word;
  rx_hdr_t               got_hdr_value;
  int unsigned           got_words;
  longint unsigned       core_cycle = 0;
  longint unsigned       last_end_cycle = 0;
  bit                    end_seen = 1'b0;
  longint unsigned       last_hdr_cycle = 0;
  bit                    hdr_seen = 1'b0;

  function automatic logic [7:0] byte_at(ref logic [7:0] bytes[$], input int index,
                                         input int count);
    return (index >= 0 && index < count) ? bytes[index] : 8'h00;
  endfunction

  task automatic check_frame(input rx_end_t fe, input bit abort_word);
    rx_frame            f;
    int unsigned        count;
    bit                 prefix;
    bit                 vlan;
    int unsigned        hdr_word;
    rx_status_t         status;
    logic        [47:0] trailer;
    logic        [47:0] src;
    rx_hdr_t            exp_hdr;
    int                 last_word;

    count = got.size();

    // the head of the queue, after frames that may have been lost
    f     = null;
    while (exp_q.size() > 0) begin
      prefix = (count <= exp_q[0].data.size());
      for (int i = 0; i < count && prefix; i++) prefix = (got[i] == exp_q[0].data[i]);
      if (prefix) begin
        f = exp_q.pop_front();
        break;
      end
      if (exp_q[0].may_drop) begin
        void'(exp_q.pop_front());
        dropped++;
      end else begin
        check(1'b0, $sformatf(
              "frame %0d missing or changed, got %0d bytes starting %h",
              exp_q[0].id,
              count,
              (count > 0) ? got[0] : 8'h00
              ));
        void'(exp_q.pop_front());
      end
    end
    if (f == null) begin
      check(1'b0, $sformatf("frame of %0d bytes delivered that was never sent", count));
      return;
    end
    delivered++;

    // bytes, length and status
    status = '0;
    if (fe.status.abort) begin
      aborted++;
      check(f.may_abort, $sformatf("frame %0d aborted without a receive reset", f.id));
      check(abort_word, "abort status on an end word with bytes");
      status.abort = 1'b1;
    end else begin
      if (fe.status.overflow) begin
        overflowed++;
        check(f.may_overflow, $sformatf("frame %0d overflowed without a core stall", f.id));
        status.overflow = 1'b1;
      end else begin
        check(count == ((f.data.size() > CUT_LEN) ? CUT_LEN : f.data.size()), $sformatf(
              "frame %0d: %0d bytes delivered of %0d", f.id, count, f.data.size()));
      end
      status.oversize = (f.data.size() > CUT_LEN) && (count == CUT_LEN);
      status.crc_err  = (crc_of(got, count) != 32'hDEBB_20E3);
      status.runt     = (count < 64);
      status.rx_er    = (f.er_index >= 0) && (f.er_index < count);
    end
    if (status.crc_err || status.runt || status.oversize || status.rx_er) bad_status++;
    check(fe.status == status, $sformatf(
          "frame %0d: status %b, expected %b", f.id, fe.status, status));
    check(fe.length == LEN_W'(count), $sformatf(
          "frame %0d: length %0d, expected %0d", f.id, fe.length, count));

    // trailer and source
    for (int k = 0; k < 6; k++) begin
      trailer[47-8*k-:8] = byte_at(got, count - 10 + k, count);
      src[47-8*k-:8]     = byte_at(got, 6 + k, count);
    end
    check(fe.trailer == trailer, $sformatf(
          "frame %0d: trailer %h, expected %h", f.id, fe.trailer, trailer));
    check(fe.src == src, $sformatf("frame %0d: source %h, expected %h", f.id, fe.src, src));

    // header extract, its content and the word it came with
    vlan = (byte_at(got, 12, count) == 8'h81) && (byte_at(got, 13, count) == 8'h00);
    if (vlan) tagged_frames++;
    last_word = abort_word ? count / 4 : (count - 1) / 4;
    hdr_word  = vlan ? 5 : 4;
    if (hdr_word > last_word) hdr_word = last_word;
    exp_hdr       = '0;
    exp_hdr.valid = 1'b1;
    exp_hdr.src   = src;
    for (int k = 0; k < 6; k++) exp_hdr.key.dst[47-8*k-:8] = byte_at(got, k, count);
    exp_hdr.key.vlan = vlan;
    if (vlan) begin
      exp_hdr.key.pcp       = byte_at(got, 14, count) [7:5];
      exp_hdr.key.vid       = {byte_at(got, 14, count) [3:0], byte_at(got, 15, count)};
      exp_hdr.key.ethertype = {byte_at(got, 16, count), byte_at(got, 17, count)};
      for (int k = 0; k < 4; k++) exp_hdr.key.payload[31-8*k-:8] = byte_at(got, 18 + k, count);
    end else begin
      exp_hdr.key.ethertype = {byte_at(got, 12, count), byte_at(got, 13, count)};
      for (int k = 0; k < 4; k++) exp_hdr.key.payload[31-8*k-:8] = byte_at(got, 14 + k, count);
    end
    check(got_hdr, $sformatf("frame %0d: no header", f.id));
    check(got_hdr_word == hdr_word, $sformatf(
          "frame %0d: header with word %0d, expected %0d", f.id, got_hdr_word, hdr_word));
    check(got_hdr_value == exp_hdr, $sformatf(
          "frame %0d: header %h, expected %h", f.id, got_hdr_value, exp_hdr));

    // ingress stamp against the exact SFD edge
    if (!f.stamp_check && f.late_until != 0 && !fe.status.abort) begin
      logic   [127:0] exp_fs;
      logic   [127:0] got_fs;
      longint         err_fs;
      exp_fs = f.ptp_off + 128'(f.sfd_time) - 128'(f.phy) * 128'(FS_PER_NS);
      got_fs = 128'(fe.ts.sec) * FS_PER_SEC + 128'(fe.ts.ns) * 128'(FS_PER_NS);
      err_fs = longint'(got_fs - exp_fs);
      late_stamps++;
      check(err_fs >= -STAMP_SPREAD && err_fs <= longint'(f.late_until - f.sfd_time), $sformatf(
            "frame %0d: stamp after a core stall %0.3f ns off, allowed up to %0.3f",
            f.id,
            real'(err_fs) / 1.0e6,
            real'(f.late_until - f.sfd_time) / 1.0e6
            ));
    end
    if (f.stamp_check && !fe.status.abort) begin
      logic   [127:0] exp_fs;
      logic   [127:0] got_fs;
      longint         err_fs;
      exp_fs = f.ptp_off + 128'(f.sfd_time) - 128'(f.phy) * 128'(FS_PER_NS);
      got_fs = 128'(fe.ts.sec) * FS_PER_SEC + 128'(fe.ts.ns) * 128'(FS_PER_NS);
      err_fs = longint'(got_fs - exp_fs);
      if (((f.ptp_off + 128'(f.sfd_time)) % FS_PER_SEC) < 128'(f.phy + 16'd11) * 128'(FS_PER_NS))
        borrow_stamps++;
      if (stamps == 0 || err_fs < stamp_err_min_fs) stamp_err_min_fs = err_fs;
      if (stamps == 0 || err_fs > stamp_err_max_fs) stamp_err_max_fs = err_fs;
      stamps++;
      check(fe.ts.ns < NS_PER_SEC, $sformatf("frame %0d: stamp ns %0d", f.id, fe.ts.ns));
      check(err_fs <= STAMP_LIMIT && err_fs >= -STAMP_LIMIT, $sformatf(
            "frame %0d: stamp %0d.%09d is %0.3f ns off",
            f.id,
            fe.ts.sec,
            fe.ts.ns,
            real'(err_fs) / 1.0e6
            ));
      check(err_fs <= STAMP_SPREAD && err_fs >= -STAMP_SPREAD, $sformatf(
            "frame %0d: stamp error %0.3f ns outside the specified spread",
            f.id,
            real'(err_fs) / 1.0e6
            ));
    end
  endtask

  always @(posedge core_clk) begin
    core_cycle++;
    if (!core_rst_n) begin
      got_open = 1'b0;
      got_hdr  = 1'b0;
      end_seen = 1'b0;
      hdr_seen = 1'b0;
    end else begin
      if (word.valid) begin
        if (word.sof) begin
          check(!got_open, "sof inside a frame");
          if (hdr_seen)
            check(core_cycle - last_hdr_cycle > SOF_SPACING, $sformatf(
                  "start word %0d cycles after the previous header", core_cycle - last_hdr_cycle));
          got.delete();
          got_open  = 1'b1;
          got_hdr   = 1'b0;
          got_words = 0;
        end else begin
          check(got_open, "word outside a frame");
        end
        if (hdr.valid) begin
          check(!got_hdr, "second header in a frame");
          if (hdr_seen)
            check(core_cycle - last_hdr_cycle >= HDR_SPACING, $sformatf(
                  "header %0d cycles after the previous one", core_cycle - last_hdr_cycle));
          got_hdr        = 1'b1;
          got_hdr_word   = got_words;
          got_hdr_value  = hdr;
          hdr_seen       = 1'b1;
          last_hdr_cycle = core_cycle;
        end
        check(word.eof || word.nbytes == 3'd4, "word inside a frame not full");
        for (int i = 0; i < int'(word.nbytes); i++) got.push_back(word.data[8*i+:8]);
        check(frame_end.valid == word.eof, "frame-end record not on the eof word");
        if (word.eof && got_open) begin
          if (end_seen)
            check(core_cycle - last_end_cycle >= DD_LAT_MAX + 8, $sformatf(
                  "end records %0d cycles apart", core_cycle - last_end_cycle));
          end_seen       = 1'b1;
          last_end_cycle = core_cycle;
          check(word.nbytes != 3'd0 || frame_end.status.abort, "empty end word without abort");
          check_frame(frame_end, word.nbytes == 3'd0);
          got_open = 1'b0;
        end
        got_words++;
      end else begin
        check(!hdr.valid && !frame_end.valid, "header or end record without a word");
      end
    end
  end

  // ===========================================================================
  // Final checks
  // ===========================================================================

  initial begin
    string mode;
    if (!$value$plusargs("MODE=%s", mode)) mode = "frames";
    wait (finish);
    foreach (exp_q[i]) begin
      if (exp_q[i].may_drop) dropped++;
      else check(1'b0, $sformatf("frame %0d never delivered", exp_q[i].id));
    end
    check(!got_open, "a frame was left open");
    check(delivered > 0, "no frame delivered");
    if (mode == "resets") check(aborted > 0 && rx_resets > 0, "no frame aborted by a reset");
    if (mode == "overflow") begin
      check(overflowed > 0 && late_stamps > 0, "no frame overflowed or was stamped after a stall");
    end
    if (mode == "rounds") check(rounds_done >= 20, $sformatf("%0d rounds sent", rounds_done));
    if (mode == "frames") begin
      check(bad_status > 0 && tagged_frames > 0, "frame mix without errors or tags");
      check(borrow_stamps > 0, "no stamp borrowed from the seconds");
    end
    $display("port %0d: sent %0d, delivered %0d, dropped %0d, aborted %0d, overflowed %0d,", PORT,
             sent, delivered, dropped, aborted, overflowed);
    $display("port %0d: with error status %0d, tagged %0d, rx resets %0d, stamps %0d", PORT,
             bad_status, tagged_frames, rx_resets, stamps);
    $display("port %0d: stamps held up by a core clock stall %0d", PORT, late_stamps);
    $display("port %0d: stamps borrowing from the seconds %0d, error %0.3f to %0.3f ns", PORT,
             borrow_stamps, real'(stamp_err_min_fs) / 1.0e6, real'(stamp_err_max_fs) / 1.0e6);
    final_done = 1'b1;
  end

endmodule
