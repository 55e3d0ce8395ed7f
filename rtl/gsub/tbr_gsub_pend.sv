// =============================================================================
// tbr_gsub_pend.sv : joins a port's walk result with its verdict
// =============================================================================

module tbr_gsub_pend
  import tbr_pkg::*;
  import tbr_gsub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame end and verdict of this port
    input logic    i_end_valid,
    input logic    i_end_good,
    input tstamp_t i_end_ts,
    input logic    i_verdict_valid,
    input logic    i_verdict_accept,

    input walk_result_t i_result,

    // configuration commit in progress
    input logic             i_busy,
    input logic [SUB_W-1:0] i_busy_sub,

    // frame operation to the commit pipeline
    output logic      o_req,
    output frame_op_t o_op,
    input  logic      i_gnt,

    // the walker may hand over its next result
    output logic o_result_ready
);

  // ===========================================================================
  // Pending frame and the frame ends waiting behind it
  // ===========================================================================

  localparam int unsigned WAIT_N = 3;
  localparam int unsigned WAIT_AW = $clog2(WAIT_N);

  logic                    open_r;
  logic                    got_verdict_r;
  logic                    accept_r;
  logic                    got_walk_r;
  logic                    calc_done_r;
  logic                    good_r;
  logic                    abort_r;
  logic                    subscribed_r;
  outcome_e                outcome_r;
  logic     [   SUB_W-1:0] sub_r;
  logic     [        31:0] st_r;
  logic     [        31:0] sq_r;
  logic     [        31:0] st_m1_r;
  logic     [        31:0] sq_m1_r;
  logic     [MEMBER_N-1:0] data_r;
  logic     [        31:0] ts_sec_r;
  logic     [    NS_W-1:0] ts_ns_r;

  logic     [  WAIT_N-1:0] wait_valid_r;
  logic     [  WAIT_N-1:0] wait_good_r;
  logic     [  WAIT_N-1:0] wait_verdict_r;
  logic     [  WAIT_N-1:0] wait_accept_r;
  logic     [        31:0] wait_sec_r       [WAIT_N];
  logic     [    NS_W-1:0] wait_ns_r        [WAIT_N];

  logic                    ready;
  logic                    busy_hit;
  logic                    take;
  logic                    close;
  logic                    advance;
  logic                    new_head;
  logic                    end_lost;
  logic                    newest_verdict;
  logic     [ WAIT_AW-1:0] newest;

  logic                    open_nxt;
  logic                    good_nxt;
  logic                    got_verdict_nxt;
  logic                    accept_nxt;
  logic     [        31:0] ts_sec_nxt;
  logic     [    NS_W-1:0] ts_ns_nxt;
  logic     [  WAIT_N-1:0] wait_valid_nxt;
  logic     [  WAIT_N-1:0] wait_good_nxt;
  logic     [  WAIT_N-1:0] wait_verdict_nxt;
  logic     [  WAIT_N-1:0] wait_accept_nxt;
  logic     [        31:0] wait_sec_nxt     [WAIT_N];
  logic     [    NS_W-1:0] wait_ns_nxt      [WAIT_N];

  // ===========================================================================
  // TAL in microseconds: clamp, then 1,024 - 8 - 16 times the milliseconds
  // ===========================================================================

  logic     [   TAL_W-1:0] tal_clamped;
  logic                    tal_over;
  logic                    tal_zero;
  logic     [TAL_US_W-1:0] tal_part;
  logic     [   TAL_W-1:0] tal_ms_r;
  logic     [TAL_US_W-1:0] tal_part_r;
  logic     [TAL_US_W-1:0] tal_us_r;

  localparam logic [TAL_W-1:0] TAL_MAX = '1;
  localparam logic [TAL_US_W-1:0] TAL_PART_MAX = {TAL_MAX, 10'b0} - {7'b0, TAL_MAX, 3'b0};
  localparam logic [TAL_US_W-1:0] TAL_PART_MIN = TAL_US_W'(1024 - 8);

  assign tal_over = (i_result.tal_ms[31:TAL_W] != '0);
  assign tal_zero = (i_result.tal_ms == '0);

  always_comb begin
    if (tal_over) tal_clamped = TAL_MAX;
    else if (tal_zero) tal_clamped = TAL_W'(1);
    else tal_clamped = i_result.tal_ms[TAL_W-1:0];
  end

  // The first product is formed from the value as received and the clamp only
  // picks a constant in its place, so the compares do not feed the subtractor.
  always_comb begin
    if (tal_over) begin
      tal_part = TAL_PART_MAX;
    end else if (tal_zero) begin
      tal_part = TAL_PART_MIN;
    end else begin
      tal_part = {i_result.tal_ms[TAL_W-1:0], 10'b0} - {7'b0, i_result.tal_ms[TAL_W-1:0], 3'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_result.valid) begin
      tal_ms_r   <= tal_clamped;
      tal_part_r <= tal_part;
      st_m1_r    <= i_result.stnum - 32'd1;
      sq_m1_r    <= i_result.sqnum - 32'd1;
      sub_r      <= i_result.sub;
      outcome_r  <= i_result.outcome;
      st_r       <= i_result.stnum;
      sq_r       <= i_result.sqnum;
      data_r     <= i_result.data;
    end
    tal_us_r <= tal_part_r - {6'b0, tal_ms_r, 4'b0};
  end

  // ===========================================================================
  // Join and request
  // ===========================================================================

  assign ready = open_r && got_verdict_r && got_walk_r && calc_done_r;
  assign busy_hit = i_busy && (i_busy_sub == sub_r);
  assign take     = subscribed_r && accept_r && good_r && !abort_r && !busy_hit
                    && (outcome_r != OUT_ABORT);
  assign close = ready && (!take || i_gnt);
  assign o_req = ready && take;

  // The walk of a frame can end after the ends of later frames, when its words
  // came back to back. Those frame ends and their verdicts wait in order behind
  // the pending frame, and the walker holds a result while the pending frame
  // still has its own.
  assign advance = close && wait_valid_r[0];
  assign o_result_ready = !(open_r && got_walk_r);

  always_comb begin
    open_nxt         = open_r && !close;
    good_nxt         = good_r;
    got_verdict_nxt  = got_verdict_r;
    accept_nxt       = accept_r;
    ts_sec_nxt       = ts_sec_r;
    ts_ns_nxt        = ts_ns_r;
    wait_valid_nxt   = wait_valid_r;
    wait_good_nxt    = wait_good_r;
    wait_verdict_nxt = wait_verdict_r;
    wait_accept_nxt  = wait_accept_r;
    wait_sec_nxt     = wait_sec_r;
    wait_ns_nxt      = wait_ns_r;
    new_head         = 1'b0;
    end_lost         = 1'b0;
    newest_verdict   = 1'b0;

    // oldest waiting end moves up
    if (advance) begin
      open_nxt        = 1'b1;
      good_nxt        = wait_good_r[0];
      got_verdict_nxt = wait_verdict_r[0];
      accept_nxt      = wait_accept_r[0];
      ts_sec_nxt      = wait_sec_r[0];
      ts_ns_nxt       = wait_ns_r[0];
      new_head        = 1'b1;
      for (int i = 0; i < WAIT_N - 1; i++) begin
        wait_valid_nxt[i]   = wait_valid_r[i+1];
        wait_good_nxt[i]    = wait_good_r[i+1];
        wait_verdict_nxt[i] = wait_verdict_r[i+1];
        wait_accept_nxt[i]  = wait_accept_r[i+1];
        wait_sec_nxt[i]     = wait_sec_r[i+1];
        wait_ns_nxt[i]      = wait_ns_r[i+1];
      end
      wait_valid_nxt[WAIT_N-1] = 1'b0;
    end

    // new frame end
    if (i_end_valid) begin
      if (!open_nxt) begin
        open_nxt        = 1'b1;
        good_nxt        = i_end_good;
        got_verdict_nxt = 1'b0;
        ts_sec_nxt      = i_end_ts.sec[31:0];
        ts_ns_nxt       = i_end_ts.ns;
        new_head        = 1'b1;
      end else begin
        // set until a free slot takes the end
        end_lost = 1'b1;
        for (int i = 0; i < WAIT_N; i++) begin
          if (end_lost && !wait_valid_nxt[i]) begin
            wait_valid_nxt[i]   = 1'b1;
            wait_good_nxt[i]    = i_end_good;
            wait_verdict_nxt[i] = 1'b0;
            wait_sec_nxt[i]     = i_end_ts.sec[31:0];
            wait_ns_nxt[i]      = i_end_ts.ns;
            end_lost            = 1'b0;
          end
        end
      end
    end

    // a verdict belongs to the newest frame end
    newest = '0;
    for (int i = 0; i < WAIT_N; i++) begin
      if (wait_valid_nxt[i]) newest = WAIT_AW'(i);
    end
    if (i_verdict_valid) begin
      if (wait_valid_nxt == '0) begin
        newest_verdict  = got_verdict_nxt;
        got_verdict_nxt = 1'b1;
        accept_nxt      = i_verdict_accept;
      end else begin
        newest_verdict           = wait_verdict_nxt[newest];
        wait_verdict_nxt[newest] = 1'b1;
        wait_accept_nxt[newest]  = i_verdict_accept;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r         <= 1'b0;
      got_verdict_r  <= 1'b0;
      accept_r       <= 1'b0;
      got_walk_r     <= 1'b0;
      calc_done_r    <= 1'b0;
      good_r         <= 1'b0;
      abort_r        <= 1'b0;
      subscribed_r   <= 1'b0;
      wait_valid_r   <= '0;
      wait_good_r    <= '0;
      wait_verdict_r <= '0;
      wait_accept_r  <= '0;
    end else begin
      open_r         <= open_nxt;
      good_r         <= good_nxt;
      got_verdict_r  <= got_verdict_nxt;
      accept_r       <= accept_nxt;
      wait_valid_r   <= wait_valid_nxt;
      wait_good_r    <= wait_good_nxt;
      wait_verdict_r <= wait_verdict_nxt;
      wait_accept_r  <= wait_accept_nxt;

      if (new_head) begin
        got_walk_r  <= 1'b0;
        calc_done_r <= 1'b0;
        abort_r     <= 1'b0;
      end else begin
        if (i_result.valid) begin
          got_walk_r   <= 1'b1;
          subscribed_r <= i_result.subscribed;
          abort_r      <= i_busy && (i_busy_sub == i_result.sub);
        end else if (got_walk_r && busy_hit) begin
          abort_r <= 1'b1;
        end
        calc_done_r <= got_walk_r && !i_result.valid;
      end
    end
  end

  // time stamps only matter while their record is valid
  always_ff @(posedge i_clk) begin
    ts_sec_r   <= ts_sec_nxt;
    ts_ns_r    <= ts_ns_nxt;
    wait_sec_r <= wait_sec_nxt;
    wait_ns_r  <= wait_ns_nxt;
  end

  assign o_op = '{
          sub: sub_r,
          outcome: outcome_r,
          stnum: st_r,
          sqnum: sq_r,
          stnum_m1: st_m1_r,
          sqnum_m1: sq_m1_r,
          tal_us: tal_us_r,
          data: data_r,
          ts_sec: ts_sec_r,
          ts_ns: ts_ns_r
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the port spaces frame ends so that the waiting records never run out
  a_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !end_lost);

  a_wait_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wait_valid_r != '0) |-> open_r && ((wait_valid_r & (wait_valid_r + 1'b1)) == '0));

  a_verdict_for_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid |-> (open_r || wait_valid_r != '0) && !newest_verdict);

  a_result_for_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.valid |-> open_r && !got_walk_r && !new_head);

  // a request is held until granted unless a commit aborts it
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req && !i_gnt |=> o_req || busy_hit || abort_r);
`endif

endmodule
