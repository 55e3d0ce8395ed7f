// =============================================================================
// tb_tx.sv : unit testbench of the transmit path
// =============================================================================

`timescale 1ns / 1fs

module tb_tx;

  import tbr_pkg::*;
  import tb_tx_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam real CORE_HALF_NS = 0.869565;
  localparam real CORE_PERIOD_NS = 2.0 * CORE_HALF_NS;
  localparam real TX_PERIOD_NS = 8.0;
  localparam longint PTP_NS0 = 999_900_000;
  localparam logic [47:0] PTP_SEC0 = 48'h00AB_CDEF_0123;

  // figures of the specification
  localparam real IDLE_LAT_MIN_NS = 3.0 * CORE_PERIOD_NS + 72.0;
  localparam real IDLE_LAT_MAX_NS = 85.3;
  localparam real WORST_WAIT_NS = 318.4;
  localparam real STAMP_LIMIT_NS = 4.0;

  // register offsets
  localparam logic [15:0] R_LAN_CTRL = 16'h0000;
  localparam logic [15:0] R_LAN_STATUS = 16'h0004;
  localparam logic [15:0] R_PHY_DELAY_A = 16'h0008;
  localparam logic [15:0] R_PHY_DELAY_B = 16'h000C;
  localparam logic [15:0] R_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] R_TPL_COMMIT = 16'h0020;
  localparam logic [15:0] R_TPL_STATUS = 16'h0024;
  localparam logic [15:0] R_TX_FRAMES_A = 16'h0040;
  localparam logic [15:0] R_TX_FRAMES_B = 16'h0044;
  localparam logic [15:0] R_FRAGMENTS_A = 16'h0048;
  localparam logic [15:0] R_FRAGMENTS_B = 16'h004C;
  localparam logic [15:0] R_UNDERRUNS_A = 16'h0050;
  localparam logic [15:0] R_UNDERRUNS_B = 16'h0054;
  localparam logic [15:0] R_HOST_ERRORS = 16'h0058;
  localparam logic [15:0] R_HOST_DISCARDS = 16'h005C;
  localparam logic [15:0] R_CANCELS = 16'h0060;
  localparam logic [15:0] R_DISP_DROPS = 16'h0064;
  localparam logic [15:0] R_HOST_FRAMES = 16'h0068;
  localparam logic [15:0] R_DISPATCHES = 16'h006C;
  localparam logic [15:0] R_TS_A = 16'h0080;
  localparam logic [15:0] R_LAST_A = 16'h00A0;
  localparam logic [15:0] R_STAGE = 16'h1000;

  localparam logic [3:0] LAN_IDS[2] = '{4'hA, 4'hB};
  localparam string LAN_NAME[2] = '{"A", "B"};

  // ===========================================================================
  // Expected frames
  // ===========================================================================

  class exp_frame_t;
    int           uid;
    bit           express;
    int           pub;
    bytes_t       payload;
    bytes_t       alt;
    bit           has_alt;
    bit           rct;
    bit           optional;
    bit           cancelled;
    real          cancel_time;
    bit           ts_req;
    bit     [7:0] tag;
    longint       acc_cycle;
    real          acc_time;
  endclass

  class stamp_exp_t;
    bit  [7:0] tag;
    real       sfd_time;
  endclass

  class express_rec_t;
    int  lan;
    real acc_time;
    real sfd_time;
  endclass

  // ===========================================================================
  // DUT connections
  // ===========================================================================

  logic             clk;
  logic             rst_n;
  cfg_req_t         cfg_req;
  cfg_rsp_t         cfg_rsp;
  ptp_time_t        ptp;
  logic             disp_valid;
  logic             disp_ready;
  dispatch_t        disp;
  cancel_t          cancel;
  logic             axis_tvalid;
  logic             axis_tready;
  logic      [31:0] axis_tdata;
  logic      [ 3:0] axis_tkeep;
  logic             axis_tlast;
  logic      [11:0] axis_tuser;
  logic             txclk_a;
  logic             txclk_b;
  logic             tx_rst_n_a;
  logic             tx_rst_n_b;
  logic      [ 7:0] txd_a;
  logic      [ 7:0] txd_b;
  logic             tx_en_a;
  logic             tx_en_b;
  logic             tx_er_a;
  logic             tx_er_b;
  logic             irq;

  tbr_tx u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg_req),
      .o_cfg            (cfg_rsp),
      .i_ptp_time       (ptp),
      .i_dispatch_valid (disp_valid),
      .o_dispatch_ready (disp_ready),
      .i_dispatch       (disp),
      .i_cancel         (cancel),
      .i_axis_tvalid    (axis_tvalid),
      .o_axis_tready    (axis_tready),
      .i_axis_tdata     (axis_tdata),
      .i_axis_tkeep     (axis_tkeep),
      .i_axis_tlast     (axis_tlast),
      .i_axis_tuser     (axis_tuser),
      .i_gmii_tx_clk_a  (txclk_a),
      .i_gmii_tx_rst_n_a(tx_rst_n_a),
      .o_gmii_txd_a     (txd_a),
      .o_gmii_tx_en_a   (tx_en_a),
      .o_gmii_tx_er_a   (tx_er_a),
      .i_gmii_tx_clk_b  (txclk_b),
      .i_gmii_tx_rst_n_b(tx_rst_n_b),
      .o_gmii_txd_b     (txd_b),
      .o_gmii_tx_en_b   (tx_en_b),
      .o_gmii_tx_er_b   (tx_er_b),
      .o_irq            (irq)
  );

  // ===========================================================================
  // Bench state
  // ===========================================================================

  string              test_name;
  int                 checks;
  int                 errors;
  real                last_offer_time;
  real                host_end_time;
  real                ptp_base_ns;
  int                 pcap_fd;
  longint             cycle;
  real                edge_time;
  longint             max_cycles;
  real                tx_half           [ 2];
  bit                 tx_stop           [ 2];
  bit                 core_stop;
  semaphore           cfg_lock;
  semaphore           host_lock;
  semaphore           disp_lock;

  // model
  template_t          tpl_live          [64];
  template_t          tpl_prev          [64];
  longint             win_lo            [64];
  longint             win_hi            [64];
  bit           [1:0] tb_up;
  bit           [1:0] unsure;
  exp_frame_t         expq              [ 2]  [2] [$];
  stamp_exp_t         stamp_q           [ 2]  [$];
  express_rec_t       express_recs      [ $];
  int                 next_uid;
  int                 seq_of_uid        [int];
  int                 uid_of_seq        [int];
  real                acc_time_of_uid   [int];
  int                 exp_dispatches;
  int                 exp_disp_drops;
  int                 exp_host_frames;
  int                 exp_host_errors;
  int                 exp_host_discards;
  bit           [1:0] phy_set;
  int                 phy_delay         [ 2];

  // monitors
  bit                 mon_in_burst      [ 2];
  int                 mon_pre           [ 2];
  bit                 mon_sfd           [ 2];
  bytes_t             mon_bytes         [ 2];
  real                mon_rise          [ 2];
  real                mon_sfd_time      [ 2];
  int                 mon_gap           [ 2];
  real                mon_prev_edge     [ 2];
  logic               mon_prev_rst_n    [ 2];
  bit                 mon_started       [ 2];
  real                mon_last_fall     [ 2];
  real                burst_rise        [ 2]  [$];
  real                burst_fall        [ 2]  [$];
  int                 sfd_count         [ 2];
  int                 frag_count        [ 2];
  int                 cut_count         [ 2];
  int                 good_count        [ 2];
  int                 er_count          [ 2];
  bit                 mon_er            [ 2];
  real                sfd_times         [ 2]  [$];
  bit                 cut_ok            [ 2];
  real                no_start_after    [ 2];
  real                last_sfd          [ 2];
  bit                 check_latency;
  real                lat_max;
  real                lat_min;
  real                stamp_err_max;
  int                 stamps_checked;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0t ns: %s", $realtime, msg);
    end
  endfunction

  function automatic ptp_time_t ptp_at(input real t_ns);
    ptp_time_t p;
    real       total;
    longint    ns_int;
    real       frac;
    total  = ptp_base_ns + t_ns;
    ns_int = longint'($floor(total));
    frac   = (total - real'(ns_int)) * 4294967296.0;
    p.sec  = PTP_SEC0 + 48'(ns_int / 1_000_000_000);
    p.ns   = 30'(ns_int % 1_000_000_000);
    p.frac = 32'(longint'($floor(frac)));
    return p;
  endfunction

  // PTP time in ns relative to the bench's base second
  function automatic real ptp_ns_of(input logic [47:0] sec, input logic [29:0] ns);
    return real'(sec - PTP_SEC0) * 1.0e9 + real'(ns);
  endfunction

  function automatic string hex_of(input bytes_t q);
    string s;
    s = "";
    foreach (q[i]) s = {s, $sformatf("%02x", q[i])};
    return s;
  endfunction

  // ===========================================================================
  // Clocks, time and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever begin
      #(CORE_HALF_NS);
      if (!core_stop) clk = !clk;
    end
  end

  initial begin
    real phase[2];
    int  ppm  [2];
    for (int lan = 0; lan < 2; lan++) begin
      ppm[lan]     = int'($urandom_range(200)) - 100;
      tx_half[lan] = TX_PERIOD_NS * (1.0 + real'(ppm[lan]) * 1.0e-6) / 2.0;
      phase[lan]   = real'($urandom_range(7999)) / 1000.0;
      tx_stop[lan] = 1'b0;
    end
    $display("tx clocks: A %0d ppm phase %0.3f ns, B %0d ppm phase %0.3f ns", ppm[0], phase[0],
             ppm[1], phase[1]);
    txclk_a = 1'b0;
    txclk_b = 1'b0;
    fork
      begin
        #(phase[0]);
        forever begin
          #(tx_half[0]);
          if (!tx_stop[0]) txclk_a = !txclk_a;
        end
      end
      begin
        #(phase[1]);
        forever begin
          #(tx_half[1]);
          if (!tx_stop[1]) txclk_b = !txclk_b;
        end
      end
    join_none
  end

  initial begin
    cycle     = 0;
    edge_time = 0.0;
  end

  always @(posedge clk) begin
    cycle     <= cycle + 1;
    edge_time <= $realtime;
    ptp       <= ptp_at($realtime);
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d core cycles without the end of test", cycle);
  end

  // ===========================================================================
  // GMII monitors
  // ===========================================================================

  always @(posedge txclk_a) mon_step(0, txd_a, tx_en_a, tx_er_a, tx_rst_n_a);
  always @(posedge txclk_b) mon_step(1, txd_b, tx_en_b, tx_er_b, tx_rst_n_b);

  // outputs are sampled one edge after their launch; those launched by an edge
  // in reset must be idle, and those from before the first edge mean nothing
  function automatic void mon_step(input int lan, input logic [7:0] d, input logic en,
                                   input logic er, input logic rst_n);
    real launch;
    bit  in_reset;
    launch              = mon_prev_edge[lan];
    in_reset            = !mon_prev_rst_n[lan];
    mon_prev_edge[lan]  = $realtime;
    mon_prev_rst_n[lan] = rst_n;
    if (!mon_started[lan]) begin
      mon_started[lan] = 1'b1;
      return;
    end
    if (in_reset) begin
      check(en === 1'b0 && er === 1'b0, $sformatf(
            "LAN %s: TX_EN or TX_ER high in transmit reset", LAN_NAME[lan]));
      if (mon_in_burst[lan]) begin
        check(cut_ok[lan], $sformatf("LAN %s: burst cut by a reset", LAN_NAME[lan]));
        mon_in_burst[lan] = 1'b0;
        cut_count[lan]++;
        burst_fall[lan].push_back(launch);
      end
      mon_gap[lan] = 0;
      return;
    end
    if (en === 1'b1) begin
      if (!mon_in_burst[lan]) begin
        mon_in_burst[lan] = 1'b1;
        mon_pre[lan]      = 0;
        mon_sfd[lan]      = 1'b0;
        mon_bytes[lan]    = {};
        mon_er[lan]       = 1'b0;
        mon_rise[lan]     = launch;
        burst_rise[lan].push_back(launch);
        check(mon_gap[lan] >= 12, $sformatf(
              "LAN %s: gap of %0d cycles before a burst", LAN_NAME[lan], mon_gap[lan]));
        check(launch < no_start_after[lan], $sformatf(
              "LAN %s: burst started while the LAN is down", LAN_NAME[lan]));
      end
      if (er === 1'b1) begin
        check(cut_ok[lan], $sformatf("LAN %s: TX_ER, the transmit FIFO ran dry", LAN_NAME[lan]));
        if (!mon_er[lan]) er_count[lan]++;
        mon_er[lan] = 1'b1;
      end
      if (!mon_sfd[lan]) begin
        if (d == 8'h55) begin
          mon_pre[lan]++;
        end else if (d == 8'hD5) begin
          check(mon_pre[lan] == 7 || cut_ok[lan], $sformatf(
                "LAN %s: %0d preamble bytes", LAN_NAME[lan], mon_pre[lan]));
          mon_sfd[lan]      = 1'b1;
          mon_sfd_time[lan] = launch;
          sfd_count[lan]++;
          sfd_times[lan].push_back(launch);
        end else begin
          check(cut_ok[lan], $sformatf("LAN %s: byte %02x in the preamble", LAN_NAME[lan], d));
        end
      end else begin
        mon_bytes[lan].push_back(d);
      end
    end else begin
      if (mon_in_burst[lan]) begin
        mon_in_burst[lan]  = 1'b0;
        mon_gap[lan]       = 1;
        mon_last_fall[lan] = launch;
        burst_fall[lan].push_back(launch);
        if (!mon_sfd[lan]) begin
          if (mon_pre[lan] == 7) frag_count[lan]++;
          else
            check(cut_ok[lan], $sformatf(
                  "LAN %s: preamble of %0d bytes cut", LAN_NAME[lan], mon_pre[lan]));
        end else begin
          burst_done(lan, mon_bytes[lan], mon_rise[lan], mon_sfd_time[lan]);
        end
      end else if (mon_gap[lan] < 1000) begin
        mon_gap[lan]++;
      end
    end
  endfunction

  function automatic void burst_done(input int lan, input bytes_t burst, input real rise,
                                     input real sfd_time);
    bytes_t        fr;
    bit     [31:0] fcs;
    bit     [31:0] got;
    int            n;
    n = burst.size();
    if (n < 4) begin
      check(cut_ok[lan], $sformatf("LAN %s: burst of %0d bytes", LAN_NAME[lan], n));
      cut_count[lan]++;
      return;
    end
    fr  = burst[0:n-5];
    fcs = fcs_of(fr);
    got = {burst[n-1], burst[n-2], burst[n-3], burst[n-4]};
    if (pcap_fd != 0) pcap_write(pcap_fd, sfd_time, fr);
    if (fcs != got) begin
      check(cut_ok[lan], $sformatf(
            "LAN %s: FCS %08x, expected %08x, %0d bytes", LAN_NAME[lan], got, fcs, n));
      cut_count[lan]++;
      return;
    end
    good_count[lan]++;
    last_sfd[lan] = sfd_time;
    frame_check(lan, fr, rise, sfd_time);
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  function automatic bit frame_equal(input bytes_t a, input bytes_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit frame_matches(input exp_frame_t e, input bytes_t fr, input int lan);
    bit [15:0] seq;
    int        n;
    n   = fr.size();
    seq = (n >= 6) ? {fr[n-6], fr[n-5]} : 16'h0;
    if (frame_equal(fr, frame_of(e.payload, e.rct, seq, LAN_IDS[lan]))) return 1'b1;
    if (e.has_alt && frame_equal(fr, frame_of(e.alt, e.rct, seq, LAN_IDS[lan]))) return 1'b1;
    return 1'b0;
  endfunction

  // index of the first entry that matches, with only optional entries before it
  function automatic int match_index(input int lan, input int k, input bytes_t fr);
    for (int i = 0; i < expq[lan][k].size(); i++) begin
      if (frame_matches(expq[lan][k][i], fr, lan)) return i;
      if (!(expq[lan][k][i].optional || expq[lan][k][i].cancelled)) return -1;
    end
    return -1;
  endfunction

  function automatic void frame_check(input int lan, input bytes_t fr, input real rise,
                                      input real sfd_time);
    bit         express;
    exp_frame_t e;
    int         n;
    int         seq;
    n = fr.size();
    // the class is the queue whose next expected frame matches; a field patched
    // over the source address would defeat a guess from the bytes
    if (match_index(lan, 1, fr) >= 0) express = 1'b1;
    else if (match_index(lan, 0, fr) >= 0) express = 1'b0;
    else express = (n >= 12) && (fr[7] == 8'h47);
    while (expq[lan][express].size() > 0) begin
      e = expq[lan][express][0];
      if (frame_matches(e, fr, lan)) begin
        void'(expq[lan][express].pop_front());
        check(1'b1, "frame matched");
        if (e.cancelled) begin
          check(rise < e.cancel_time, $sformatf(
                "LAN %s: publication %0d state sent after its cancel (preamble %0.3f, cancel %0.3f)",
                LAN_NAME[lan],
                e.pub,
                rise,
                e.cancel_time
                ));
        end
        if (e.rct) begin
          seq = int'({fr[n-6], fr[n-5]});
          if (seq_of_uid.exists(e.uid)) begin
            check(seq_of_uid[e.uid] == seq, $sformatf(
                  "LAN %s: sequence %0d differs from the other LAN's %0d",
                  LAN_NAME[lan],
                  seq,
                  seq_of_uid[e.uid]
                  ));
          end else begin
            check(!uid_of_seq.exists(seq), $sformatf(
                  "LAN %s: sequence %0d used by two frames", LAN_NAME[lan], seq));
            seq_of_uid[e.uid] = seq;
            uid_of_seq[seq]   = e.uid;
          end
        end
        if (e.ts_req) begin
          stamp_exp_t s = new();
          s.tag      = e.tag;
          s.sfd_time = sfd_time;
          stamp_q[lan].push_back(s);
        end
        if (express) begin
          express_rec_t r = new();
          r.lan      = lan;
          r.acc_time = e.acc_time;
          r.sfd_time = sfd_time;
          express_recs.push_back(r);
          if (check_latency) begin
            real lat;
            lat = sfd_time - e.acc_time;
            if (lat > lat_max) lat_max = lat;
            if (lat < lat_min) lat_min = lat;
            check(lat <= IDLE_LAT_MAX_NS && lat >= IDLE_LAT_MIN_NS - 0.01, $sformatf(
                  "LAN %s: dispatch to SFD %0.3f ns", LAN_NAME[lan], lat));
          end
        end
        return;
      end
      if (e.optional || e.cancelled) begin
        void'(expq[lan][express].pop_front());
        continue;
      end
      check(1'b0, $sformatf(
            "LAN %s: %s frame does not match the next expected (uid %0d)\n  got  %s\n  want %s",
            LAN_NAME[lan],
            express ? "express" : "normal",
            e.uid,
            hex_of(
                fr
            ),
            hex_of(
                frame_of(e.payload, e.rct, 16'h0, LAN_IDS[lan])
            )
            ));
      return;
    end
    check(
        1'b0, $sformatf(
        "LAN %s: unexpected %s frame %s", LAN_NAME[lan], express ? "express" : "normal", hex_of(fr)
        ));
  endfunction

  // mark every queued state of a publication dispatched up to a cycle
  function automatic void note_cancel(input int pub, input longint cyc, input real t);
    for (int lan = 0; lan < 2; lan++) begin
      for (int i = 0; i < expq[lan][1].size(); i++) begin
        if (expq[lan][1][i].pub == pub && expq[lan][1][i].acc_cycle <= cyc &&
            !expq[lan][1][i].cancelled) begin
          expq[lan][1][i].cancelled   = 1'b1;
          expq[lan][1][i].cancel_time = t;
        end
      end
    end
  endfunction

  function automatic void mark_optional(input int lan);
    for (int i = 0; i < expq[lan][0].size(); i++) expq[lan][0][i].optional = 1'b1;
    for (int i = 0; i < expq[lan][1].size(); i++) expq[lan][1][i].optional = 1'b1;
  endfunction

  task automatic expect_drained(input string where);
    for (int lan = 0; lan < 2; lan++) begin
      for (int k = 0; k < 2; k++) begin
        for (int i = 0; i < expq[lan][k].size(); i++) begin
          check(expq[lan][k][i].optional || expq[lan][k][i].cancelled, $sformatf(
                "%s: LAN %s missing %s frame uid %0d",
                where,
                LAN_NAME[lan],
                (k != 0) ? "express" : "normal",
                expq[lan][k][i].uid
                ));
        end
        expq[lan][k] = {};
      end
    end
  endtask

  // ===========================================================================
  // Configuration bus driver
  // ===========================================================================

  task automatic cfg_access(input bit wr, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    cfg_lock.get(1);
    @(posedge clk);
    cfg_req <= '{valid: 1'b1, write: wr, addr: addr, wdata: wdata};
    do @(posedge clk); while (cfg_rsp.ack !== 1'b1);
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    cfg_req <= '0;
    cfg_lock.put(1);
  endtask

  task automatic cfg_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit          err;
    cfg_access(1'b1, addr, wdata, rdata, err);
    check(!err, $sformatf("write of %04x answered with err", addr));
  endtask

  task automatic cfg_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit err;
    cfg_access(1'b0, addr, '0, rdata, err);
    check(!err, $sformatf("read of %04x answered with err", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] want, input string name);
    logic [31:0] got;
    cfg_read(addr, got);
    check(got == want, $sformatf("%s reads %0d, expected %0d", name, got, want));
  endtask

  // ===========================================================================
  // Templates
  // ===========================================================================

  task automatic load_template(input int slot, input template_t t);
    logic [31:0] status;
    logic [31:0] word;
    do cfg_read(R_TPL_STATUS, status); while (status[0]);
    for (int w = 0; w < (t.bytes.size() + 3) / 4; w++) begin
      for (int b = 0; b < 4; b++) begin
        word[8*b+:8] = (4 * w + b < t.bytes.size()) ? t.bytes[4*w+b] : 8'($urandom);
      end
      cfg_write(R_STAGE + 16'(4 * w), word);
    end
    win_lo[slot]   = cycle;
    win_hi[slot]   = 64'h3FFF_FFFF_FFFF_FFFF;
    tpl_prev[slot] = tpl_live[slot];
    tpl_live[slot] = t;
    cfg_write(R_TPL_COMMIT, 32'(slot));
    do cfg_read(R_TPL_STATUS, status); while (status[0]);
    win_hi[slot] = cycle;
  endtask

  // ===========================================================================
  // Dispatch and cancel
  // ===========================================================================

  function automatic dispatch_t dispatch_of(input int pub, input bit [1:0] lans,
                                            input int len_override = -1);
    dispatch_t d;
    d.pub       = 6'(pub);
    d.lans      = lans;
    d.stnum     = $urandom;
    d.sqnum     = $urandom;
    d.tal       = $urandom;
    d.t_field   = {$urandom, $urandom};
    d.off_stnum = 9'(tpl_live[pub].off_st);
    d.off_sqnum = 9'(tpl_live[pub].off_sq);
    d.off_tal   = 9'(tpl_live[pub].off_tal);
    d.off_t     = 9'(tpl_live[pub].off_t);
    d.length    = 10'((len_override >= 0) ? len_override : tpl_live[pub].bytes.size());
    return d;
  endfunction

  // field offsets anywhere in the frame, overlapping and running past its end
  function automatic dispatch_t scattered(input dispatch_t d);
    d.off_stnum = 9'($urandom_range(int'(d.length) + 2));
    d.off_sqnum = ($urandom_range(1)) ? d.off_stnum + 9'($urandom_range(5)) :
        9'($urandom_range(int'(d.length) + 2));
    d.off_tal = 9'($urandom_range(int'(d.length) + 2));
    d.off_t = ($urandom_range(1)) ? d.off_tal + 9'($urandom_range(9)) - 9'd4 :
        9'($urandom_range(int'(d.length) + 2));
    return d;
  endfunction

  // template patched with the fields of a dispatch
  function automatic bytes_t patched_by(input template_t t, input dispatch_t d);
    return patched(t, int'(d.length), d.stnum, d.sqnum, d.tal, d.t_field, int'(d.off_stnum),
                   int'(d.off_sqnum), int'(d.off_tal), int'(d.off_t));
  endfunction

  function automatic void note_dispatch(input dispatch_t d, input longint acc, input real t);
    bit     [1:0] targets;
    int           uid;
    int           pub;
    bytes_t       now_bytes;
    bytes_t       old_bytes;
    bit           both;
    pub     = int'(d.pub);
    targets = d.lans & tb_up;
    if (d.length < 14 || d.length > 512 || (d.lans & (tb_up | unsure)) == 2'b00) begin
      exp_disp_drops++;
      return;
    end
    if (targets == 2'b00) begin
      return;
    end
    exp_dispatches++;
    uid = next_uid++;
    acc_time_of_uid[uid] = t;
    both = (acc >= win_lo[pub]) && (acc <= win_hi[pub] + 1) && (tpl_prev[pub] != null);
    if (acc < win_lo[pub] && tpl_prev[pub] != null) begin
      now_bytes = patched_by(tpl_prev[pub], d);
    end else begin
      now_bytes = patched_by(tpl_live[pub], d);
    end
    if (both) begin
      old_bytes = patched_by(tpl_prev[pub], d);
    end
    for (int lan = 0; lan < 2; lan++) begin
      if (d.lans[lan] && (tb_up[lan] || unsure[lan])) begin
        exp_frame_t e = new();
        e.uid       = uid;
        e.express   = 1'b1;
        e.pub       = pub;
        e.payload   = now_bytes;
        e.alt       = old_bytes;
        e.has_alt   = both;
        e.rct       = 1'b1;
        e.optional  = unsure[lan];
        e.acc_cycle = acc;
        e.acc_time  = t;
        expq[lan][1].push_back(e);
      end
    end
  endfunction

  // offer a dispatch; a cancel of the same publication follows after
  // cancel_after cycles of the first offer (none when negative)
  task automatic do_dispatch(input dispatch_t d, input int cancel_after, output longint acc,
                             output real acc_time);
    longint c_cycle;
    real    c_time;
    longint a_cycle;
    real    a_time;
    disp_lock.get(1);
    @(posedge clk);
    last_offer_time = $realtime;
    disp_valid <= 1'b1;
    disp       <= d;
    fork
      begin
        do @(posedge clk); while (disp_ready !== 1'b1);
        a_cycle = cycle;
        a_time  = edge_time;
        disp_valid <= 1'b0;
        note_dispatch(d, a_cycle, a_time);
      end
      begin
        if (cancel_after >= 0) begin
          repeat (cancel_after) @(posedge clk);
          c_cycle = cycle + 1;
          c_time  = $realtime;
          cancel <= '{valid: 1'b1, pub: d.pub};
          @(posedge clk);
          cancel <= '0;
        end
      end
    join
    if (cancel_after >= 0) note_cancel(int'(d.pub), c_cycle, c_time);
    acc      = a_cycle;
    acc_time = a_time;
    disp_lock.put(1);
  endtask

  task automatic send_cancel(input int pub);
    longint c_cycle;
    real    c_time;
    @(posedge clk);
    c_cycle = cycle + 1;
    c_time  = $realtime;
    cancel <= '{valid: 1'b1, pub: 6'(pub)};
    @(posedge clk);
    cancel <= '0;
    note_cancel(pub, c_cycle, c_time);
  endtask

  // ===========================================================================
  // Host frames
  // ===========================================================================

  function automatic bytes_t host_payload(input int uid, input int len, input bit vlan);
    bytes_t p;
    p = {
      8'h01,
      8'h1B,
      8'h19,
      8'h00,
      8'h00,
      8'($urandom),
      8'h02,
      8'h00,
      8'(uid >> 24),
      8'(uid >> 16),
      8'(uid >> 8),
      8'(uid)
    };
    if (vlan) begin
      p.push_back(8'h81);
      p.push_back(8'h00);
      p.push_back(8'h60);
      p.push_back(8'h07);
    end
    p.push_back(8'h88);
    p.push_back(8'hB5);
    while (p.size() < len) p.push_back(8'($urandom));
    while (p.size() > len) void'(p.pop_back());
    return p;
  endfunction

  // kinds of broken frames
  typedef enum int {
    HOST_GOOD,
    HOST_BAD_KEEP
  } host_kind_e;

  task automatic do_host(input bytes_t frame, input bit [1:0] lans, input bit no_rct,
                         input bit ts_req, input bit [7:0] tag, input int valid_pct,
                         input host_kind_e kind = HOST_GOOD);
    int         n;
    int         beats;
    bit   [1:0] targets;
    int         uid;
    bit         bad;
    logic [3:0] keep;
    host_lock.get(1);
    n       = frame.size();
    beats   = (n + 3) / 4;
    uid     = next_uid++;
    targets = lans & tb_up;
    bad     = (n < 14) || (n > 1518) || (kind == HOST_BAD_KEEP);
    if ((lans & (tb_up | unsure)) == 2'b00) begin
      if (unsure == 2'b00) exp_host_discards++;
    end else if (bad) begin
      exp_host_errors++;
    end else begin
      if (targets != 2'b00) exp_host_frames++;
      for (int lan = 0; lan < 2; lan++) begin
        if (lans[lan] && (tb_up[lan] || unsure[lan])) begin
          exp_frame_t e = new();
          e.uid      = uid;
          e.express  = 1'b0;
          e.pub      = -1;
          e.payload  = frame;
          e.rct      = !no_rct;
          e.optional = unsure[lan];
          e.ts_req   = ts_req;
          e.tag      = tag;
          expq[lan][0].push_back(e);
        end
      end
    end
    // one write of tvalid per time step: a drop and a raise in the same step
    // are not ordered alike by every simulator
    if (host_end_time == $realtime) @(posedge clk);
    for (int b = 0; b < beats; b++) begin
      while (int'($urandom_range(
          99
      )) >= valid_pct) begin
        axis_tvalid <= 1'b0;
        @(posedge clk);
      end
      axis_tvalid <= 1'b1;
      for (int k = 0; k < 4; k++) axis_tdata[8*k+:8] <= (4 * b + k < n) ? frame[4*b+k] : 8'hEE;
      if (b == beats - 1) begin
        keep = (n % 4 == 0) ? 4'hF : ((n % 4 == 3) ? 4'h7 : ((n % 4 == 2) ? 4'h3 : 4'h1));
        if (kind == HOST_BAD_KEEP) keep = 4'b0101;
        axis_tkeep <= keep;
        axis_tlast <= 1'b1;
      end else begin
        axis_tkeep <= (kind == HOST_BAD_KEEP) ? 4'h0 : 4'hF;
        axis_tlast <= 1'b0;
      end
      axis_tuser <= {tag, ts_req, no_rct, lans};
      do @(posedge clk); while (axis_tready !== 1'b1);
    end
    axis_tvalid <= 1'b0;
    host_end_time = $realtime;
    host_lock.put(1);
  endtask

  task automatic random_host(input bit [1:0] lans, input int valid_pct, input int min_len = 14,
                             input int max_len = 1518);
    int len;
    bit vlan;
    len  = int'($urandom_range(max_len - min_len)) + min_len;
    vlan = ($urandom_range(3) == 0) && (len >= 18);
    do_host(host_payload(next_uid, len, vlan), lans, ($urandom_range(7) == 0), 1'b0, 8'h00,
            valid_pct);
  endtask

  // ===========================================================================
  // Bring-up and waits
  // ===========================================================================

  task automatic wait_up(input bit [1:0] want);
    logic [31:0] status;
    int          tries;
    tries = 0;
    do begin
      cfg_read(R_LAN_STATUS, status);
      tries++;
    end while ((status[1:0] & want) != want && tries < 2000);
    check((status[1:0] & want) == want, $sformatf("LANs %b not up, status %08x", want, status));
  endtask

  task automatic bring_up();
    cfg_write(R_LAN_CTRL, 32'h0000_0303);
    wait_up(2'b11);
    tb_up = 2'b11;
  endtask

  // wait until both LANs have been quiet for the given time
  task automatic wait_quiet(input real quiet_ns);
    real since;
    since = $realtime;
    while ($realtime - since < quiet_ns) begin
      @(posedge clk);
      if (tx_en_a === 1'b1 || tx_en_b === 1'b1 || axis_tvalid === 1'b1 || disp_valid === 1'b1) begin
        since = $realtime;
      end
    end
  endtask

  task automatic load_templates(input int count, input int min_len, input int max_len);
    for (int pub = 0; pub < count; pub++) begin
      int len;
      len = int'($urandom_range(max_len - min_len)) + min_len;
      if (len < 96) load_template(pub, raw_sized(pub, len));
      else load_template(pub, goose_sized(pub, len));
    end
  endtask

  task automatic check_counters();
    expect_reg(R_TX_FRAMES_A, 32'(sfd_count[0]), "TX_FRAMES_A");
    expect_reg(R_TX_FRAMES_B, 32'(sfd_count[1]), "TX_FRAMES_B");
    expect_reg(R_FRAGMENTS_A, 32'(frag_count[0]), "FRAGMENTS_A");
    expect_reg(R_FRAGMENTS_B, 32'(frag_count[1]), "FRAGMENTS_B");
    expect_reg(R_UNDERRUNS_A, 32'd0, "UNDERRUNS_A");
    expect_reg(R_UNDERRUNS_B, 32'd0, "UNDERRUNS_B");
    expect_reg(R_HOST_ERRORS, 32'(exp_host_errors), "HOST_ERRORS");
    expect_reg(R_HOST_DISCARDS, 32'(exp_host_discards), "HOST_DISCARDS");
    expect_reg(R_HOST_FRAMES, 32'(exp_host_frames), "HOST_FRAMES");
    expect_reg(R_DISPATCHES, 32'(exp_dispatches), "DISPATCHES");
    expect_reg(R_DISP_DROPS, 32'(exp_disp_drops), "DISPATCH_DROPS");
  endtask

  // ===========================================================================
  // Egress stamps
  // ===========================================================================

  task automatic read_stamps(input int lan);
    logic       [31:0] tag_word;
    logic       [31:0] ns;
    logic       [31:0] sec_lo;
    logic       [31:0] sec_hi;
    stamp_exp_t        s;
    real               err;
    real               want;
    forever begin
      cfg_read(R_TS_A + 16'(lan * 16), tag_word);
      if (!tag_word[31]) begin
        check(stamp_q[lan].size() == 0, $sformatf(
              "LAN %s: %0d egress stamps missing", LAN_NAME[lan], stamp_q[lan].size()));
        return;
      end
      cfg_read(R_TS_A + 16'(lan * 16 + 4), ns);
      cfg_read(R_TS_A + 16'(lan * 16 + 8), sec_lo);
      cfg_read(R_TS_A + 16'(lan * 16 + 12), sec_hi);
      if (stamp_q[lan].size() == 0) begin
        check(1'b0, $sformatf("LAN %s: egress stamp without a frame", LAN_NAME[lan]));
        return;
      end
      s = stamp_q[lan].pop_front();
      check(tag_word[7:0] == s.tag, $sformatf(
            "LAN %s: stamp tag %02x, expected %02x", LAN_NAME[lan], tag_word[7:0], s.tag));
      want = ptp_base_ns + s.sfd_time + real'(phy_delay[lan]);
      err  = ptp_ns_of({sec_hi[15:0], sec_lo}, ns[29:0]) - want;
      if (err < 0.0 && -err > stamp_err_max) stamp_err_max = -err;
      if (err >= 0.0 && err > stamp_err_max) stamp_err_max = err;
      stamps_checked++;
      check(err <= STAMP_LIMIT_NS && err >= -STAMP_LIMIT_NS, $sformatf(
            "LAN %s: egress stamp error %0.3f ns", LAN_NAME[lan], err));
    end
  endtask

  task automatic check_last_stamp(input int lan);
    logic [31:0] ns;
    logic [31:0] sec_lo;
    logic [31:0] sec_hi;
    real         err;
    cfg_read(R_LAST_A + 16'(lan * 16), ns);
    cfg_read(R_LAST_A + 16'(lan * 16 + 4), sec_lo);
    cfg_read(R_LAST_A + 16'(lan * 16 + 8), sec_hi);
    check(ns[31], $sformatf("LAN %s: last stamp not valid", LAN_NAME[lan]));
    err = ptp_ns_of({sec_hi[15:0], sec_lo}, ns[29:0]) -
        (ptp_base_ns + last_sfd[lan] + real'(phy_delay[lan]));
    if (err < 0.0 && -err > stamp_err_max) stamp_err_max = -err;
    if (err >= 0.0 && err > stamp_err_max) stamp_err_max = err;
    stamps_checked++;
    check(err <= STAMP_LIMIT_NS && err >= -STAMP_LIMIT_NS, $sformatf(
          "LAN %s: last egress stamp error %0.3f ns", LAN_NAME[lan], err));
  endtask

  // the transmit FIFO never runs dry while the maximum-template test runs
  bit dry_check;

  a_never_dry_a :
  assert property (@(posedge txclk_a) disable iff (!dry_check) !tx_er_a);
  a_never_dry_b :
  assert property (@(posedge txclk_b) disable iff (!dry_check) !tx_er_b);

  // ===========================================================================
  // Tests
  // ===========================================================================

  // mixed publication and host traffic on both LANs
  task automatic test_basic();
    longint acc;
    real    t;
    load_templates(12, 20, 512);
    bring_up();
    fork
      begin
        for (int i = 0; i < 60; i++) begin
          int pub;
          pub = int'($urandom_range(11));
          if (i % 17 == 5) do_dispatch(dispatch_of(pub, 2'b11, 10), -1, acc, t);
          else if (i % 23 == 7) do_dispatch(dispatch_of(pub, 2'b11, 600), -1, acc, t);
          else if (i % 5 == 3) do_dispatch(scattered(dispatch_of(pub, 2'b11)), -1, acc, t);
          else do_dispatch(dispatch_of(pub, 2'($urandom_range(2) + 1)), -1, acc, t);
          repeat ($urandom_range(800)) @(posedge clk);
        end
      end
      begin
        for (int i = 0; i < 60; i++) begin
          random_host(2'($urandom_range(2) + 1), 70);
          repeat ($urandom_range(300)) @(posedge clk);
        end
      end
    join
    wait_quiet(3000.0);
    // a build and a host frame that take sequence numbers in the same cycle
    for (int offset = 0; offset < 16; offset++) begin
      fork
        do_host(host_payload(next_uid, 32, 0), 2'b11, 1'b0, 1'b0, 8'h00, 100);
        begin
          repeat (offset) @(posedge clk);
          do_dispatch(dispatch_of(offset % 12, 2'b11), -1, acc, t);
        end
      join
      wait_quiet(200.0);
    end
    expect_drained("basic");
    check_counters();
  endtask

  // dispatch to SFD on idle LANs, and behind a build or a copy
  task automatic test_latency();
    longint acc;
    real    t;
    real    offered;
    real    worst;
    load_templates(4, 20, 300);
    load_template(4, goose_sized(4, 512));
    load_template(5, goose_sized(5, 512));
    bring_up();
    check_latency = 1'b1;
    lat_max       = 0.0;
    lat_min       = 1.0e9;
    for (int i = 0; i < 40; i++) begin
      do_dispatch(dispatch_of(i % 4, 2'b11), -1, acc, t);
      wait_quiet(300.0 + real'($urandom_range(100)));
    end
    check_latency = 1'b0;
    $display("MEASURE tx_dispatch_to_sfd_ns %0.3f ns (target %0.1f)", lat_max, IDLE_LAT_MAX_NS);
    $display("idle dispatch to SFD: %0.3f to %0.3f ns", lat_min, lat_max);
    check(lat_max <= IDLE_LAT_MAX_NS, "idle latency over the specification");

    // a dispatch offered behind a maximum build on the other LAN
    worst = 0.0;
    for (int i = 0; i < 6; i++) begin
      longint acc_y;
      real    t_y;
      do_dispatch(dispatch_of(4, 2'b01), -1, acc, t);
      repeat (i) @(posedge clk);
      do_dispatch(dispatch_of(0, 2'b10), -1, acc_y, t_y);
      offered = last_offer_time;
      wait_quiet(500.0);
      foreach (express_recs[k]) begin
        if (express_recs[k].lan == 1 && express_recs[k].acc_time == t_y) begin
          if (express_recs[k].sfd_time - offered > worst)
            worst = express_recs[k].sfd_time - offered;
        end
      end
    end
    // behind a template copy
    for (int k = 0; k < 4; k++) begin
      longint        acc_y;
      real           t_y;
      logic   [31:0] status;
      do cfg_read(R_TPL_STATUS, status); while (status[0]);
      cfg_write(R_TPL_COMMIT, 32'd5);
      repeat (k) @(posedge clk);
      do_dispatch(dispatch_of(1, 2'b10), -1, acc_y, t_y);
      offered = last_offer_time;
      wait_quiet(500.0);
      foreach (express_recs[j]) begin
        if (express_recs[j].lan == 1 && express_recs[j].acc_time == t_y) begin
          if (express_recs[j].sfd_time - offered > worst)
            worst = express_recs[j].sfd_time - offered;
        end
      end
    end
    $display("MEASURE tx_dispatch_worst_to_sfd_ns %0.3f ns (target %0.1f)", worst, WORST_WAIT_NS);
    check(worst > 0.0 && worst <= WORST_WAIT_NS, $sformatf("worst dispatch to SFD %0.3f ns", worst
          ));
    expect_drained("latency");
  endtask

  // a cancel at every cycle offset across a build, with host traffic
  task automatic test_cancel();
    longint acc;
    real    t;
    load_template(0, goose_sized(0, 512));
    load_template(1, goose_sized(1, 200));
    load_template(2, goose_sized(2, 120));
    bring_up();
    for (int k = 0; k < 150; k++) begin
      dispatch_t d_old;
      dispatch_t d_new;
      int        pub;
      pub   = k % 3;
      d_old = dispatch_of(pub, 2'b11);
      d_new = dispatch_of(pub, 2'b11);
      fork
        if (k % 2 == 0) random_host(2'b11, 100, 60, 300);
        begin
          repeat ($urandom_range(40)) @(posedge clk);
          do_dispatch(d_old, k, acc, t);
          do_dispatch(d_new, -1, acc, t);
        end
      join
      wait_quiet(400.0);
    end
    // a frame cancelled while queued behind host frames, cancels during the gap
    for (int k = 0; k < 60; k++) begin
      fork
        begin
          random_host(2'b11, 100, 200, 400);
          random_host(2'b11, 100, 60, 200);
        end
        begin
          repeat (200 + $urandom_range(600)) @(posedge clk);
          do_dispatch(dispatch_of(k % 3, 2'b11), 40 + int'($urandom_range(400)), acc, t);
        end
      join
      wait_quiet(400.0);
    end
    expect_drained("cancel");
    check_counters();
    begin
      logic [31:0] cancels;
      cfg_read(R_CANCELS, cancels);
      check(cancels > 32'd20 && cancels <= 32'd210, $sformatf("CANCELS reads %0d", cancels));
    end
  endtask

  // publication copies due in the gap of back-to-back host frames
  task automatic test_gap();
    longint acc;
    real    t;
    real    worst;
    load_templates(6, 100, 300);
    bring_up();
    fork
      begin
        for (int i = 0; i < 110; i++) random_host(2'b11, 100, 60, 600);
      end
      begin
        // one publication frame at a time, so each waits for one host frame at most
        for (int i = 0; i < 40; i++) begin
          repeat (3000 + $urandom_range(5000)) @(posedge clk);
          do_dispatch(dispatch_of(i % 6, 2'b11), -1, acc, t);
        end
      end
    join
    wait_quiet(3000.0);
    // a publication frame queued around the choice of the next host frame, so
    // that it is chosen while its first words are being written
    for (int k = 0; k < 36; k++) begin
      real offset;
      offset = -40.0 + real'(k) * 1.5;
      fork
        begin
          random_host(2'b11, 100, 200, 300);
          random_host(2'b11, 100, 60, 80);
        end
        begin
          real fall;
          wait (tx_en_a === 1'b1);
          wait (tx_en_a === 1'b0);
          fall = $realtime;
          while ($realtime < fall + 12.0 * TX_PERIOD_NS + offset) @(posedge clk);
          do_dispatch(dispatch_of(k % 6, 2'b11), -1, acc, t);
        end
      join
      wait_quiet(300.0);
    end
    expect_drained("gap");
    // wait beyond the frame then on the wire and the gap
    worst = 0.0;
    foreach (express_recs[k]) begin
      int  lan;
      real ta;
      real bound;
      lan   = express_recs[k].lan;
      ta    = express_recs[k].acc_time;
      bound = ta;
      for (int j = 0; j < burst_rise[lan].size(); j++) begin
        if (j < burst_fall[lan].size() && burst_rise[lan][j] <= ta &&
            burst_fall[lan][j] + 12.0 * TX_PERIOD_NS > ta) begin
          if (burst_fall[lan][j] + 12.0 * TX_PERIOD_NS > bound)
            bound = burst_fall[lan][j] + 12.0 * TX_PERIOD_NS;
        end
      end
      if (express_recs[k].sfd_time - bound > worst) worst = express_recs[k].sfd_time - bound;
    end
    $display("MEASURE tx_express_wait_beyond_gap_ns %0.3f ns (target %0.1f)", worst,
             IDLE_LAT_MAX_NS);
    check(worst <= IDLE_LAT_MAX_NS, $sformatf("express frame waited %0.3f ns beyond the gap", worst
          ));
    check_counters();
  endtask

  // maximum templates back to back, the FIFO must never run dry
  task automatic test_maxtpl();
    longint acc;
    real    t;
    for (int pub = 0; pub < 6; pub++) load_template(pub, goose_sized(pub, 512));
    bring_up();
    dry_check = 1'b1;
    fork
      begin
        for (int i = 0; i < 48; i++) do_dispatch(dispatch_of(i % 6, 2'b11), -1, acc, t);
      end
      begin
        for (int i = 0; i < 20; i++) random_host(2'b11, 100, 1000, 1518);
      end
    join
    wait_quiet(3000.0);
    dry_check = 1'b0;
    expect_drained("maxtpl");
    check_counters();
  endtask

  // LAN disabled and link-enable cleared under traffic
  task automatic test_landown();
    longint        acc;
    real           t;
    logic   [31:0] status;
    load_templates(6, 60, 400);
    bring_up();
    cfg_write(R_IRQ_ENABLE, 32'h3FF);
    for (int round = 0; round < 4; round++) begin
      int lan;
      lan = round % 2;
      fork
        begin
          for (int i = 0; i < 14; i++) begin
            random_host(2'b11, 90, 60, 900);
            repeat ($urandom_range(200)) @(posedge clk);
          end
        end
        begin
          for (int i = 0; i < 14; i++) begin
            do_dispatch(dispatch_of(i % 6, 2'b11), -1, acc, t);
            repeat ($urandom_range(600)) @(posedge clk);
          end
        end
        begin
          repeat (2000 + $urandom_range(3000)) @(posedge clk);
          // down: the frame on the wire may be cut, queued frames are flushed
          unsure[lan] = 1'b1;
          cut_ok[lan] = 1'b1;
          mark_optional(lan);
          if (round < 2) cfg_write(R_LAN_CTRL, (lan == 0) ? 32'h0000_0302 : 32'h0000_0301);
          else cfg_write(R_LAN_CTRL, (lan == 0) ? 32'h0000_0203 : 32'h0000_0103);
          tb_up[lan]          = 1'b0;
          no_start_after[lan] = $realtime + 30.0;
          repeat (20) @(posedge clk);
          unsure[lan] = 1'b0;
          mark_optional(lan);
          cfg_read(R_LAN_STATUS, status);
          check(status[lan] == 1'b0, "LAN still up after its enable was cleared");
          cfg_read(R_IRQ_STATUS, status);
          check(status[4+lan] == 1'b1, "DOWN bit not set");
          check(irq === 1'b1, "interrupt not raised for DOWN");
          cfg_write(R_IRQ_STATUS, 32'(1 << (4 + lan)));
          repeat (3000 + $urandom_range(2000)) @(posedge clk);
          no_start_after[lan] = 1.0e12;
          unsure[lan]         = 1'b1;
          cfg_write(R_LAN_CTRL, 32'h0000_0303);
          wait_up(2'b11);
          tb_up[lan] = 1'b1;
          repeat (4) @(posedge clk);
          unsure[lan] = 1'b0;
          cut_ok[lan] = 1'b0;
        end
      join
      wait_quiet(3000.0);
      expect_drained("landown");
    end
  endtask

  // the transmit clock of one LAN stops, the other keeps sending
  task automatic test_clkstop();
    longint        acc;
    real           t;
    real           t_stop;
    int            sfd_before;
    logic   [31:0] status;
    load_templates(6, 60, 300);
    bring_up();
    for (int round = 0; round < 2; round++) begin
      int lan;
      lan = 1 - round;
      fork
        begin
          for (int i = 0; i < 40; i++) random_host(2'b11, 100, 200, 1200);
        end
        begin
          for (int i = 0; i < 30; i++) begin
            do_dispatch(dispatch_of(i % 6, 2'b11), -1, acc, t);
            repeat ($urandom_range(300)) @(posedge clk);
          end
        end
        begin
          repeat (3000 + $urandom_range(2000)) @(posedge clk);
          unsure[lan] = 1'b1;
          cut_ok[lan] = 1'b1;
          mark_optional(lan);
          t_stop       = $realtime;
          tx_stop[lan] = 1'b1;
          tb_up[lan]   = 1'b0;
          repeat (1100) @(posedge clk);
          unsure[lan] = 1'b0;
          mark_optional(lan);
          cfg_read(R_LAN_STATUS, status);
          check(status[lan] == 1'b0 && status[8+lan] == 1'b0, $sformatf(
                "LAN %s not down with its clock stopped, status %08x", LAN_NAME[lan], status));
          check(status[1-lan] == 1'b1, "the other LAN went down");
          sfd_before = sfd_count[1-lan];
          repeat (12000) @(posedge clk);
          check(sfd_count[1-lan] > sfd_before + 1, $sformatf(
                "LAN %s stalled while LAN %s had no clock", LAN_NAME[1-lan], LAN_NAME[lan]));
          unsure[lan]  = 1'b1;
          tx_stop[lan] = 1'b0;
          wait_up(2'b11);
          tb_up[lan] = 1'b1;
          repeat (4) @(posedge clk);
          unsure[lan] = 1'b0;
          repeat (200) @(posedge clk);
          cut_ok[lan] = 1'b0;
        end
      join
      wait_quiet(3000.0);
      expect_drained("clkstop");
    end
  endtask

  // template commits while the same publication is being built
  task automatic test_commit();
    longint           acc;
    real              t;
    template_t        v     [2];
    logic      [31:0] rdata;
    bit               err;
    v[0] = goose_sized(3, 300);
    v[1] = goose_sized(3, 300);
    for (int i = 0; i < v[1].bytes.size(); i++) begin
      if (i > 40 && i != v[1].off_st && i < 280) v[1].bytes[i] = 8'($urandom);
    end
    load_templates(3, 100, 300);
    load_template(3, v[0]);
    bring_up();
    fork
      begin
        for (int i = 0; i < 120; i++) begin
          do_dispatch(dispatch_of((i % 4 == 0) ? int'($urandom_range(2)) : 3, 2'b11), -1, acc, t);
          repeat ($urandom_range(60)) @(posedge clk);
        end
      end
      begin
        for (int i = 0; i < 16; i++) begin
          repeat ($urandom_range(1500)) @(posedge clk);
          load_template(3, v[(i+1)%2]);
        end
      end
      begin
        for (int i = 0; i < 20; i++) random_host(2'b11, 80, 60, 600);
      end
    join
    // accesses while a commit waits or copies are refused
    cfg_write(R_TPL_COMMIT, 32'd7);
    cfg_access(1'b1, R_STAGE, 32'h1234_5678, rdata, err);
    check(err, "staging write during a copy was accepted");
    cfg_access(1'b1, R_TPL_COMMIT, 32'd8, rdata, err);
    check(err, "commit during a copy was accepted");
    do cfg_read(R_TPL_STATUS, rdata); while (rdata[0]);
    check(rdata[13:8] == 6'd7, "TPL_STATUS slot");
    cfg_read(R_IRQ_STATUS, rdata);
    check(rdata[7], "COMMIT_DONE not set");
    cfg_access(1'b1, R_TPL_STATUS, 32'd0, rdata, err);
    check(err, "write of TPL_STATUS accepted");
    cfg_access(1'b0, 16'h0300, 32'd0, rdata, err);
    check(err && rdata == 0, "read of an unimplemented address accepted");
    wait_quiet(3000.0);
    expect_drained("commit");
    check_counters();
  endtask

  // host frame errors and backpressure
  task automatic test_hosterr();
    longint        acc;
    real           t;
    logic   [31:0] rdata;
    int            low_cycles;
    load_templates(2, 100, 200);
    bring_up();
    cfg_write(R_IRQ_ENABLE, 32'h040);
    // sizes at and across the limits
    do_host(host_payload(next_uid, 14, 0), 2'b11, 1'b0, 1'b0, 0, 100);
    do_host(host_payload(next_uid, 13, 0), 2'b11, 1'b0, 1'b0, 0, 100);
    do_host(host_payload(next_uid, 1, 0), 2'b11, 1'b0, 1'b0, 0, 60);
    do_host(host_payload(next_uid, 1518, 0), 2'b11, 1'b0, 1'b0, 0, 100);
    do_host(host_payload(next_uid, 1519, 0), 2'b11, 1'b0, 1'b0, 0, 100);
    do_host(host_payload(next_uid, 1520, 0), 2'b11, 1'b0, 1'b0, 0, 70);
    do_host(host_payload(next_uid, 1521, 0), 2'b11, 1'b0, 1'b0, 0, 100);
    do_host(host_payload(next_uid, 3000, 0), 2'b01, 1'b0, 1'b0, 0, 90);
    do_host(host_payload(next_uid, 60, 0), 2'b11, 1'b0, 1'b0, 0, 100, HOST_BAD_KEEP);
    do_host(host_payload(next_uid, 59, 1), 2'b11, 1'b0, 1'b0, 0, 100);
    do_host(host_payload(next_uid, 54, 0), 2'b11, 1'b1, 1'b0, 0, 100);
    do_host(host_payload(next_uid, 100, 0), 2'b00, 1'b0, 1'b0, 0, 100);
    cfg_read(R_IRQ_STATUS, rdata);
    check(rdata[6], "HOST_DROP not set");
    check(irq === 1'b1, "interrupt not raised for HOST_DROP");
    // backpressure: a burst of large frames fills the normal buffers
    low_cycles = 0;
    fork
      begin
        for (int i = 0; i < 30; i++) random_host(2'($urandom_range(2) + 1), 100, 900, 1518);
      end
      begin
        repeat (40000) begin
          @(posedge clk);
          if (axis_tvalid === 1'b1 && axis_tready === 1'b0) low_cycles++;
        end
      end
      begin
        for (int i = 0; i < 10; i++) begin
          do_dispatch(dispatch_of(i % 2, 2'b11), -1, acc, t);
          repeat ($urandom_range(2000)) @(posedge clk);
        end
      end
    join
    check(low_cycles > 1000, $sformatf("no backpressure seen (%0d cycles)", low_cycles));
    // frames with random tvalid and sizes
    for (int i = 0; i < 40; i++) random_host(2'($urandom_range(3)), 40, 14, 1600);
    wait_quiet(3000.0);
    expect_drained("hosterr");
    check_counters();
  endtask

  // transmit resets of each LAN and a core reset, mid-frame
  task automatic test_txreset();
    longint        acc;
    real           t;
    logic   [31:0] rdata;
    bit            err;
    load_templates(6, 60, 400);
    bring_up();
    for (int round = 0; round < 6; round++) begin
      int  lan;
      int  len;
      real t_release;
      lan = round % 2;
      // queue a backlog, then reset that LAN while its frames leave
      fork
        begin
          for (int i = 0; i < 8; i++) random_host(2'b11, 100, 300, 1500);
        end
        begin
          for (int i = 0; i < 6; i++) begin
            do_dispatch(dispatch_of(i % 6, 2'b11), -1, acc, t);
            repeat ($urandom_range(400)) @(posedge clk);
          end
        end
      join
      if (lan == 0) wait (tx_en_a === 1'b1);
      else wait (tx_en_b === 1'b1);
      repeat ($urandom_range(300)) @(posedge clk);
      unsure[lan] = 1'b1;
      cut_ok[lan] = 1'b1;
      mark_optional(lan);
      len = (round < 2) ? 1 : int'($urandom_range(20)) + 1;
      if (lan == 0) begin
        @(posedge txclk_a);
        tx_rst_n_a <= 1'b0;
        @(posedge txclk_a);
        @(posedge txclk_a);
        check(tx_en_a === 1'b0, "LAN A: TX_EN still high in its transmit reset");
        repeat (len - 1) @(posedge txclk_a);
        tx_rst_n_a <= 1'b1;
      end else begin
        @(posedge txclk_b);
        tx_rst_n_b <= 1'b0;
        @(posedge txclk_b);
        @(posedge txclk_b);
        check(tx_en_b === 1'b0, "LAN B: TX_EN still high in its transmit reset");
        repeat (len - 1) @(posedge txclk_b);
        tx_rst_n_b <= 1'b1;
      end
      tb_up[lan] = 1'b0;
      t_release  = $realtime;
      // transfers in the first core cycle after the reset, and the LAN's return
      fork
        do_host(host_payload(next_uid, 80, 0), 2'b11, 1'b0, 1'b0, 0, 100);
        do_dispatch(dispatch_of(0, 2'b11), -1, acc, t);
        begin
          wait_up(2'b11);
          $display("LAN %s up %0.1f ns after its transmit reset", LAN_NAME[lan],
                   $realtime - t_release);
          check($realtime - t_release < 60.0, "LAN not back up 60 ns after its transmit reset");
        end
      join
      begin
        logic [31:0] status;
        cfg_read(R_IRQ_STATUS, status);
        check(status[4+lan], $sformatf("LAN %s: DOWN not set by its transmit reset", LAN_NAME[lan]
              ));
        cfg_write(R_IRQ_STATUS, 32'(1 << (4 + lan)));
      end
      tb_up[lan] = 1'b1;
      repeat (4) @(posedge clk);
      unsure[lan] = 1'b0;
      for (int i = 0; i < 4; i++) random_host(2'b11, 100, 60, 300);
      repeat (300) @(posedge clk);
      cut_ok[lan] = 1'b0;
      wait_quiet(3000.0);
      expect_drained("txreset");
    end

    // core reset mid-frame
    fork
      begin
        for (int i = 0; i < 4; i++) random_host(2'b11, 100, 1000, 1500);
      end
      begin
        wait (tx_en_a === 1'b1 && tx_en_b === 1'b1);
        repeat (100) @(posedge clk);
        cut_ok = '{1'b1, 1'b1};
        unsure = 2'b11;
        mark_optional(0);
        mark_optional(1);
        tb_up = 2'b00;
        fork
          begin
            rst_n <= 1'b0;
            repeat ($urandom_range(8) + 1) @(posedge clk);
            rst_n <= 1'b1;
          end
          begin
            // both transmitters end the burst one cycle after they see the flush
            #(4.0 * TX_PERIOD_NS);
            check(tx_en_a === 1'b0 && tx_en_b === 1'b0,
                  "TX_EN high four transmit cycles after the core reset");
          end
        join
        unsure = 2'b00;
      end
    join
    wait_quiet(2000.0);
    mark_optional(0);
    mark_optional(1);
    // first cycle after a reset: a register read, a dispatch and a host beat
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    cfg_req     <= '{valid: 1'b1, write: 1'b0, addr: R_LAN_CTRL, wdata: '0};
    disp_valid  <= 1'b1;
    disp        <= dispatch_of(1, 2'b11);
    axis_tvalid <= 1'b1;
    axis_tdata  <= 32'h1234_5678;
    axis_tkeep  <= 4'hF;
    axis_tlast  <= 1'b0;
    axis_tuser  <= 12'h003;
    rst_n       <= 1'b1;
    @(posedge clk);
    check(disp_ready === 1'b0 && axis_tready === 1'b0, "ready high in the first cycle after reset");
    exp_disp_drops    = 1;
    exp_dispatches    = 0;
    exp_host_frames   = 0;
    exp_host_errors   = 0;
    exp_host_discards = 1;
    seq_of_uid.delete();
    uid_of_seq.delete();
    fork
      begin
        do @(posedge clk); while (cfg_rsp.ack !== 1'b1);
        check(cfg_rsp.rdata == 32'd0 && !cfg_rsp.err, "LAN_CTRL after reset");
        cfg_req <= '0;
      end
      begin
        do @(posedge clk); while (disp_ready !== 1'b1);
        disp_valid <= 1'b0;
      end
      begin
        do @(posedge clk); while (axis_tready !== 1'b1);
        axis_tdata <= 32'h0000_9abc;
        axis_tkeep <= 4'h3;
        axis_tlast <= 1'b1;
        do @(posedge clk); while (axis_tready !== 1'b1);
        axis_tvalid <= 1'b0;
      end
    join
    repeat (10) @(posedge clk);
    sfd_count  = '{0, 0};
    frag_count = '{0, 0};
    cut_ok     = '{1'b0, 1'b0};
    check_counters();
    bring_up();
    for (int i = 0; i < 10; i++) random_host(2'b11, 80, 14, 600);
    wait_quiet(3000.0);
    expect_drained("core reset");
    expect_reg(R_TX_FRAMES_A, 32'(sfd_count[0]), "TX_FRAMES_A");
    expect_reg(R_TX_FRAMES_B, 32'(sfd_count[1]), "TX_FRAMES_B");
  endtask

  // ---------------------------------------------------------------------------
  // Events of a transmit reset
  // ---------------------------------------------------------------------------

  task automatic tx_edge(input int lan);
    if (lan == 0) @(posedge txclk_a);
    else @(posedge txclk_b);
  endtask

  function automatic logic tx_en_of(input int lan);
    return (lan == 0) ? tx_en_a : tx_en_b;
  endfunction

  task automatic set_tx_rst_n(input int lan, input logic value);
    if (lan == 0) tx_rst_n_a <= value;
    else tx_rst_n_b <= value;
  endtask

  // The reset is first sampled low by the edge that comes launch_n cycles
  // after the edge that launched the first preamble byte of the LAN's
  // frames-th burst, so launch_n bytes of it have left, and it stays low for
  // low_n transmit cycles.
  task automatic reset_in_burst(input int lan, input int frames, input int launch_n,
                                input int low_n);
    int   rises;
    logic en_prev;
    rises   = 0;
    en_prev = 1'b0;
    while (rises < frames) begin
      tx_edge(lan);
      if (tx_en_of(lan) === 1'b1 && en_prev !== 1'b1) rises++;
      en_prev = tx_en_of(lan);
    end
    repeat (launch_n - 2) tx_edge(lan);
    set_tx_rst_n(lan, 1'b0);
    repeat (low_n) tx_edge(lan);
    set_tx_rst_n(lan, 1'b1);
  endtask

  // The core clock stops while the first frame is on both wires, long enough
  // for both transmit FIFOs to run dry.
  task automatic stall_core(input real stop_ns);
    fork
      wait (tx_en_a === 1'b1);
      wait (tx_en_b === 1'b1);
    join
    #(60.0 * TX_PERIOD_NS);
    core_stop = 1'b1;
    #(stop_ns);
    core_stop = 1'b0;
  endtask

  // Host frames with stamp requests on both LANs, the last of each round cut
  // by a transmit reset of one to three cycles 8 to 200 bytes after its first
  // preamble byte, on each LAN at its own point. Every fourth round first
  // runs a frame dry. TX_FRAMES, UNDERRUNS and the stamps are expected from
  // the SFDs and TX_ER bursts seen at the pins, one count and one stamp per
  // SFD and one UNDERRUNS count per burst with TX_ER.
  task automatic test_reset_events();
    bit [7:0] tags     [$];
    int       sfd_base [2];
    int       er_base  [2];
    int       frag_base[2];
    int       launch_n [2];
    int       low_n    [2];
    int       frames;
    bit       stall;
    bring_up();
    cut_ok = '{1'b1, 1'b1};
    for (int round = 0; round < 20; round++) begin
      stall  = (round % 4 == 3);
      frames = stall ? 2 : int'($urandom_range(1)) + 1;
      tags   = {};
      for (int lan = 0; lan < 2; lan++) begin
        sfd_base[lan]  = sfd_count[lan];
        er_base[lan]   = er_count[lan];
        frag_base[lan] = frag_count[lan];
        sfd_times[lan] = {};
        launch_n[lan]  = (round % 5 == 0) ? 8 : int'($urandom_range(200, 8));
        low_n[lan]     = int'($urandom_range(3, 1));
      end
      $display(
          "round %0d: %0d frames%s, reset after %0d bytes for %0d cycles on A, %0d for %0d on B",
          round, frames, stall ? " (first runs dry)" : "", launch_n[0], low_n[0], launch_n[1],
          low_n[1]);
      fork
        begin
          for (int i = 0; i < frames; i++) begin
            int len;
            len = (stall && i == 0) ? 1200 : int'($urandom_range(600, 220));
            tags.push_back(8'(4 * round + i));
            do_host(host_payload(next_uid, len, 0), 2'b11, 1'b0, 1'b1, tags[i], 100);
          end
        end
        reset_in_burst(0, frames, launch_n[0], low_n[0]);
        reset_in_burst(1, frames, launch_n[1], low_n[1]);
        begin
          if (stall) stall_core(1500.0);
        end
      join
      wait_up(2'b11);
      wait_quiet(2000.0);

      for (int lan = 0; lan < 2; lan++) begin
        // stimulus: every frame launched its SFD, the first ran dry in a stall
        // round and the last was cut
        check(sfd_count[lan] - sfd_base[lan] == frames, $sformatf(
              "stimulus: LAN %s launched %0d SFDs of %0d frames",
              LAN_NAME[lan],
              sfd_count[lan] - sfd_base[lan],
              frames
              ));
        check(er_count[lan] - er_base[lan] == int'(stall), $sformatf(
              "stimulus: LAN %s sent %0d bursts with TX_ER",
              LAN_NAME[lan],
              er_count[lan] - er_base[lan]
              ));
        check(expq[lan][0].size() == 1 + int'(stall), $sformatf(
              "LAN %s: %0d frames not received whole", LAN_NAME[lan], expq[lan][0].size()));
        expq[lan][0] = {};

        // one stamp per SFD at the pins, with the tag of the frame sent
        stamp_q[lan] = {};
        foreach (sfd_times[lan][i]) begin
          stamp_exp_t s = new();
          s.tag      = tags[i];
          s.sfd_time = sfd_times[lan][i];
          stamp_q[lan].push_back(s);
        end
        read_stamps(lan);
      end

      // counts of the round, cleared for the next one
      for (int lan = 0; lan < 2; lan++) begin
        expect_reg(R_TX_FRAMES_A + 16'(4 * lan), 32'(sfd_count[lan] - sfd_base[lan]), $sformatf(
                   "round %0d: TX_FRAMES_%s", round, LAN_NAME[lan]));
        expect_reg(R_UNDERRUNS_A + 16'(4 * lan), 32'(er_count[lan] - er_base[lan]), $sformatf(
                   "round %0d: UNDERRUNS_%s", round, LAN_NAME[lan]));
        expect_reg(R_FRAGMENTS_A + 16'(4 * lan), 32'(frag_count[lan] - frag_base[lan]), $sformatf(
                   "round %0d: FRAGMENTS_%s", round, LAN_NAME[lan]));
        cfg_write(R_TX_FRAMES_A + 16'(4 * lan), 32'd0);
        cfg_write(R_UNDERRUNS_A + 16'(4 * lan), 32'd0);
        cfg_write(R_FRAGMENTS_A + 16'(4 * lan), 32'd0);
      end
    end
    cut_ok = '{1'b0, 1'b0};
  endtask

  // egress stamps against the exact SFD launch time
  task automatic test_stamp();
    longint        acc;
    real           t;
    logic   [31:0] rdata;
    load_templates(4, 100, 300);
    for (int lan = 0; lan < 2; lan++) begin
      phy_delay[lan] = int'($urandom_range(400));
    end
    cfg_write(R_PHY_DELAY_A, 32'(phy_delay[0]));
    cfg_write(R_PHY_DELAY_B, 32'(phy_delay[1]));
    bring_up();
    stamp_err_max  = 0.0;
    stamps_checked = 0;
    for (int round = 0; round < 12; round++) begin
      for (int i = 0; i < 8; i++) begin
        int len;
        len = int'($urandom_range(1400)) + 14;
        do_host(host_payload(next_uid, len, 0), 2'b11, ($urandom_range(3) == 0), 1'b1, 8'($urandom),
                70 + int'($urandom_range(30)));
        if (i % 3 == 0) do_dispatch(dispatch_of(i % 4, 2'b11), -1, acc, t);
      end
      wait_quiet(2000.0);
      read_stamps(0);
      read_stamps(1);
      check_last_stamp(0);
      check_last_stamp(1);
    end
    // a full stamp FIFO loses the next stamp and says so
    for (int i = 0; i < 17; i++) begin
      do_host(host_payload(next_uid, 64, 0), 2'b01, 1'b0, 1'b1, 8'(i), 100);
    end
    wait_quiet(2000.0);
    cfg_read(R_IRQ_STATUS, rdata);
    check(rdata[8] && rdata[0] && !rdata[1], $sformatf("IRQ_STATUS %03x after a lost stamp", rdata
          ));
    void'(stamp_q[0].pop_back());
    read_stamps_lost();
    read_stamps(1);
    // SFDs a few nanoseconds either side of a second boundary, so that the
    // stamp borrows from the seconds (no PHY delay) and carries into them (a
    // small PHY delay just before the boundary)
    for (int i = 0; i < 24; i++) begin
      real delta;
      real boundary;
      int  phy;
      phy       = (i % 2 == 0) ? 0 : 8;
      phy_delay = '{phy, phy};
      cfg_write(R_PHY_DELAY_A, 32'(phy));
      cfg_write(R_PHY_DELAY_B, 32'(phy));
      wait_quiet(500.0);
      if (i % 2 == 0) delta = real'(int'($urandom_range(500)) - 400) / 100.0;
      else delta = -real'(int'($urandom_range(900)) + 100) / 100.0;
      boundary    = 1.0e9 * real'(longint'(($realtime + 1.0e3) / 1.0e9) + 2);
      ptp_base_ns = boundary - ($realtime + 3.0 * CORE_PERIOD_NS + 82.0 + delta);
      do_dispatch(dispatch_of(i % 4, 2'b11), -1, acc, t);
      wait_quiet(500.0);
      check_last_stamp(0);
      check_last_stamp(1);
    end
    $display("MEASURE tx_egress_stamp_err_ns %0.3f ns (target %0.1f)", stamp_err_max,
             STAMP_LIMIT_NS);
    check(stamps_checked > 100, $sformatf("only %0d stamps checked", stamps_checked));
    expect_drained("stamp");
    check_counters();
  endtask

  // the first stamp after a loss carries LOST
  task automatic read_stamps_lost();
    logic       [31:0] tag_word;
    stamp_exp_t        s;
    cfg_read(R_TS_A, tag_word);
    s = stamp_q[0].pop_front();
    check(tag_word[31] && tag_word[30] && tag_word[7:0] == s.tag, $sformatf(
          "TS_A_TAG %08x, expected VALID, LOST and tag %02x", tag_word, s.tag));
    cfg_read(R_TS_A, tag_word);
    s = stamp_q[0].pop_front();
    check(tag_word[31] && !tag_word[30] && tag_word[7:0] == s.tag, $sformatf(
          "TS_A_TAG %08x, expected VALID and tag %02x", tag_word, s.tag));
    read_stamps(0);
  endtask

  // register access rules, reset values, counters and interrupt bits
  task automatic test_regs();
    logic [31:0] rdata;
    logic [31:0] words    [128];
    bit          err;
    logic [15:0] ro_regs  [ 10];
    logic [15:0] bad_addrs[ 14];
    // reset values
    expect_reg(R_LAN_CTRL, 32'h0, "LAN_CTRL");
    cfg_read(R_LAN_STATUS, rdata);
    check(rdata == 32'h0000_0300, $sformatf("LAN_STATUS %08x after reset", rdata));
    expect_reg(R_PHY_DELAY_A, 32'h0, "PHY_DELAY_A");
    expect_reg(R_PHY_DELAY_B, 32'h0, "PHY_DELAY_B");
    expect_reg(R_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_reg(R_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    expect_reg(R_TPL_STATUS, 32'h0, "TPL_STATUS");
    expect_reg(R_TPL_COMMIT, 32'h0, "TPL_COMMIT");
    for (int i = 0; i < 12; i++) expect_reg(16'h0040 + 16'(4 * i), 32'h0, "counter");
    for (int i = 0; i < 8; i++) expect_reg(R_TS_A + 16'(4 * i), 32'h0, "egress stamp");
    for (int i = 0; i < 3; i++) begin
      expect_reg(R_LAST_A + 16'(4 * i), 32'h0, "last stamp A");
      expect_reg(R_LAST_A + 16'h10 + 16'(4 * i), 32'h0, "last stamp B");
    end
    check(irq === 1'b0, "interrupt high after reset");

    // fields of the read-write registers
    cfg_write(R_LAN_CTRL, 32'hFFFF_FFFF);
    expect_reg(R_LAN_CTRL, 32'h0000_0303, "LAN_CTRL fields");
    cfg_write(R_LAN_CTRL, 32'h0);
    cfg_write(R_PHY_DELAY_A, 32'hFFFF_ABCD);
    expect_reg(R_PHY_DELAY_A, 32'h0000_ABCD, "PHY_DELAY_A fields");
    cfg_write(R_PHY_DELAY_B, 32'h1234_0042);
    expect_reg(R_PHY_DELAY_B, 32'h0000_0042, "PHY_DELAY_B fields");
    cfg_write(R_PHY_DELAY_A, 32'h0);
    cfg_write(R_PHY_DELAY_B, 32'h0);
    cfg_write(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(R_IRQ_ENABLE, 32'h0000_03FF, "IRQ_ENABLE fields");
    cfg_write(R_IRQ_ENABLE, 32'h0);

    // read-only registers refuse writes
    ro_regs = '{
        R_LAN_STATUS,
        R_TPL_STATUS,
        R_TS_A,
        R_TS_A + 16'h4,
        R_TS_A + 16'h18,
        R_TS_A + 16'h1C,
        R_LAST_A,
        R_LAST_A + 16'h8,
        R_LAST_A + 16'h10,
        R_LAST_A + 16'h18
    };
    foreach (ro_regs[i]) begin
      cfg_access(1'b1, ro_regs[i], 32'hFFFF_FFFF, rdata, err);
      check(err, $sformatf("write of read-only %04x accepted", ro_regs[i]));
    end
    expect_reg(R_TPL_STATUS, 32'h0, "TPL_STATUS after a write");

    // unimplemented addresses
    bad_addrs = '{
        16'h0018,
        16'h001C,
        16'h0028,
        16'h0070,
        16'h007C,
        16'h00AC,
        16'h00BC,
        16'h00C0,
        16'h0100,
        16'h0FFC,
        16'h1200,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    foreach (bad_addrs[i]) begin
      cfg_access(1'b0, bad_addrs[i], 32'h0, rdata, err);
      check(err && rdata == 32'h0, $sformatf(
            "read of %04x: err %0d data %08x", bad_addrs[i], err, rdata));
      cfg_access(1'b1, bad_addrs[i], 32'h5555_5555, rdata, err);
      check(err, $sformatf("write of %04x accepted", bad_addrs[i]));
    end
    // address bits [1:0] are ignored
    cfg_write(R_PHY_DELAY_A | 16'h3, 32'h0000_0077);
    expect_reg(R_PHY_DELAY_A | 16'h2, 32'h0000_0077, "PHY_DELAY_A through an unaligned address");
    cfg_write(R_PHY_DELAY_A, 32'h0);

    // staging buffer
    foreach (words[i]) begin
      words[i] = $urandom;
      cfg_write(R_STAGE + 16'(4 * i), words[i]);
    end
    foreach (words[i]) expect_reg(R_STAGE + 16'(4 * i), words[i], "TPL_STAGE");

    // counters count and clear on a write
    load_templates(2, 100, 200);
    bring_up();
    for (int i = 0; i < 3; i++) do_host(host_payload(next_uid, 100, 0), 2'b11, 1'b0, 1'b0, 0, 100);
    wait_quiet(1000.0);
    expect_reg(R_HOST_FRAMES, 32'd3, "HOST_FRAMES");
    expect_reg(R_TX_FRAMES_A, 32'd3, "TX_FRAMES_A");
    cfg_write(R_HOST_FRAMES, 32'h1234_5678);
    expect_reg(R_HOST_FRAMES, 32'd0, "HOST_FRAMES after its clearing write");
    expect_reg(R_TX_FRAMES_A, 32'd3, "TX_FRAMES_A after another counter was cleared");
    cfg_write(R_TX_FRAMES_A, 32'd0);
    cfg_write(R_TX_FRAMES_B, 32'd0);
    sfd_count       = '{0, 0};
    exp_host_frames = 0;

    // sticky and level interrupt bits
    cfg_write(R_IRQ_STATUS, 32'h0000_03FF);
    expect_reg(R_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing every bit");
    do_host(host_payload(next_uid, 100, 0), 2'b00, 1'b0, 1'b0, 0, 100);
    repeat (4) @(posedge clk);
    cfg_read(R_IRQ_STATUS, rdata);
    check(rdata == 32'h0000_0040, $sformatf("IRQ_STATUS %08x after a host discard", rdata));
    check(irq === 1'b0, "interrupt high while disabled");
    cfg_write(R_IRQ_ENABLE, 32'h0000_0040);
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "interrupt low while enabled and set");
    cfg_write(R_IRQ_STATUS, 32'hFFFF_FFBF);
    expect_reg(R_IRQ_STATUS, 32'h0000_0040, "IRQ_STATUS after a write of zero to its bit");
    cfg_write(R_IRQ_STATUS, 32'h0000_0040);
    expect_reg(R_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing");
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "interrupt high after clearing");
    do_host(host_payload(next_uid, 100, 0), 2'b10, 1'b0, 1'b1, 8'h5A, 100);
    wait_quiet(1000.0);
    cfg_read(R_IRQ_STATUS, rdata);
    check(rdata == 32'h0000_0002, $sformatf("IRQ_STATUS %08x with a stamp waiting on B", rdata));
    cfg_write(R_IRQ_STATUS, 32'h0000_0003);
    expect_reg(R_IRQ_STATUS, 32'h0000_0002, "IRQ_STATUS level bit after a write");
    read_stamps(1);
    repeat (2) @(posedge clk);
    expect_reg(R_IRQ_STATUS, 32'h0, "IRQ_STATUS after the stamp was read");
    cfg_write(R_IRQ_ENABLE, 32'h0);
    expect_drained("regs");
    check_counters();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string pcap_path;
    checks         = 0;
    errors         = 0;
    host_end_time  = -1.0;
    ptp_base_ns    = real'(PTP_NS0);
    dry_check      = 1'b0;
    next_uid       = 1;
    tb_up          = 2'b00;
    unsure         = 2'b00;
    cfg_lock       = new(1);
    host_lock      = new(1);
    disp_lock      = new(1);
    pcap_fd        = 0;
    check_latency  = 1'b0;
    stamp_err_max  = 0.0;
    stamps_checked = 0;
    phy_delay      = '{0, 0};
    for (int i = 0; i < 64; i++) begin
      tpl_live[i] = null;
      tpl_prev[i] = null;
      win_lo[i]   = -1;
      win_hi[i]   = -1;
    end
    for (int lan = 0; lan < 2; lan++) begin
      mon_in_burst[lan]   = 1'b0;
      mon_gap[lan]        = 1000;
      mon_prev_edge[lan]  = 0.0;
      mon_prev_rst_n[lan] = 1'b0;
      mon_started[lan]    = 1'b0;
      sfd_count[lan]      = 0;
      frag_count[lan]     = 0;
      cut_count[lan]      = 0;
      er_count[lan]       = 0;
      mon_er[lan]         = 1'b0;
      good_count[lan]     = 0;
      cut_ok[lan]         = 1'b0;
      no_start_after[lan] = 1.0e12;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    if ($value$plusargs("pcap=%s", pcap_path)) begin
      pcap_fd = $fopen(pcap_path, "wb");
      if (pcap_fd == 0) $fatal(1, "cannot open %s", pcap_path);
      pcap_open(pcap_fd);
    end

    rst_n       = 1'b0;
    tx_rst_n_a  = 1'b0;
    tx_rst_n_b  = 1'b0;
    cfg_req     = '0;
    disp_valid  = 1'b0;
    disp        = '0;
    cancel      = '0;
    axis_tvalid = 1'b0;
    axis_tdata  = '0;
    axis_tkeep  = '0;
    axis_tlast  = 1'b0;
    axis_tuser  = '0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge txclk_a);
    tx_rst_n_a <= 1'b1;
    @(posedge txclk_b);
    tx_rst_n_b <= 1'b1;
    repeat (10) @(posedge clk);

    case (test_name)
      "basic":        test_basic();
      "latency":      test_latency();
      "cancel":       test_cancel();
      "gap":          test_gap();
      "maxtpl":       test_maxtpl();
      "landown":      test_landown();
      "clkstop":      test_clkstop();
      "commit":       test_commit();
      "hosterr":      test_hosterr();
      "txreset":      test_txreset();
      "reset_events": test_reset_events();
      "stamp":        test_stamp();
      "regs":         test_regs();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    $display(
        "LAN A: %0d frames, %0d fragments, %0d cut; LAN B: %0d frames, %0d fragments, %0d cut",
        good_count[0], frag_count[0], cut_count[0], good_count[1], frag_count[1], cut_count[1]);
    if (pcap_fd != 0) $fclose(pcap_fd);
    if (errors == 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
