// =============================================================================
// tb_hsr_tx.sv : smoke testbench of the HSR transmit port
// =============================================================================

`timescale 1ns / 1fs

module tb_hsr_tx;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_tx_pkg::stamp_t;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam real CORE_HALF_NS = 0.869565;
  localparam real CORE_PERIOD_NS = 2.0 * CORE_HALF_NS;
  localparam real TX_HALF_NS = 4.0;
  localparam real TX_PERIOD_NS = 2.0 * TX_HALF_NS;

  // port B, so the LanId bit of the path is set
  localparam int unsigned DUT_PORT = PORT_B;
  localparam logic [2:0] NET_ID = 3'd5;
  localparam logic [15:0] PHY_DELAY_NS = 16'd37;

  // figures of the specification
  localparam int PAD_END = 60;
  localparam int GAP_MIN = 12;
  localparam real FWD_QUEUED_TO_SFD_MAX_NS = 150.0;
  localparam real STAMP_LIMIT_NS = 1.5;

  localparam int SRC_FWD = 0;
  localparam int SRC_EXP = 1;
  localparam int SRC_NRM = 2;
  localparam int SRC_COUNT = 3;
  localparam int SRC_FRAGMENT = 3;
  localparam string SRC_NAME[4] = '{"forwarded", "express", "normal", "fragment"};

  typedef byte unsigned bytes_t[$];

  // ===========================================================================
  // Frames
  // ===========================================================================

  class frame_c;
    int            uid;
    int            src;
    bytes_t        data;  // host bytes, or wire bytes with FCS when forwarded
    bit            stomp;  // forwarded: eof with stomp
    bit            zero_end;  // forwarded: stomped eof word without bytes
    int            dry_after;  // forwarded: words offered before the stream runs dry
    bit            drop;  // forwarded: dropped by the fwd once chosen
    bit            ts_req;
    bit     [ 7:0] ts_tag;
    bit     [15:0] seq;
    real           queued_time;
  endclass

  // a burst seen on the GMII
  class burst_c;
    bytes_t data;
    bit     er        [$];
    int     preamble;
    bit     sfd;
    real    rise_time;
    real    sfd_time;
  endclass

  // ===========================================================================
  // DUT connections
  // ===========================================================================

  logic                  clk;
  logic                  rst_n;
  logic                  enable;
  ptp_time_t             ptp;
  logic                  fwd_queued;
  logic                  fwd_valid;
  hsr_word_t             fwd_word;
  logic                  fwd_ready;
  logic                  exp_queued;
  logic                  exp_valid;
  hsr_word_t             exp_word;
  hsr_local_desc_t       exp_desc;
  logic                  exp_ready;
  logic                  nrm_queued;
  logic                  nrm_valid;
  hsr_word_t             nrm_word;
  hsr_local_desc_t       nrm_desc;
  logic                  nrm_ready;
  logic                  up;
  logic                  stamp_pop;
  logic                  stamp_valid;
  logic                  stamp_lost;
  stamp_t                stamp;
  logic                  stamp_not_empty;
  hsr_tx_count_t         count;
  logic                  tx_clk;
  logic                  tx_rst_n;
  logic            [7:0] txd;
  logic                  tx_en;
  logic                  tx_er;

  tbr_hsr_tx #(
      .PORT(DUT_PORT)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_enable         (enable),
      .i_net_id         (NET_ID),
      .i_ptp_time       (ptp),
      .i_phy_delay_ns   (PHY_DELAY_NS),
      .i_fwd_queued     (fwd_queued),
      .i_fwd_valid      (fwd_valid),
      .i_fwd_word       (fwd_word),
      .o_fwd_ready      (fwd_ready),
      .i_exp_queued     (exp_queued),
      .i_exp_valid      (exp_valid),
      .i_exp_word       (exp_word),
      .i_exp_desc       (exp_desc),
      .o_exp_ready      (exp_ready),
      .i_nrm_queued     (nrm_queued),
      .i_nrm_valid      (nrm_valid),
      .i_nrm_word       (nrm_word),
      .i_nrm_desc       (nrm_desc),
      .o_nrm_ready      (nrm_ready),
      .o_up             (up),
      .i_stamp_pop      (stamp_pop),
      .o_stamp_valid    (stamp_valid),
      .o_stamp_lost     (stamp_lost),
      .o_stamp          (stamp),
      .o_stamp_not_empty(stamp_not_empty),
      .o_count          (count),
      .i_tx_clk         (tx_clk),
      .i_tx_rst_n       (tx_rst_n),
      .o_txd            (txd),
      .o_tx_en          (tx_en),
      .o_tx_er          (tx_er)
  );

  // ===========================================================================
  // Bench state
  // ===========================================================================

  string        test_name;
  bit           verbose;
  int           checks;
  int           errors;
  int           next_uid;
  longint       cycle;

  // sources: frames the stream still offers, and frames the model may choose
  frame_c       src_q             [SRC_COUNT] [$];
  frame_c       pend_q            [SRC_COUNT] [$];
  int           word_k            [SRC_COUNT];
  int           gap_cnt           [SRC_COUNT];
  int           word_gap          [SRC_COUNT];
  int           dry_cnt;
  int           first_delay;
  int           first_wait;
  int           dry_cycles;
  bit           drop_armed;

  // choice model
  bit           model_ahead;
  bit           model_turn_fwd;
  frame_c       expect_q          [        $];
  int           expect_src        [        $];
  bit           expect_cut;

  // monitor
  bit           mon_in_burst;
  burst_c       mon_burst;
  int           mon_gap;
  int           bursts_seen;
  int           order_log         [        $];

  // stamps and events
  real          stamp_exp_time    [        $];
  bit     [7:0] stamp_exp_tag     [        $];
  int           events_fwd;
  int           events_local;
  int           events_stomped;
  int           expect_fwd;
  int           expect_local;
  int           expect_stomped;
  int           sfd_fwd_seen;
  int           sfd_local_seen;
  bit           sfd_parity;
  bit           er_parity;
  int           last_burst_bytes;
  real          measure_fwd_max;
  real          measure_local_max;
  bit           measure_next;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic logic [31:0] crc32(input bytes_t data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc = crc ^ {24'h0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic void append_fcs(ref bytes_t data);
    logic [31:0] fcs;
    fcs = crc32(data);
    for (int i = 0; i < 4; i++) data.push_back(fcs[8*i+:8]);
  endfunction

  // wire bytes of a local frame with tag, pad and FCS
  function automatic bytes_t local_wire(input frame_c f);
    bytes_t frame;
    bit vlan;
    int at;
    int lsdu;
    int length;
    length = f.data.size();
    vlan = (length >= 16) && (f.data[12] == 8'h81) && (f.data[13] == 8'h00);
    at = vlan ? 16 : 12;
    for (int i = 0; i < at; i++) frame.push_back(f.data[i]);
    for (int i = 0; i < 6; i++) frame.push_back(8'h00);
    for (int i = at; i < length; i++) frame.push_back(f.data[i]);
    while (frame.size() < PAD_END) frame.push_back(8'h00);
    lsdu = frame.size() - 14 - (vlan ? 4 : 0);
    frame[at] = 8'h89;
    frame[at+1] = 8'h2F;
    frame[at+2] = {NET_ID, 1'(DUT_PORT == PORT_B), 4'(lsdu >> 8)};
    frame[at+3] = 8'(lsdu);
    frame[at+4] = f.seq[15:8];
    frame[at+5] = f.seq[7:0];
    append_fcs(frame);
    return frame;
  endfunction

  function automatic frame_c new_frame(input int src, input int length, input bit vlan);
    frame_c f;
    f = new();
    f.uid = next_uid++;
    f.src = src;
    f.dry_after = -1;
    for (int i = 0; i < length; i++) f.data.push_back(8'($urandom()));
    f.data[0] = 8'h01;  // group address, as most ring frames
    f.data[6] = 8'(f.uid);
    if (length >= 14) begin
      f.data[12] = vlan ? 8'h81 : 8'h88;
      f.data[13] = vlan ? 8'h00 : 8'hB8;
    end
    f.seq = 16'(16'hA500 + f.uid);
    f.ts_tag = 8'(f.uid);
    return f;
  endfunction

  // a forwarded frame carries a tag and its FCS already
  function automatic frame_c new_fwd(input int length);
    frame_c f;
    f = new_frame(SRC_FWD, length - 4, 1'b0);
    f.data[12] = 8'h89;
    f.data[13] = 8'h2F;
    append_fcs(f.data);
    return f;
  endfunction

  task automatic add(input frame_c f);
    f.queued_time = $realtime;
    src_q[f.src].push_back(f);
    pend_q[f.src].push_back(f);
  endtask

  // ===========================================================================
  // Clocks, time and reset
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #(CORE_HALF_NS) clk = !clk;
  end

  bit  tx_clk_run;
  bit  rst_done;
  real tx_phase;

  initial begin
    tx_clk = 1'b0;
    #(0.001);
    #(tx_phase);
    forever begin
      #(TX_HALF_NS);
      if (tx_clk_run) tx_clk = !tx_clk;
    end
  end

  // PTP time of the edge that starts each cycle, in ns since time zero
  always @(posedge clk) begin
    real t;
    longint ns;
    t  = $realtime;
    ns = longint'($floor(t));
    ptp.sec  <= '0;
    ptp.ns   <= NS_W'(ns);
    ptp.frac <= 32'(longint'($floor((t - real'(ns)) * 4294967296.0)));
    cycle++;
  end

  // ===========================================================================
  // Source streams
  // ===========================================================================

  function automatic hsr_word_t word_of(input frame_c f, input int k);
    hsr_word_t w;
    int n;
    int words;
    w = '0;
    if (f.zero_end) words = f.data.size() / 4 + 1;
    else words = (f.data.size() + 3) / 4;
    w.sof = (k == 0);
    w.eof = (k == words - 1);
    n = f.data.size() - 4 * k;
    if (n > 4) n = 4;
    if (n < 0) n = 0;
    w.nbytes = 3'(w.eof ? n : 4);
    w.stomp  = w.eof && f.stomp;
    for (int i = 0; i < n; i++) w.data[8*i+:8] = f.data[4*k+i];
    return w;
  endfunction

  // the forward stream offers words of its head frame at its own rate; a
  // frame marked drop is taken back once the port has chosen it
  always @(posedge clk) begin
    frame_c f;
    bit taken;
    if (!rst_n || !up) begin
      if (up === 1'b0 && rst_n) begin
        src_q[SRC_FWD].delete();
        pend_q[SRC_FWD].delete();
      end
      word_k[SRC_FWD] = 0;
      fwd_valid  <= 1'b0;
      fwd_queued <= 1'b0;
      drop_armed = 1'b0;
    end else begin
      taken = fwd_valid && fwd_ready;
      if (taken) begin
        f = src_q[SRC_FWD][0];
        if (fwd_word.eof) begin
          void'(src_q[SRC_FWD].pop_front());
          word_k[SRC_FWD] = 0;
        end else begin
          word_k[SRC_FWD]++;
        end
        gap_cnt[SRC_FWD] = word_gap[SRC_FWD];
        if (f.dry_after >= 0 && word_k[SRC_FWD] == f.dry_after) dry_cnt = dry_cycles;
      end
      if (gap_cnt[SRC_FWD] > 0) gap_cnt[SRC_FWD]--;
      if (dry_cnt > 0) dry_cnt--;

      // a dropped frame goes as soon as the port opens its read
      if (src_q[SRC_FWD].size() != 0 && src_q[SRC_FWD][0].drop && word_k[SRC_FWD] == 0) begin
        if (fwd_ready) drop_armed = 1'b1;
        if (drop_armed) begin
          void'(src_q[SRC_FWD].pop_front());
          drop_armed = 1'b0;
        end
      end

      // a slow fwd offers the first word of a frame only some cycles after
      // the port opens its read
      if (word_k[SRC_FWD] != 0 || first_delay == 0) first_wait = 0;
      else if (!fwd_ready) first_wait = first_delay + 1;
      else if (first_wait > 0) first_wait--;

      fwd_queued <= (src_q[SRC_FWD].size() != 0);
      if (src_q[SRC_FWD].size() != 0 && !src_q[SRC_FWD][0].drop && gap_cnt[SRC_FWD] == 0 &&
          dry_cnt == 0 && first_wait <= 1) begin
        fwd_valid <= 1'b1;
        fwd_word  <= word_of(src_q[SRC_FWD][0], word_k[SRC_FWD]);
      end else begin
        fwd_valid <= 1'b0;
      end
    end
  end

  // a local stream holds its word until taken, as the host's output FIFO does
  logic            local_valid [SRC_COUNT];
  hsr_word_t       local_word  [SRC_COUNT];
  hsr_local_desc_t local_desc  [SRC_COUNT];
  logic            local_queued[SRC_COUNT];
  logic            local_ready [SRC_COUNT];

  assign exp_valid            = local_valid[SRC_EXP];
  assign exp_word             = local_word[SRC_EXP];
  assign exp_desc             = local_desc[SRC_EXP];
  assign exp_queued           = local_queued[SRC_EXP];
  assign local_ready[SRC_EXP] = exp_ready;
  assign nrm_valid            = local_valid[SRC_NRM];
  assign nrm_word             = local_word[SRC_NRM];
  assign nrm_desc             = local_desc[SRC_NRM];
  assign nrm_queued           = local_queued[SRC_NRM];
  assign local_ready[SRC_NRM] = nrm_ready;

  task automatic local_step(input int src);
    frame_c f;
    if (!rst_n || !up) begin
      // a port that is down counts every local frame as sent
      if (up === 1'b0 && rst_n) begin
        src_q[src].delete();
        pend_q[src].delete();
      end
      word_k[src] = 0;
      local_valid[src]  <= 1'b0;
      local_queued[src] <= 1'b0;
      return;
    end
    if (local_valid[src] && local_ready[src]) begin
      if (local_word[src].eof) begin
        void'(src_q[src].pop_front());
        word_k[src] = 0;
      end else begin
        word_k[src]++;
      end
      gap_cnt[src] = word_gap[src];
    end
    if (gap_cnt[src] > 0) gap_cnt[src]--;
    local_queued[src] <= (src_q[src].size() != 0);
    if (src_q[src].size() != 0 && gap_cnt[src] == 0) begin
      f = src_q[src][0];
      local_valid[src] <= 1'b1;
      local_word[src] <= word_of(f, word_k[src]);
      local_desc[src] <= '{
          length: LEN_W'(f.data.size()),
          ts_req: f.ts_req,
          ts_tag: f.ts_tag,
          seq: f.seq
      };
    end else if (local_valid[src] && local_ready[src]) begin
      local_valid[src] <= 1'b0;
    end
  endtask

  always @(posedge clk) local_step(SRC_EXP);
  always @(posedge clk) local_step(SRC_NRM);

  // the port clears its choice state when it goes down
  always @(posedge clk) begin
    if (!rst_n || !up) begin
      model_ahead    = 1'b0;
      model_turn_fwd = 1'b0;
    end
  end

  // ===========================================================================
  // Choice model, run at the start of every preamble
  // ===========================================================================

  function automatic int model_pick();
    bit fwd_wait;
    bit exp_wait;
    bit nrm_wait;
    int pick;
    fwd_wait = pend_q[SRC_FWD].size() != 0;
    exp_wait = pend_q[SRC_EXP].size() != 0;
    nrm_wait = pend_q[SRC_NRM].size() != 0;
    if (exp_wait && !(fwd_wait && model_ahead)) begin
      pick = SRC_EXP;
      model_ahead = fwd_wait;
    end else if (fwd_wait && (exp_wait || !nrm_wait || model_turn_fwd)) begin
      pick = SRC_FWD;
      model_ahead = 1'b0;
      model_turn_fwd = 1'b0;
    end else if (nrm_wait) begin
      pick = SRC_NRM;
      model_ahead = model_ahead && fwd_wait;
      model_turn_fwd = 1'b1;
    end else begin
      pick = SRC_FRAGMENT;
      model_ahead = 1'b0;
    end
    return pick;
  endfunction

  // ===========================================================================
  // GMII monitor and scoreboard
  // ===========================================================================

  task automatic burst_start();
    int pick;
    frame_c f;
    pick = model_pick();
    f = null;
    if (pick != SRC_FRAGMENT) begin
      f = pend_q[pick].pop_front();
      if (f.drop) pick = SRC_FRAGMENT;
    end
    expect_q.push_back(f);
    expect_src.push_back(pick);
  endtask

  // a local frame that asked for a stamp gets one from its SFD
  task automatic sfd_seen(input real sfd_time);
    frame_c f;
    f = expect_q[$];
    sfd_parity = !sfd_parity;
    if (expect_src[$] == SRC_FWD) sfd_fwd_seen++;
    else if (expect_src[$] != SRC_FRAGMENT) sfd_local_seen++;
    if (f != null && f.src != SRC_FWD && f.ts_req) begin
      stamp_exp_time.push_back(sfd_time + real'(PHY_DELAY_NS));
      stamp_exp_tag.push_back(f.ts_tag);
    end
  endtask

  task automatic burst_end(input burst_c b);
    frame_c f;
    int src;
    bytes_t want;
    bit er_want[$];
    bit cut;
    string name;
    f = expect_q.pop_front();
    src = expect_src.pop_front();
    cut = expect_cut;
    expect_cut = 1'b0;
    bursts_seen++;
    last_burst_bytes = b.data.size();
    foreach (b.er[i]) begin
      if (b.er[i]) begin
        er_parity = !er_parity;
        break;
      end
    end
    order_log.push_back(src);
    if (verbose) begin
      int ers;
      ers = 0;
      foreach (b.er[i]) ers += b.er[i];
      $display("%0t burst %0d: %s frame %0d, %0d bytes, %0d under TX_ER%s", $realtime, bursts_seen,
               SRC_NAME[src], (f == null) ? 0 : f.uid, b.data.size(), ers, cut ? ", cut" : "");
    end
    check(b.preamble == 7, $sformatf("burst %0d: %0d preamble bytes", bursts_seen, b.preamble));
    if (src == SRC_FRAGMENT) begin
      check(!b.sfd && b.data.size() == 0, $sformatf(
            "burst %0d: expected a preamble without frame", bursts_seen));
      return;
    end
    name = $sformatf("burst %0d (%s frame %0d)", bursts_seen, SRC_NAME[src], f.uid);
    check(b.sfd, {name, ": no SFD"});
    if (src == SRC_FWD) begin
      want = f.data;
      if (f.zero_end) want.push_back(8'h00);
      foreach (want[i]) er_want.push_back(1'b0);
      if (f.stomp) er_want[want.size()-1] = 1'b1;
    end else begin
      want = local_wire(f);
      foreach (want[i]) er_want.push_back(1'b0);
    end

    // an underrun replaces the rest of the frame by one byte under TX_ER
    if (f.dry_after >= 0) begin
      int n;
      n = b.data.size();
      check(n > 0 && n < want.size() && b.er[n-1] && b.data[n-1] == 8'h00, {
            name, ": underrun not ended with TX_ER"});
      for (int i = 0; i < n - 1 && i < want.size(); i++) begin
        check(b.data[i] == want[i] && !b.er[i], $sformatf("%s: byte %0d before underrun", name, i));
      end
      expect_stomped++;
      return;
    end

    if (cut) begin
      check(b.data.size() < want.size(), {name, ": cut frame sent whole"});
      for (int i = 0; i < b.data.size(); i++) begin
        check(b.data[i] == want[i] && !b.er[i], $sformatf("%s: cut frame byte %0d", name, i));
      end
      return;
    end

    check(b.data.size() == want.size(), $sformatf(
          "%s: %0d bytes, expected %0d", name, b.data.size(), want.size()));
    for (int i = 0; i < want.size() && i < b.data.size(); i++) begin
      if (b.data[i] != want[i] || b.er[i] != er_want[i]) begin
        check(1'b0, $sformatf(
              "%s: byte %0d is %02x er %0d, expected %02x er %0d",
              name,
              i,
              b.data[i],
              b.er[i],
              want[i],
              er_want[i]
              ));
        break;
      end
    end
    checks++;
    if (f.stomp) expect_stomped++;
  endtask

  // Outputs under a later transmit reset are idle and are watched, so that an
  // SFD launched in the last cycle before the reset is seen.
  always @(posedge tx_clk) begin
    if (!rst_done) begin
      // the transmitter's outputs are unknown until its first reset
    end else if (tx_en) begin
      if (!mon_in_burst) begin
        check(mon_gap >= GAP_MIN, $sformatf("gap of %0d bytes before a burst", mon_gap));
        mon_in_burst = 1'b1;
        mon_burst = new();
        mon_burst.rise_time = $realtime - TX_PERIOD_NS;
        burst_start();
      end
      if (!mon_burst.sfd) begin
        if (txd == 8'h55 && mon_burst.data.size() == 0) begin
          mon_burst.preamble++;
        end else if (txd == 8'hD5) begin
          mon_burst.sfd = 1'b1;
          mon_burst.sfd_time = $realtime - TX_PERIOD_NS;
          sfd_seen(mon_burst.sfd_time);
        end else begin
          check(1'b0, $sformatf("byte %02x in the preamble", txd));
        end
      end else begin
        mon_burst.data.push_back(txd);
        mon_burst.er.push_back(tx_er);
      end
      mon_gap = 0;
    end else begin
      check(tx_er !== 1'b1, "TX_ER without TX_EN");
      if (mon_in_burst) begin
        mon_in_burst = 1'b0;
        burst_end(mon_burst);
      end
      mon_gap++;
    end
  end

  // ===========================================================================
  // Events and stamps
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (count.sent_fwd) events_fwd++;
      if (count.sent_local) events_local++;
      if (count.stomped) events_stomped++;
    end
  end

  // a stamp is popped as soon as one is held
  bit popped;

  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_pop <= 1'b0;
      popped = 1'b0;
    end else begin
      if (popped) begin
        check(stamp_valid, "a pop of a stamp FIFO that was not empty returned nothing");
      end
      if (popped && stamp_valid) begin
        real want;
        real got;
        got = real'(stamp.ts.ns);
        check(stamp_exp_tag.size() != 0, "egress stamp without a stamped frame");
        if (stamp_exp_tag.size() != 0) begin
          want = stamp_exp_time.pop_front();
          check(stamp.tag == stamp_exp_tag.pop_front(), "egress stamp tag");
          check(got - want < STAMP_LIMIT_NS && want - got < STAMP_LIMIT_NS, $sformatf(
                "egress stamp %0.3f ns, SFD plus PHY delay %0.3f ns", got, want));
        end
        check(!stamp_lost, "egress stamp lost");
      end
      popped = stamp_pop;
      stamp_pop <= stamp_not_empty && !stamp_pop;
    end
  end

  // nothing is read while the port is down
  always @(posedge clk) begin
    if (rst_n && !up) begin
      check(!(fwd_ready || exp_ready || nrm_ready), "a source read while the port is down");
    end
  end

  // ===========================================================================
  // Choice to first FIFO word, from the port's own signals
  // ===========================================================================

  longint choice_cycle;
  int     choice_src;
  bit     choice_open;
  int     push_delay_max[SRC_COUNT];

  always @(posedge clk) begin
    if (!rst_n) begin
      choice_open = 1'b0;
    end else begin
      if (choice_open && u_dut.fifo_wr_valid && u_dut.fifo_wr_ready) begin
        int delay;
        delay = int'(cycle - choice_cycle);
        if (delay > push_delay_max[choice_src]) push_delay_max[choice_src] = delay;
        choice_open = 1'b0;
      end
      if (u_dut.choose && u_dut.pick != tbr_hsr_tx_pkg::SRC_NONE) begin
        choice_open  = 1'b1;
        choice_cycle = cycle;
        case (u_dut.pick)
          tbr_hsr_tx_pkg::SRC_FWD: choice_src = SRC_FWD;
          tbr_hsr_tx_pkg::SRC_EXP: choice_src = SRC_EXP;
          default:                 choice_src = SRC_NRM;
        endcase
      end
    end
  end

  // ===========================================================================
  // Latency of an idle port
  // ===========================================================================

  // the time from the source's level to the SFD of the frame, on an idle port
  task automatic measure_idle(input frame_c f, output real latency);
    real t0;
    add(f);
    @(posedge clk);
    t0 = $realtime;
    latency = -1.0;
    while (latency < 0.0) begin
      @(posedge tx_clk);
      if (mon_burst != null && mon_burst.sfd && mon_burst.sfd_time > t0) begin
        latency = mon_burst.sfd_time - t0;
      end
    end
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (mon_in_burst || src_q[SRC_FWD].size() != 0 || src_q[SRC_EXP].size() != 0 ||
          src_q[SRC_NRM].size() != 0 || expect_q.size() != 0)
        quiet = 0;
      else quiet++;
    end
  endtask

  task automatic wait_bytes(input int n);
    bit seen;
    seen = 1'b0;
    while (!seen) begin
      @(posedge tx_clk);
      seen = mon_in_burst && (mon_burst.data.size() > n);
    end
  endtask

  task automatic wait_up();
    int n;
    n = 0;
    while (up !== 1'b1 && n < 5000) begin
      @(posedge clk);
      n++;
    end
    check(up === 1'b1, "port did not come up");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // every length class of local frame on both local streams, forwarded frames,
  // stamps and the idle latency
  task automatic test_frames();
    int lengths[$] = '{14, 15, 16, 17, 18, 31, 53, 54, 55, 56, 60, 61, 64, 100, 257, 1514, 1518};
    frame_c f;
    real lat;
    foreach (lengths[i]) begin
      for (int vlan = 0; vlan < 2; vlan++) begin
        f = new_frame((i % 2) ? SRC_EXP : SRC_NRM, lengths[i], 1'(vlan));
        f.ts_req = (i % 3) == 0;
        measure_idle(f, lat);
        if (lat > measure_local_max) measure_local_max = lat;
        expect_local++;
        wait_idle();
      end
    end
    foreach (lengths[i]) begin
      if (lengths[i] < 24) continue;
      f = new_fwd(lengths[i] + 4);
      measure_idle(f, lat);
      if (lat > measure_fwd_max) measure_fwd_max = lat;
      expect_fwd++;
      wait_idle();
    end
    $display("MEASURE hsr_tx_fwd_queued_to_sfd_ns %0.3f ns (budget %0.1f)", measure_fwd_max,
             FWD_QUEUED_TO_SFD_MAX_NS);
    $display("MEASURE hsr_tx_local_queued_to_sfd_ns %0.3f ns", measure_local_max);
    for (int src = 0; src < SRC_COUNT; src++) begin
      $display("MEASURE hsr_tx_choice_to_fifo_%s_cycles %0d", SRC_NAME[src], push_delay_max[src]);
    end
    check(measure_fwd_max < FWD_QUEUED_TO_SFD_MAX_NS, "forwarded frame over its latency budget");
  endtask

  // preloaded queues on all three sources, then express frames back to back
  // while the ring forwards
  task automatic test_order();
    int want[$] = '{
        SRC_EXP,
        SRC_FWD,
        SRC_EXP,
        SRC_FWD,
        SRC_EXP,
        SRC_NRM,
        SRC_FWD,
        SRC_NRM,
        SRC_NRM
    };
    int first;
    for (int i = 0; i < 3; i++) begin
      add(new_fwd(70 + 8 * i));
      add(new_frame(SRC_EXP, 40 + 8 * i, 1'b0));
      add(new_frame(SRC_NRM, 90 + 8 * i, 1'b0));
    end
    expect_fwd += 3;
    expect_local += 6;
    first = order_log.size();
    wait_idle();
    check(order_log.size() == first + want.size(), "order: frame count");
    foreach (want[i]) begin
      check(
          order_log[first+i] == want[i], $sformatf(
          "order: frame %0d is %s, expected %s", i, SRC_NAME[order_log[first+i]], SRC_NAME[want[i]]
          ));
    end

    // a host that keeps an express frame queued still lets the ring through
    for (int i = 0; i < 6; i++) begin
      add(new_frame(SRC_EXP, 64, 1'b1));
      add(new_fwd(64));
    end
    add(new_frame(SRC_NRM, 64, 1'b0));
    expect_fwd += 6;
    expect_local += 7;
    first = order_log.size();
    wait_idle();
    for (int i = 0; i + 1 < 12; i++) begin
      check(!(order_log[first+i] == SRC_EXP && order_log[first+i+1] == SRC_EXP),
            "order: two express frames in a row while the ring waits");
    end
  endtask

  // stomped ends, an underrun, and a forwarded frame dropped once chosen
  task automatic test_stomp();
    frame_c f;
    f = new_fwd(96);
    f.stomp = 1'b1;
    add(f);
    f = new_fwd(97);
    f.stomp = 1'b1;
    add(f);
    f = new_fwd(96);
    f.stomp = 1'b1;
    f.zero_end = 1'b1;
    add(f);
    expect_fwd += 3;
    wait_idle();

    // the ingress falls behind: the FIFO runs dry
    f = new_fwd(400);
    f.dry_after = 30;
    dry_cycles = 1000;
    add(f);
    expect_fwd++;
    wait_idle();

    // the fwd drops its head frame after the choice; the preamble ends alone
    f = new_fwd(80);
    f.drop = 1'b1;
    add(f);
    wait_idle();

    add(new_frame(SRC_NRM, 50, 1'b0));
    add(new_fwd(120));
    expect_fwd++;
    expect_local++;
    wait_idle();
  endtask

  // sent_fwd and sent_local against the SFDs on the wire
  task automatic check_events(input string when);
    check(events_fwd == sfd_fwd_seen, $sformatf(
          "%s: sent_fwd %0d, forwarded SFDs seen %0d", when, events_fwd, sfd_fwd_seen));
    check(events_local == sfd_local_seen, $sformatf(
          "%s: sent_local %0d, local SFDs seen %0d", when, events_local, sfd_local_seen));
    check(events_stomped == expect_stomped, $sformatf(
          "%s: stomped %0d, expected %0d", when, events_stomped, expect_stomped));
  endtask

  // The flags of the transmitter return to zero under its reset, so the
  // toggle of the SFD is set before the reset: the SFDs since the last
  // transmit reset are made even before the frame that is cut.
  task automatic even_sfds();
    if (sfd_parity) begin
      add(new_frame(SRC_NRM, 30, 1'b0));
      expect_local++;
      wait_idle();
    end
    check(!sfd_parity, "stimulus: even number of SFDs before the cut frame");
  endtask

  task automatic hold_tx_reset(input int cycles);
    expect_cut = 1'b1;
    @(posedge tx_clk);
    tx_rst_n <= 1'b0;
    repeat (cycles) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    sfd_parity = 1'b0;
    er_parity  = 1'b0;
    check(!tx_en, "transmit reset did not end the burst");
    while (up !== 1'b0) @(posedge clk);
    checks++;
    wait_up();
    wait_idle();
  endtask

  // transmit resets with the SFD and underrun toggles set, a reset right
  // after an SFD, and a core reset, each in the middle of a frame
  task automatic test_reset();
    frame_c f;
    int     local_before;
    add(new_frame(SRC_NRM, 40, 1'b0));
    expect_local++;
    wait_idle();

    // a forwarded frame of 600 bytes, cut 40 bytes after its SFD for 120
    // transmit cycles, after a stomped frame
    f = new_fwd(96);
    f.stomp = 1'b1;
    add(f);
    expect_fwd++;
    wait_idle();
    even_sfds();
    check(er_parity, "stimulus: odd number of stomped frames before the reset");
    add(new_fwd(600));
    expect_fwd++;
    wait_bytes(40);
    check(sfd_parity, "stimulus: odd number of SFDs at the reset");
    hold_tx_reset(120);
    check_events("forwarded frame cut");

    // a local frame with a stamp request cut, with frames of all three
    // sources waiting
    even_sfds();
    f = new_frame(SRC_NRM, 1200, 1'b0);
    f.ts_req = 1'b1;
    add(f);
    f = new_frame(SRC_EXP, 300, 1'b0);
    f.ts_req = 1'b1;
    add(f);
    add(new_fwd(500));
    expect_local++;
    wait_bytes(200);
    check(sfd_parity, "stimulus: odd number of SFDs at the reset");
    hold_tx_reset(3);
    check_events("local frame cut");

    for (int i = 0; i < 3; i++) add(new_frame(SRC_EXP, 80 + i, 1'b1));
    add(new_fwd(200));
    expect_local += 3;
    expect_fwd++;
    wait_idle();

    // the reset is sampled on the edge after the one that launches the SFD
    even_sfds();
    f = new_frame(SRC_NRM, 100, 1'b0);
    f.ts_req = 1'b1;
    add(f);
    expect_local++;
    local_before = sfd_local_seen;
    while (!(mon_in_burst && mon_burst.preamble == 7 && !mon_burst.sfd)) begin
      @(posedge tx_clk);
      #(0.1);
    end
    expect_cut = 1'b1;
    tx_rst_n   = 1'b0;
    repeat (10) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    sfd_parity = 1'b0;
    er_parity  = 1'b0;
    wait_up();
    wait_idle();
    check(sfd_local_seen == local_before + 1 && last_burst_bytes == 0,
          "stimulus: the reset ends the burst right after its SFD");
    check_events("reset after the SFD");

    // core reset in the middle of a forwarded frame
    f = new_fwd(1000);
    add(f);
    expect_fwd++;
    wait_bytes(300);
    expect_cut = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (mon_in_burst) @(posedge tx_clk);
    checks++;
    model_ahead = 1'b0;
    model_turn_fwd = 1'b0;
    wait_up();
    add(new_frame(SRC_NRM, 100, 1'b0));
    add(new_fwd(100));
    expect_local++;
    expect_fwd++;
    wait_idle();
  endtask

  // the port enable taken away on an idle port and in the middle of a
  // forwarded frame
  task automatic test_enable();
    frame_c f;
    int     bursts_before;
    add(new_frame(SRC_NRM, 60, 1'b0));
    expect_local++;
    wait_idle();

    // idle port: down from the cycle after the enable falls
    @(posedge clk);
    enable <= 1'b0;
    @(posedge clk);
    #(0.1);
    check(up === 1'b0, "port still up in the cycle after the enable fell");
    bursts_before = bursts_seen;
    repeat (600) begin
      @(posedge clk);
      #(0.1);
      check(up === 1'b0, "port up while disabled");
    end
    check(bursts_seen == bursts_before && !mon_in_burst, "a burst while disabled");
    enable <= 1'b1;
    wait_up();
    add(new_frame(SRC_EXP, 80, 1'b0));
    add(new_fwd(120));
    add(new_frame(SRC_NRM, 90, 1'b1));
    expect_local += 2;
    expect_fwd++;
    wait_idle();

    // forwarded frame cut by the enable
    f = new_fwd(1000);
    add(f);
    expect_fwd++;
    wait_bytes(300);
    expect_cut = 1'b1;
    @(posedge clk);
    enable <= 1'b0;
    @(posedge clk);
    #(0.1);
    check(up === 1'b0, "port still up in the cycle after the enable fell in a frame");
    repeat (3) @(posedge clk);
    enable <= 1'b1;
    while (mon_in_burst) @(posedge tx_clk);
    checks++;
    wait_up();
    add(new_frame(SRC_NRM, 100, 1'b0));
    add(new_fwd(100));
    expect_local++;
    expect_fwd++;
    wait_idle();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("fwd_first_delay=%d", first_delay)) first_delay = 0;
    tx_phase = real'($urandom_range(0, 7999)) / 1000.0;
    $display("transmit clock phase %0.3f ns, first forward word %0d cycles after ready", tx_phase,
             first_delay);
    checks = 0;
    errors = 0;
    next_uid = 1;
    mon_gap = GAP_MIN;
    mon_burst = null;
    for (int s = 0; s < SRC_COUNT; s++) begin
      word_gap[s] = (s == SRC_FWD) ? 2 : 4;
      gap_cnt[s]  = 0;
      word_k[s]   = 0;
    end
    tx_clk_run = 1'b1;
    rst_n = 1'b0;
    tx_rst_n = 1'b0;
    enable = 1'b0;
    fwd_valid = 1'b0;
    fwd_queued = 1'b0;
    for (int s = 0; s < SRC_COUNT; s++) begin
      local_valid[s]  = 1'b0;
      local_queued[s] = 1'b0;
    end
    repeat (4) @(posedge tx_clk);
    tx_rst_n = 1'b1;
    rst_done = 1'b1;
    repeat (20) @(posedge clk);
    rst_n  <= 1'b1;
    enable <= 1'b1;
    wait_up();

    case (test_name)
      "frames": test_frames();
      "order":  test_order();
      "stomp":  test_stomp();
      "reset":  test_reset();
      "enable": test_enable();
      default:  check(1'b0, {"unknown test ", test_name});
    endcase
    wait_idle();

    check(expect_q.size() == 0, "bursts expected but not seen");
    check(events_fwd == expect_fwd, $sformatf("sent_fwd %0d, expected %0d", events_fwd, expect_fwd
          ));
    check(events_local == expect_local, $sformatf(
          "sent_local %0d, expected %0d", events_local, expect_local));
    check(events_stomped == expect_stomped, $sformatf(
          "stomped %0d, expected %0d", events_stomped, expect_stomped));
    check_events("end of test");
    check(stamp_exp_tag.size() == 0, "stamped frames without their egress stamp");
    if (errors == 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  initial begin
    #(20ms);
    $error("time-out");
    $display("RESULT: FAIL errors=%0d checks=%0d time-out", errors + 1, checks);
    $finish;
  end

endmodule
