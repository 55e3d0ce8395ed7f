// =============================================================================
// tbr_prp_tb_sub_tests.svh : top-level tests of subscription supervision
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

localparam int SUB_INDEX = 5;

// a case frame with stNum, sqNum, TAL and dataset patched; the FCS is new
function automatic bytes_t goose_frame(string name, logic [31:0] stnum, logic [31:0] sqnum,
                                       logic [31:0] tal, logic [10:0] booleans);
  bytes_t frame;
  bit wide;
  string marks[11] = '{
      "bool0",
      "bool1",
      "bool2",
      "bool3",
      "bool4",
      "bool5",
      "bool6",
      "bool7",
      "nest0",
      "nest1",
      "nest2"
  };
  frame = strip(cases.get(name), 4);

  // five-byte counter fields only; the short-integer cases keep their values
  wide  = cases.has_meta(name, "st") && cases.has_meta(name, "sq") && cases.has_meta(name, "tal");
  if (wide) wide = frame[cases.get_meta(name, "st")-1] == 8'h05;
  if (wide) begin
    for (int index = 0; index < 4; index++) begin
      frame[cases.get_meta(name, "st")+1+index]  = stnum[31-8*index-:8];
      frame[cases.get_meta(name, "sq")+1+index]  = sqnum[31-8*index-:8];
      frame[cases.get_meta(name, "tal")+1+index] = tal[31-8*index-:8];
    end
  end
  foreach (marks[index]) begin
    if (cases.has_meta(name, marks[index])) begin
      frame[cases.get_meta(name, marks[index])] = {7'h0, booleans[index]};
    end
  end
  return append_fcs(frame);
endfunction

function automatic logic [31:0] dataset_of(logic [10:0] booleans);
  return {21'h0, booleans};
endfunction

// sends one frame as a PRP pair or as a plain frame and waits for it; the
// outputs are compared with the model once the update latency has passed,
// and the time to the first matching output is measured
real sub_worst_ns;
int sub_latency_samples;

task automatic sub_send(bytes_t frame, bit prp, logic [15:0] seq, real skew_ns = 0.0);
  gmii_rx_item        item_a;
  gmii_rx_item        item_b;
  logic        [31:0] want_data;
  logic        [ 2:0] want_quality;
  logic        [31:0] old_data;
  logic        [ 2:0] old_quality;
  realtime            first_end;
  realtime            limit;
  old_data    = sub_data[SUB_INDEX];
  old_quality = sub_quality[SUB_INDEX];
  if (prp) begin
    realtime start;
    start             = $realtime + 10.0;
    item_a            = make_item(append_fcs(add_rct(strip(frame, 4), seq, 4'hA)), "goose A");
    item_b            = make_item(append_fcs(add_rct(strip(frame, 4), seq, 4'hB)), "goose B");
    item_a.not_before = skew_ns < 0 ? start - skew_ns : start;
    item_b.not_before = skew_ns < 0 ? start : start + skew_ns;
    rx_driver[0].push(item_a);
    rx_driver[1].push(item_b);
    limit = $realtime + 100000.0;
    while (!(item_a.done || item_b.done) && $realtime < limit) @(posedge core_clk);
    first_end = item_a.done ? item_a.t_end : item_b.t_end;
    if (item_a.done && item_b.done && item_b.t_end < first_end) first_end = item_b.t_end;
  end else begin
    item_a = make_item(frame, "goose");
    rx_driver[0].push(item_a);
    wait_item_done(item_a);
    first_end = item_a.t_end;
  end

  // the first copy updates the outputs; measure how long that takes
  want_data    = model.supervision.subs[SUB_INDEX].dataset;
  want_quality = model.supervision.subs[SUB_INDEX].quality;
  if (want_data != old_data || want_quality != old_quality) begin
    limit = first_end + 400.0;
    while ((sub_data[SUB_INDEX] != want_data || sub_quality[SUB_INDEX] != want_quality)
           && $realtime < limit) begin
      @(posedge core_clk);
    end
    if (sub_data[SUB_INDEX] == want_data && sub_quality[SUB_INDEX] == want_quality) begin
      sub_latency_samples++;
      if ($realtime - first_end > sub_worst_ns) sub_worst_ns = $realtime - first_end;
    end
  end
  wait_item_done(item_a);
  if (prp) wait_item_done(item_b);
  wait_ns(300.0);
  check(sub_data[SUB_INDEX] == want_data, $sformatf(
        "o_sub_data %08x, model %08x", sub_data[SUB_INDEX], want_data));
  check(sub_quality[SUB_INDEX] == want_quality, $sformatf(
        "o_sub_quality %0d, model %0d", sub_quality[SUB_INDEX], want_quality));
endtask

task automatic check_sub_status();
  logic     [31:0] value;
  sub_state        state;
  state = model.supervision.subs[SUB_INDEX];
  axil_read(reg_address("SUB.SUB_STATUS0") + 16 * SUB_INDEX, value);
  check(
      value[2:0] == state.quality && value[4] == state.known && value[5] == state.running
        && value[8] == state.enable,
      $sformatf(
      "SUB_STATUS %08x, model quality %0d known %0d running %0d",
      value,
      state.quality,
      state.known,
      state.running
      ));
  axil_read(reg_address("SUB.SUB_STATUS0") + 16 * SUB_INDEX + 4, value);
  check(value == state.dataset, $sformatf("SUB_DATASET %08x, model %08x", value, state.dataset));
  axil_read(reg_address("SUB.SUB_STATUS0") + 16 * SUB_INDEX + 8, value);
  check(value == state.stnum, $sformatf("SUB_STNUM %0d, model %0d", value, state.stnum));
  axil_read(reg_address("SUB.SUB_STATUS0") + 16 * SUB_INDEX + 12, value);
  check(value == state.sqnum, $sformatf("SUB_SQNUM %0d, model %0d", value, state.sqnum));
endtask

// ===========================================================================
// Supervision: sequence rules, wrap, BER forms, malformed and cut-off PDUs,
// expiry, events, and the last CRC byte to dataset latency
// ===========================================================================

task automatic test_sub_supervision();
  logic [15:0] position[32];
  logic [15:0] seq;
  logic [31:0] stnum;
  logic [31:0] sqnum;
  string variants[7] = '{
      "sub_base",
      "sub_tagged",
      "sub_long1",
      "sub_long2",
      "sub_long3",
      "sub_long4",
      "sub_short_ints"
  };
  string faults[9] = '{
      "bad_int_wide",
      "bad_twice",
      "bad_missing",
      "bad_member",
      "bad_structure",
      "cut_pdu",
      "cut_frame",
      "bad_ethertype",
      "bad_negative"
  };

  // members: dataset elements 0 to 7, then elements 0, 2 and 3 of the
  // structure at element 8
  foreach (position[index]) position[index] = '0;
  for (int index = 0; index < 8; index++) position[index] = 16'(index);
  position[8]  = {1'b1, 7'd0, 8'd8};
  position[9]  = {1'b1, 7'd2, 8'd8};
  position[10] = {1'b1, 7'd3, 8'd8};
  sub_setup(SUB_INDEX, {48'h01_0C_CD_01_20_01, 16'h0, 16'h0, 16'h2001, 16'h0}, {
            48'hFFFF_FFFF_FFFF, 16'h0, 16'h0, 16'hFFFF, 16'h0}, 11, position);
  sub_worst_ns = 0.0;
  seq          = 16'h0100;

  // first frame, next copies, a new state, as PRP pairs with skews
  stnum        = 7;
  sqnum        = 0;
  for (int index = 0; index < 12; index++) begin
    sub_send(goose_frame("sub_base", stnum, sqnum, 2000, 11'(index * 37)), 1, seq++,
             real'(rng.range(-40, 40)));
    if (index % 4 == 3) begin
      stnum++;
      sqnum = 0;
    end else sqnum++;
  end
  check_sub_status();

  // an exact repeat on one port without RCT is ignored
  sub_send(goose_frame("sub_base", stnum, sqnum, 2000, 11'h5A5), 0, 0);
  sub_send(goose_frame("sub_base", stnum, sqnum, 2000, 11'h0F0), 0, 0);
  sqnum++;

  // out of sequence: a skipped sqNum, then stNum going back
  sub_send(goose_frame("sub_base", stnum, sqnum + 3, 2000, 11'h0F1), 1, seq++);
  sub_send(goose_frame("sub_base", stnum - 2, 0, 2000, 11'h0F2), 1, seq++);
  sub_send(goose_frame("sub_base", stnum - 1, 0, 2000, 11'h0F3), 1, seq++);

  // stNum and sqNum wrap: past 2^32 - 1 both continue at 1
  sub_send(goose_frame("sub_base", 32'hFFFF_FFFF, 32'hFFFF_FFFE, 2000, 11'h100), 1, seq++);
  sub_send(goose_frame("sub_base", 32'hFFFF_FFFF, 32'hFFFF_FFFF, 2000, 11'h101), 1, seq++);
  sub_send(goose_frame("sub_base", 32'hFFFF_FFFF, 32'h0000_0001, 2000, 11'h102), 1, seq++);
  sub_send(goose_frame("sub_base", 32'h0000_0001, 32'h0000_0000, 2000, 11'h103), 1, seq++);
  sub_send(goose_frame("sub_base", 32'h0000_0001, 32'h0000_0001, 2000, 11'h104), 1, seq++);
  check_sub_status();
  check_sub_events();

  // the BER forms: tagged, long-form lengths of one to four octets, short
  // integers; the short-integer case keeps the stNum and sqNum it was built with
  stnum = 50;
  foreach (variants[index]) begin
    sub_send(goose_frame(variants[index], stnum, 0, 2000, 11'(index + 1)), 1, seq++);
    stnum++;
  end
  check_sub_events();

  // malformed and cut-off PDUs change nothing and are counted
  foreach (faults[index]) begin
    sub_send(goose_frame(faults[index], 99, 99, 2000, 11'h7FF), 1, seq++);
  end
  check_sub_status();
  check_sub_events();

  // time allowed to live of 1 ms, then silence: the subscription expires
  sub_send(goose_frame("sub_base", 200, 0, 1, 11'h3C3), 1, seq++);
  wait_ns(900_000.0);
  check(sub_quality[SUB_INDEX][0] && !sub_quality[SUB_INDEX][1], "expired before its deadline");
  wait_ns(model.supervision.expiry_time(SUB_INDEX) - $realtime + 5000.0);
  model.supervision.expire_until($realtime);
  check(sub_quality[SUB_INDEX] == model.supervision.subs[SUB_INDEX].quality, $sformatf(
        "quality %0d after the deadline, model %0d",
        sub_quality[SUB_INDEX],
        model.supervision.subs[SUB_INDEX].quality
        ));
  check(sub_data[SUB_INDEX] == 32'h3C3, "dataset not kept over the expiry");
  check_sub_status();

  // the next good frame makes it valid again
  sub_send(goose_frame("sub_base", 200, 1, 2000, 11'h3C4), 1, seq++);
  check_sub_status();
  check_sub_events();
  check_sub_counters();

  $display("MEASURE sub_update_ns %0.1f ns (target 150)", sub_worst_ns);
  check(sub_latency_samples > 10, "too few dataset updates measured");
  check(sub_worst_ns <= 150.0, "last CRC byte to dataset bits above 150 ns");
  drain();
endtask
