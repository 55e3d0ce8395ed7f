// =============================================================================
// tbr_prp_tb_fw_tests.svh : firmware view of the block over AXI4-Lite
// =============================================================================

// ===========================================================================
// Firmware access routines
// ===========================================================================

// Firmware keeps a copy of each publication's configuration, because the
// staging registers are shared and a commit writes all of them at once.

task automatic pub_commit_shadow(int pub);
  pub_model state;
  state = tx_check.pubs[pub];
  reg_write("PUB.STG_LANS", state.lans);
  reg_write("PUB.STG_T_MIN_LO", state.t_min[31:0]);
  reg_write("PUB.STG_T_MIN_HI", state.t_min[35:32]);
  reg_write("PUB.STG_T_MAX_LO", state.t_max[31:0]);
  reg_write("PUB.STG_T_MAX_HI", state.t_max[35:32]);
  reg_write("PUB.STG_TAL_MULT", state.tal_mult);
  reg_write("PUB.STG_OFF_A", {7'h0, 9'(state.off_sqnum), 7'h0, 9'(state.off_stnum)});
  reg_write("PUB.STG_OFF_B", {7'h0, 9'(state.off_t), 7'h0, 9'(state.off_tal)});
  reg_write("PUB.STG_LENGTH", state.length);
  reg_write("PUB.STG_TRIP", {23'h0, state.bound, 5'h0, 3'(state.trip_input)});
  reg_write("PUB.COMMIT", pub);
endtask

// destination MAC through the end of the GOOSE PDU into the template slot
task automatic pub_write_template(int pub, bytes_t data);
  logic [31:0] status;
  do reg_read("TX.TPL_STATUS", status); while (status[0]);
  for (int word = 0; word < (data.size() + 3) / 4; word++) begin
    logic [31:0] value;
    value = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (4 * word + lane < data.size()) value[8*lane+:8] = data[4*word+lane];
    end
    axil_write(reg_address("TX.TPL_STAGE") + 4 * word, value);
  end
  reg_write("TX.TPL_COMMIT", pub);
  do reg_read("TX.TPL_STATUS", status); while (status[0]);
  check(status[13:8] == 6'(pub), $sformatf(
        "TPL_STATUS %08x after the commit of slot %0d", status, pub));
  tx_check.pubs[pub].template_bytes = data;
  tx_check.pubs[pub].length         = data.size();
endtask

task automatic pub_config(int pub, logic [1:0] lans, longint unsigned t_min_ns,
                          longint unsigned t_max_ns, int f_stnum, int f_sqnum, int f_time,
                          int f_tal, int tal_mult);
  pub_model state;
  state           = tx_check.pubs[pub];
  state.lans      = lans;
  state.t_min     = t_min_ns;
  state.t_max     = t_max_ns;
  state.off_stnum = f_stnum;
  state.off_sqnum = f_sqnum;
  state.off_t     = f_time;
  state.off_tal   = f_tal;
  state.tal_mult  = tal_mult;
  pub_commit_shadow(pub);
  reg_write("PUB.ENABLE", pub);
  state.enabled = 1;
endtask

task automatic pub_bind_trip(int pub, int trip_input);
  tx_check.pubs[pub].trip_input = trip_input;
  tx_check.pubs[pub].bound      = 1;
  pub_commit_shadow(pub);
endtask

task automatic pub_event(int pub);
  soft_event(pub);
endtask

// A subscription: the classification entry that selects its frames, and the
// tag path of its dataset members.
task automatic sub_config(int sub, logic [47:0] dst, logic [11:0] vid, logic [2:0] pcp,
                          logic [15:0] ethertype, logic [15:0] appid, logic [111:0] mask,
                          logic [15:0] tag_path[32], int bits, logic [7:0] pdu_tag = 8'h61,
                          logic [7:0] dataset_tag = 8'hAB);
  logic [111:0] key;
  key = {dst, vid != 0, vid, pcp, ethertype, appid, 16'h0};
  sub_setup(sub, key, mask, bits, tag_path, 1, pdu_tag, dataset_tag);
endtask

// The rate is written back at its nominal value, which keeps the model's
// time base, and PTP time takes the step.
task automatic clk_adjust(logic [31:0] rate_frac, logic [7:0] rate_ns, int step_ns);
  reg_write("CLK.RATE_FRAC", rate_frac);
  reg_write("CLK.RATE_NS", rate_ns);
  if (step_ns != 0) reg_write("CLK.STEP_NS", step_ns);
  sync_ptp_offset();
endtask

// Time stamp of the last frame received on a port, or the oldest egress
// stamp of a LAN. The registers hold no fraction, so it reads as zero.
task automatic ts_read(int port, bit transmit, output longint unsigned seconds,
                       output logic [29:0] nanoseconds, output logic [31:0] fraction,
                       output bit valid, output logic [7:0] tag);
  logic  [31:0] word;
  logic  [31:0] low;
  logic  [31:0] high;
  string        lan;
  lan      = port == 0 ? "A" : "B";
  fraction = 0;
  tag      = 0;
  if (transmit) begin
    reg_read({"TX.TS_", lan, "_TAG"}, word);
    valid = word[31];
    tag   = word[7:0];
    reg_read({"TX.TS_", lan, "_NS"}, word);
    reg_read({"TX.TS_", lan, "_SEC_LO"}, low);
    reg_read({"TX.TS_", lan, "_SEC_HI"}, high);
  end else begin
    reg_read({"TS_", lan, "_NS"}, word);
    valid = word[31];
    reg_read({"TS_", lan, "_SEC_LO"}, low);
    reg_read({"TS_", lan, "_SEC_HI"}, high);
  end
  nanoseconds = word[29:0];
  seconds     = {high[15:0], low};
endtask

// ===========================================================================
// Configuration and use through the registers only
// ===========================================================================

task automatic test_fw_view();
  bytes_t                 template_bytes;
  logic            [31:0] value;
  logic            [15:0] tag_path       [32];
  longint unsigned        seconds;
  logic            [29:0] nanoseconds;
  logic            [31:0] fraction;
  bit                     valid;
  logic            [ 7:0] tag;
  int                     copies         [ 2] [2];
  gmii_rx_item            item;
  bytes_t                 goose;
  int                     sub;

  tx_check.log_pub    = 1;
  tx_check.unique_seq = 1;

  // identification and the scheduler's lead
  reg_expect("ID", 32'h5442_5250);
  reg_expect("VERSION", 32'h0001_0000);
  reg_expect("PUB.LEAD", LEAD_NS);

  // time: set, then the nominal rate and a step back
  set_ptp_time(32'h6000_0000, 30'd999_000_000);
  clk_adjust(32'hBD37_A6F5, 8'd1, -250_000);
  reg_write("TX.LAN_CTRL", 32'h0000_0303);
  do reg_read("TX.LAN_STATUS", value); while (value[1:0] != 2'b11);

  // publication 5 follows trip input 3; publication 6 is raised by software
  template_bytes = cases_tx.get("tpl_medium");
  pub_write_template(5, template_bytes);
  pub_config(5, 2'b11, 4_000, 256_000, cases_tx.get_meta("tpl_medium", "off_stnum"),
             cases_tx.get_meta("tpl_medium", "off_sqnum"), cases_tx.get_meta("tpl_medium", "off_t"),
             cases_tx.get_meta("tpl_medium", "off_tal"), 2);
  pub_bind_trip(5, 3);
  template_bytes = cases_tx.get("tpl_tagged");
  pub_write_template(6, template_bytes);
  pub_config(6, 2'b11, 10_000, 40_000, cases_tx.get_meta("tpl_tagged", "off_stnum"),
             cases_tx.get_meta("tpl_tagged", "off_sqnum"), cases_tx.get_meta("tpl_tagged", "off_t"),
             cases_tx.get_meta("tpl_tagged", "off_tal"), 3);
  reg_write("PUB.QUALITY", 8'h0A);
  tx_check.quality = 8'h0A;
  reg_write("PUB.UTC_OFFSET", 37);
  tx_check.utc_offset = 37;
  reg_expect("PUB.ENABLED_LO", 32'h0000_0060);

  // a trip and a software event; copies 0 to 5 of each on both LANs
  wait_ns(500.0 + rng.uniform() * 20.0);
  trip_pulse(3, 60.0);
  wait_ns(41_000.0);
  pub_event(6);
  wait_ns(155_000.0);
  reg_write("PUB.DISABLE", 5);
  reg_write("PUB.DISABLE", 6);
  wait_ns(5_000.0);
  copies = '{default: 0};
  foreach (tx_check.pub_log[index]) begin
    tx_pub_sent entry;
    entry = tx_check.pub_log[index];
    copies[entry.pub-5][entry.port]++;
  end
  for (int port = 0; port < 2; port++) begin
    check(copies[0][port] == 6, $sformatf(
          "publication 5: %0d copies on LAN %0d, 6 expected", copies[0][port], port));
    check(copies[1][port] == 6, $sformatf(
          "publication 6: %0d copies on LAN %0d, 6 expected", copies[1][port], port));
  end
  check(tx_check.first_copies == 2, $sformatf(
        "%0d first copies timed from the trip, 2 expected", tx_check.first_copies));
  reg_expect("PUB.EVENTS", 2);
  reg_expect("PUB.DISPATCHES", 12);
  reg_expect("TX.DISPATCHES", 12);

  // egress stamps of a host frame that asks for them
  reg_write("TX.PHY_DELAY_A", 12);
  reg_write("TX.PHY_DELAY_B", 0);
  tx_check.phy_delay_ns = '{12, 0};
  host_send_expect(ethernet(HOST_MAC, node_mac(700), 16'h88B5, 100, 8'h77), 2'b11, 2'b11, 1, 8'h5C);
  wait_tx_idle();
  for (int port = 0; port < 2; port++) begin
    realtime launch;
    real     error_ns;
    ts_read(port, 1, seconds, nanoseconds, fraction, valid, tag);
    check(valid && tag == 8'h5C, $sformatf(
          "LAN %0d egress stamp valid %0d tag %02x", port, valid, tag));
    check((port == 0 ? tx_check.stamp_time_a.size() : tx_check.stamp_time_b.size()) == 1,
          "one stamped frame per LAN expected");
    launch = port == 0 ? tx_check.stamp_time_a.pop_front() : tx_check.stamp_time_b.pop_front();
    error_ns = real'(longint'(seconds) * 64'd1_000_000_000 + longint'(nanoseconds)
                     - model.clock.ptp_offset_ns) - model.clock.mono_at(launch) -
        real'(tx_check.phy_delay_ns[port]);
    check(error_ns <= 4.0 && error_ns >= -4.0, $sformatf(
          "LAN %0d egress stamp off by %0.3f ns", port, error_ns));
    ts_read(port, 1, seconds, nanoseconds, fraction, valid, tag);
    check(!valid, "egress stamp FIFO not empty after its one entry");
  end

  // ingress stamp of the last good frame on each port
  for (int port = 0; port < 2; port++) begin
    real error_ns;
    item = make_item(plain_frame(92 + port, 1, 90), "stamped");
    rx_driver[port].push(item);
    wait_item_done(item);
    wait_ns(300.0);
    ts_read(port, 0, seconds, nanoseconds, fraction, valid, tag);
    error_ns = real'(longint'(seconds) * 64'd1_000_000_000 + longint'(nanoseconds)
                     - model.clock.ptp_offset_ns) - model.stamp_of(item);
    check(valid && error_ns <= 4.0 && error_ns >= -4.0, $sformatf(
          "port %0d ingress stamp valid %0d, off by %0.3f ns", port, valid, error_ns));
  end

  // subscription 17 takes the frames of APPID 0x2001 to 01-0C-CD-01-20-01
  sub = 17;
  foreach (tag_path[index]) tag_path[index] = '0;
  for (int index = 0; index < 8; index++) tag_path[index] = 16'(index);
  tag_path[8]  = {1'b1, 7'd0, 8'd8};
  tag_path[9]  = {1'b1, 7'd2, 8'd8};
  tag_path[10] = {1'b1, 7'd3, 8'd8};
  sub_config(sub, 48'h01_0C_CD_01_20_01, 12'h0, 3'h0, 16'h88B8, 16'h2001, {
             48'hFFFF_FFFF_FFFF, 16'h0, 16'h0, 16'hFFFF, 16'h0}, tag_path, 11);
  for (int frame = 0; frame < 3; frame++) begin
    goose = goose_frame("sub_base", 40, frame, 2000, 11'(16'h2A5 ^ (frame * 16'h137)));
    item  = make_item(append_fcs(add_rct(strip(goose, 4), 16'(900 + frame), 4'hA)), "goose A");
    rx_driver[0].push(item);
    item = make_item(append_fcs(add_rct(strip(goose, 4), 16'(900 + frame), 4'hB)), "goose B");
    rx_driver[1].push(item);
    wait_item_done(item);
    wait_ns(400.0);
    check(
        sub_data[sub] == model.supervision.subs[sub].dataset, $sformatf(
        "o_sub_data[%0d] %08x, model %08x", sub, sub_data[sub], model.supervision.subs[sub].dataset
        ));
    check(sub_quality[sub] == model.supervision.subs[sub].quality, $sformatf(
          "o_sub_quality[%0d] %0d, model %0d",
          sub,
          sub_quality[sub],
          model.supervision.subs[sub].quality
          ));
    axil_read(reg_address("SUB.SUB_STATUS0") + 16 * sub + 4, value);
    check(
        value == model.supervision.subs[sub].dataset, $sformatf(
        "SUB_DATASET of %0d reads %08x, model %08x", sub, value, model.supervision.subs[sub].dataset
        ));
  end
  check(model.supervision.subs[sub].dataset != 0, "the subscription's dataset never changed");
  check_sub_events();
endtask
