// =============================================================================
// tx_stale_fv.sv : proof harness of cancel, express queue and choice
// =============================================================================

// tbr_tx runs at the proof size of its queues, with the registers, templates,
// host path, stamps, transmit FIFO, transmitter and buffer RAMs replaced by
// free outputs (tx_stubs.sv). The publisher is replaced by an environment that
// keeps the rules proven of tbr_gpub_core in gpub_core_stale.sby:
//   * an event of a publication issued in cycle e makes o_cancel name it in
//     cycle e+1, and any other cancel is free (a disable);
//   * an offered dispatch carries the stNum of the latest event issued
//     before its cycle;
//   * an offered dispatch stays stable until ready, or is withdrawn in the
//     cycle of a cancel of its publication, and nothing of a publication is
//     offered in the cycle of its cancel.
// One publication is watched.
module tx_stale_fv
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input logic                         clk,
    input logic    [         PUB_W-1:0] watched,
    input logic                         event_watched,
    input cancel_t                      cancel_free,
    input logic                         dispatch_valid,
    input logic    [         PUB_W-1:0] dispatch_pub,
    input logic    [               1:0] dispatch_lans,
    input logic    [TEMPLATE_LEN_W-1:0] dispatch_length
);

  // The transmitter starts a preamble at most once in 20 byte times (preamble
  // and gap), 92 core cycles, so each LAN starts at most one frame within the
  // depth of the proof.
  localparam int unsigned START_GAP = 92;
  localparam int unsigned AGE_W = 7;
  localparam int unsigned HIST_N = 3;

  // ===========================================================================
  // Reset and DUT
  // ===========================================================================

  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // the watched publication is free but fixed
  logic [PUB_W-1:0] watched_r;

  always_ff @(posedge clk) watched_r <= watched;

  always_comb begin
    if (!init) assume (watched == watched_r);
  end

  logic      dispatch_ready;
  dispatch_t dispatch;
  cancel_t   cancel;

  tbr_tx u_tx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            ('0),
      .o_cfg            (),
      .i_ptp_time       ('0),
      .i_dispatch_valid (dispatch_valid),
      .o_dispatch_ready (dispatch_ready),
      .i_dispatch       (dispatch),
      .i_cancel         (cancel),
      .i_axis_tvalid    (1'b0),
      .o_axis_tready    (),
      .i_axis_tdata     ('0),
      .i_axis_tkeep     ('0),
      .i_axis_tlast     (1'b0),
      .i_axis_tuser     ('0),
      .i_gmii_tx_clk_a  (clk),
      .i_gmii_tx_rst_n_a(rst_n),
      .o_gmii_txd_a     (),
      .o_gmii_tx_en_a   (),
      .o_gmii_tx_er_a   (),
      .i_gmii_tx_clk_b  (clk),
      .i_gmii_tx_rst_n_b(rst_n),
      .o_gmii_txd_b     (),
      .o_gmii_tx_en_b   (),
      .o_gmii_tx_er_b   (),
      .o_irq            ()
  );

  // ===========================================================================
  // Publisher environment
  // ===========================================================================

  logic      event_r = 1'b0;
  logic      offer_wait_r = 1'b0;
  dispatch_t offer_r;

  always_ff @(posedge clk) begin
    event_r      <= rst_n && event_watched;
    offer_wait_r <= rst_n && dispatch_valid && !dispatch_ready;
    offer_r      <= dispatch;
  end

  // Only the publication, LANs and length of a dispatch reach the choice; the
  // other fields are data of the frame and are held at zero. An offered
  // dispatch of the watched publication carries its latest state, so the
  // harness counts states by events instead of reading stNum.
  always_comb begin
    dispatch        = '0;
    dispatch.pub    = dispatch_pub;
    dispatch.lans   = dispatch_lans;
    dispatch.length = dispatch_length;
  end

  always_comb begin
    cancel = event_r ? '{valid: 1'b1, pub: watched} : cancel_free;
    if (!rst_n) assume (!dispatch_valid && !cancel_free.valid && !event_watched);
    if (dispatch_valid && cancel.valid) assume (dispatch.pub != cancel.pub);
    if (offer_wait_r) begin
      assume ((dispatch_valid && dispatch == offer_r) ||
              (!dispatch_valid && cancel.valid && cancel.pub == offer_r.pub));
    end
  end

  // ===========================================================================
  // Ages of the watched events and of the next-frame requests
  // ===========================================================================

  // cycles since each of the last HIST_N events of the watched publication,
  // newest first
  logic [AGE_W-1:0] event_age[HIST_N];

  always_ff @(posedge clk) begin
    for (int h = 0; h < HIST_N; h++) begin
      if (!rst_n) event_age[h] <= '1;
      else if (event_watched) event_age[h] <= (h == 0) ? '0 : event_age[h-1] + 1'b1;
      else if (event_age[h] != '1) event_age[h] <= event_age[h] + 1'b1;
    end
  end

  // a toggle of the request flag marks the cycle in which TX_EN rises
  logic [PORT_N-1:0]            request;
  logic [PORT_N-1:0]            request_prev_r = '0;
  logic [PORT_N-1:0][AGE_W-1:0] start_age_r;

  assign request = {u_tx.g_lan[1].req_toggle, u_tx.g_lan[0].req_toggle};

  always_ff @(posedge clk) begin
    request_prev_r <= request;
    for (int lan = 0; lan < PORT_N; lan++) begin
      if (init) start_age_r[lan] <= '1;
      else if (request[lan] != request_prev_r[lan]) start_age_r[lan] <= '0;
      else if (start_age_r[lan] != '1) start_age_r[lan] <= start_age_r[lan] + 1'b1;
    end
  end

  // the transmitters leave reset with the flag low, as the synchronizers do
  always_comb begin
    if (init) assume (request == '0);
    for (int lan = 0; lan < PORT_N; lan++) begin
      if (request[lan] != request_prev_r[lan]) assume (start_age_r[lan] >= AGE_W'(START_GAP));
    end
  end

  // ===========================================================================
  // States behind the latest of the build and of every express descriptor
  // ===========================================================================

  // Counts saturate at HIST_N + 1. A dispatch accepted in the issue cycle of
  // an event carries the state that the event replaces.
  localparam int unsigned BEHIND_W = $clog2(HIST_N + 2);
  localparam logic [BEHIND_W-1:0] BEHIND_MAX = BEHIND_W'(HIST_N + 1);

  function automatic logic [BEHIND_W-1:0] older(input logic [BEHIND_W-1:0] behind,
                                                input logic step);
    return (step && behind != BEHIND_MAX) ? behind + 1'b1 : behind;
  endfunction

  logic [  PORT_N-1:0]                 push;
  logic [  PORT_N-1:0][EXP_DESC_W-1:0] push_entry;
  logic [  PORT_N-1:0]                 take;
  logic [  PORT_N-1:0][EXP_DESC_W-1:0] take_entry;
  logic [  PORT_N-1:0][     PUB_W-1:0] take_pub;
  logic [BEHIND_W-1:0]                 build_behind_r;
  logic [BEHIND_W-1:0]                 entry_behind_r [PORT_N][EXP_DESC_N];
  logic [  PORT_N-1:0][  BEHIND_W-1:0] behind;

  for (genvar lan = 0; lan < PORT_N; lan++) begin : g_watch
    assign push[lan] = u_tx.g_lan[lan].u_lane.u_exp_queue.push_ok;
    assign push_entry[lan] = u_tx.g_lan[lan].u_lane.u_exp_queue.tail_idx;
    assign take[lan] = u_tx.g_lan[lan].u_lane.exp_take;
    assign take_entry[lan] = u_tx.g_lan[lan].u_lane.exp_entry;
    assign take_pub[lan] = u_tx.g_lan[lan].u_lane.u_exp_queue.pub_r[take_entry[lan]];
    assign behind[lan] = entry_behind_r[lan][take_entry[lan]];
  end

  always_ff @(posedge clk) begin
    if (u_tx.u_builder.accept) build_behind_r <= BEHIND_W'(event_watched);
    else build_behind_r <= older(build_behind_r, event_watched);
    for (int lan = 0; lan < PORT_N; lan++) begin
      for (int e = 0; e < EXP_DESC_N; e++) begin
        if (push[lan] && push_entry[lan] == EXP_DESC_W'(e)) begin
          entry_behind_r[lan][e] <= older(build_behind_r, event_watched);
        end else begin
          entry_behind_r[lan][e] <= older(entry_behind_r[lan][e], event_watched);
        end
      end
    end
  end

  // ===========================================================================
  // No copy of an old state starts after its successor's event
  // ===========================================================================

  // A descriptor of the watched publication n states behind the latest was
  // replaced by event n-1 of the history (0 the newest). Its frame may be
  // taken only if the transmitter started it in a cycle before that event was
  // issued. A descriptor more than HIST_N states behind is never taken.
`ifdef CHECK_STALE
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int lan = 0; lan < PORT_N; lan++) begin
        if (take[lan] && take_pub[lan] == watched && behind[lan] != '0) begin
          assert (behind[lan] <= BEHIND_W'(HIST_N));
          for (int h = 0; h < HIST_N; h++) begin
            if (behind[lan] == BEHIND_W'(h + 1)) assert (start_age_r[lan] > event_age[h]);
          end
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Reachability within the depth of the bounded proof
  // ===========================================================================

`ifdef CHECK_REACH
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a copy of the old state is taken after the event, its frame started before it
      cover (take[0] && take_pub[0] == watched && behind[0] == BEHIND_W'(1));
      // a build stopped by a cancel
      cover (u_tx.u_builder.stop);
      // both LANs take the same copy
      cover (take[1] && take_pub[1] == watched && event_age[0] != '1);
    end
  end
`endif

endmodule
