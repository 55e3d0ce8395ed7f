// =============================================================================
// tbr_tx.sv : transmit path, publication and host frames to both LANs
// =============================================================================

module tbr_tx
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // configuration bus, window 6
    input  cfg_req_t i_cfg,
    output cfg_rsp_t o_cfg,

    input ptp_time_t i_ptp_time,

    // publication dispatch and cancel
    input  logic      i_dispatch_valid,
    output logic      o_dispatch_ready,
    input  dispatch_t i_dispatch,
    input  cancel_t   i_cancel,

    // host frames
    input  logic                   i_axis_tvalid,
    output logic                   o_axis_tready,
    input  logic [AXIS_DATA_W-1:0] i_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_axis_tkeep,
    input  logic                   i_axis_tlast,
    input  logic [AXIS_USER_W-1:0] i_axis_tuser,

    // GMII transmit, LAN A
    input  logic       i_gmii_tx_clk_a,
    input  logic       i_gmii_tx_rst_n_a,
    output logic [7:0] o_gmii_txd_a,
    output logic       o_gmii_tx_en_a,
    output logic       o_gmii_tx_er_a,

    // GMII transmit, LAN B
    input  logic       i_gmii_tx_clk_b,
    input  logic       i_gmii_tx_rst_n_b,
    output logic [7:0] o_gmii_txd_b,
    output logic       o_gmii_tx_en_b,
    output logic       o_gmii_tx_er_b,

    output logic o_irq
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam logic [PORT_N-1:0][3:0] LAN_IDS = {LAN_ID_B, LAN_ID_A};

  logic                                       even_r;
  cancel_t                                    cancel_r;
  logic      [          15:0]                 seq_r;
  logic                                       cancel_hit_r;

  // registers
  logic      [    PORT_N-1:0]                 lan_enable;
  logic      [    PORT_N-1:0][          15:0] phy_delay_ns;
  logic                                       stg_en;
  logic                                       stg_we;
  logic      [STG_ADDR_W-1:0]                 stg_addr;
  logic      [          31:0]                 stg_wdata;
  logic      [          31:0]                 stg_rdata;
  logic                                       commit;
  logic      [     PUB_W-1:0]                 commit_slot;
  logic                                       tpl_busy;
  logic                                       tpl_copying;
  logic                                       commit_done;

  // builder
  logic                                       build_busy;
  logic                                       tpl_rd_en;
  logic      [TPL_ADDR_W-1:0]                 tpl_rd_addr;
  logic      [          31:0]                 tpl_rdata;
  logic                                       build_seq_take;
  logic      [    PORT_N-1:0]                 exp_push;
  logic      [    FLEN_W-1:0]                 exp_push_length;
  logic      [     PUB_W-1:0]                 exp_push_pub;
  logic                                       exp_push_stale;
  logic      [    PORT_N-1:0][EXP_ADDR_W-1:0] exp_wr_ptr;
  logic      [    PORT_N-1:0][EXP_DESC_W-1:0] exp_tail;
  logic      [    PORT_N-1:0]                 exp_room;
  logic      [    PORT_N-1:0]                 exp_we;
  logic      [    PORT_N-1:0][EXP_ADDR_W-1:0] exp_addr;
  logic      [          63:0]                 exp_wdata;
  logic      [    PORT_N-1:0]                 build_active;
  logic      [    PORT_N-1:0][EXP_DESC_W-1:0] build_entry;
  logic      [WORD_IDX_W-1:0]                 build_words;
  logic      [    PORT_N-1:0]                 started;
  logic                                       ev_dispatch;
  logic                                       ev_dispatch_drop;
  logic                                       build_cancel_hit;
  logic                                       build_stopped;

  // host path
  logic                                       host_seq_take;
  logic      [    PORT_N-1:0]                 nrm_we;
  logic      [    PORT_N-1:0][NRM_ADDR_W-1:0] nrm_addr;
  logic      [          63:0]                 nrm_wdata;
  logic      [    PORT_N-1:0]                 nrm_push;
  nrm_desc_t                                  nrm_desc;
  logic      [    PORT_N-1:0][NRM_ADDR_W-1:0] nrm_wr_ptr;
  logic      [    PORT_N-1:0]                 nrm_room;
  logic                                       ev_host_frame;
  logic                                       ev_host_error;
  logic                                       ev_host_discard;

  // LANs
  logic      [    PORT_N-1:0]                 tx_clk;
  logic      [    PORT_N-1:0]                 tx_rst_n;
  logic      [    PORT_N-1:0][           7:0] txd;
  logic      [    PORT_N-1:0]                 tx_en;
  logic      [    PORT_N-1:0]                 tx_er;
  logic      [    PORT_N-1:0]                 up;
  logic      [    PORT_N-1:0]                 clk_alive;
  logic      [    PORT_N-1:0]                 ev_down;
  logic      [    PORT_N-1:0]                 lane_cancel_hit;
  logic      [    PORT_N-1:0]                 ev_sent;
  logic      [    PORT_N-1:0]                 ev_fragment;
  logic      [    PORT_N-1:0]                 ev_underrun;
  logic      [    PORT_N-1:0]                 frame_ts_req;
  logic      [    PORT_N-1:0][  TS_TAG_W-1:0] frame_tag;

  // stamps
  logic      [    PORT_N-1:0]                 ts_pop;
  logic      [    PORT_N-1:0]                 ts_pop_valid;
  logic      [    PORT_N-1:0]                 ts_pop_lost;
  stamp_t    [    PORT_N-1:0]                 ts_pop_data;
  logic      [    PORT_N-1:0]                 ts_not_empty;
  logic      [    PORT_N-1:0]                 ts_lost;
  logic      [    PORT_N-1:0]                 last_valid;
  tstamp_t   [    PORT_N-1:0]                 last_stamp;

  // ===========================================================================
  // Buffer slots, cancel and sequence
  // ===========================================================================

  // writers own the even cycles of the LAN buffers, readers the odd ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) even_r <= 1'b1;
    else even_r <= !even_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cancel_r <= '0;
    else cancel_r <= i_cancel;
  end

  // one number per frame, the build first when both take in one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else begin
      seq_r <= seq_r + 16'(build_seq_take) + 16'(host_seq_take);
    end
  end

  // a cancel counts once, two cycles after it was presented
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cancel_hit_r <= 1'b0;
    else cancel_hit_r <= |lane_cancel_hit || build_cancel_hit;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  tbr_tx_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .o_cfg             (o_cfg),
      .o_lan_enable      (lan_enable),
      .o_phy_delay_ns    (phy_delay_ns),
      .i_up              (up),
      .i_clk_alive       (clk_alive),
      .o_stg_en          (stg_en),
      .o_stg_we          (stg_we),
      .o_stg_addr        (stg_addr),
      .o_stg_wdata       (stg_wdata),
      .i_stg_rdata       (stg_rdata),
      .o_commit          (commit),
      .o_commit_slot     (commit_slot),
      .i_tpl_busy        (tpl_busy),
      .i_tpl_copying     (tpl_copying),
      .i_commit_done     (commit_done),
      .o_ts_pop          (ts_pop),
      .i_ts_pop_valid    (ts_pop_valid),
      .i_ts_pop_lost     (ts_pop_lost),
      .i_ts_pop_data     (ts_pop_data),
      .i_ts_not_empty    (ts_not_empty),
      .i_ts_lost         (ts_lost),
      .i_last_valid      (last_valid),
      .i_last            (last_stamp),
      .i_ev_sent         (ev_sent),
      .i_ev_fragment     (ev_fragment),
      .i_ev_underrun     (ev_underrun),
      .i_ev_down         (ev_down),
      .i_ev_host_error   (ev_host_error),
      .i_ev_host_discard (ev_host_discard),
      .i_ev_host_frame   (ev_host_frame),
      .i_ev_cancel       (cancel_hit_r || build_stopped),
      .i_ev_dispatch_drop(ev_dispatch_drop),
      .i_ev_dispatch     (ev_dispatch),
      .o_irq             (o_irq)
  );

  // ===========================================================================
  // Templates and builder
  // ===========================================================================

  tbr_tx_template u_template (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stg_en        (stg_en),
      .i_stg_we        (stg_we),
      .i_stg_addr      (stg_addr),
      .i_stg_wdata     (stg_wdata),
      .o_stg_rdata     (stg_rdata),
      .i_commit        (commit),
      .i_commit_slot   (commit_slot),
      .o_busy          (tpl_busy),
      .o_copying       (tpl_copying),
      .o_done          (commit_done),
      .i_build_busy    (build_busy),
      .i_dispatch_valid(i_dispatch_valid),
      .i_rd_en         (tpl_rd_en),
      .i_rd_addr       (tpl_rd_addr),
      .o_rd_data       (tpl_rdata)
  );

  tbr_tx_builder u_builder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_even          (even_r),
      .i_dispatch_valid(i_dispatch_valid),
      .o_dispatch_ready(o_dispatch_ready),
      .i_dispatch      (i_dispatch),
      .i_cancel_r      (cancel_r),
      .i_copy_busy     (tpl_copying),
      .i_up            (up),
      .i_exp_room      (exp_room),
      .o_busy          (build_busy),
      .o_tpl_rd_en     (tpl_rd_en),
      .o_tpl_rd_addr   (tpl_rd_addr),
      .i_tpl_rdata     (tpl_rdata),
      .o_seq_take      (build_seq_take),
      .i_seq           (seq_r),
      .o_push          (exp_push),
      .o_push_length   (exp_push_length),
      .o_push_pub      (exp_push_pub),
      .o_push_stale    (exp_push_stale),
      .i_exp_wr_ptr    (exp_wr_ptr),
      .i_exp_tail      (exp_tail),
      .o_exp_we        (exp_we),
      .o_exp_addr      (exp_addr),
      .o_exp_wdata     (exp_wdata),
      .o_build_active  (build_active),
      .o_build_entry   (build_entry),
      .o_build_words   (build_words),
      .i_started       (started),
      .o_accepted      (ev_dispatch),
      .o_dropped       (ev_dispatch_drop),
      .o_cancel_hit    (build_cancel_hit),
      .o_stopped       (build_stopped)
  );

  // ===========================================================================
  // Host frames
  // ===========================================================================

  tbr_tx_host u_host (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_even       (even_r),
      .i_axis_tvalid(i_axis_tvalid),
      .o_axis_tready(o_axis_tready),
      .i_axis_tdata (i_axis_tdata),
      .i_axis_tkeep (i_axis_tkeep),
      .i_axis_tlast (i_axis_tlast),
      .i_axis_tuser (i_axis_tuser),
      .i_up         (up),
      .i_nrm_room   (nrm_room),
      .i_nrm_wr_ptr (nrm_wr_ptr),
      .o_seq_take   (host_seq_take),
      .i_seq        (seq_r + 16'(build_seq_take)),
      .o_nrm_we     (nrm_we),
      .o_nrm_addr   (nrm_addr),
      .o_nrm_wdata  (nrm_wdata),
      .o_nrm_push   (nrm_push),
      .o_nrm_desc   (nrm_desc),
      .o_queued     (ev_host_frame),
      .o_error      (ev_host_error),
      .o_discard    (ev_host_discard)
  );

  // ===========================================================================
  // LANs
  // ===========================================================================

  assign tx_clk   = {i_gmii_tx_clk_b, i_gmii_tx_clk_a};
  assign tx_rst_n = {i_gmii_tx_rst_n_b, i_gmii_tx_rst_n_a};

  for (genvar lan = 0; lan < PORT_N; lan++) begin : g_lan
    logic     fifo_wr_rst_n;
    logic     fifo_wr_valid;
    tx_word_t fifo_wr_data;
    logic     fifo_wr_ready;
    logic     fifo_wr_flush;
    logic     fifo_rd_valid;
    tx_word_t fifo_rd_data;
    logic     fifo_rd_ready;
    logic     fifo_rd_flush;
    logic     queued;
    logic     req_toggle;
    logic     sfd_toggle;
    logic     underrun_toggle;
    logic     clk_toggle;
    logic     sfd;

    tbr_tx_lane #(
        .LAN_ID(LAN_IDS[lan])
    ) u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_even           (even_r),
        .i_enable         (lan_enable[lan]),
        .o_up             (up[lan]),
        .o_clk_alive      (clk_alive[lan]),
        .o_down           (ev_down[lan]),
        .i_req_toggle     (req_toggle),
        .i_sfd_toggle     (sfd_toggle),
        .i_underrun_toggle(underrun_toggle),
        .i_clk_toggle     (clk_toggle),
        .i_tx_rst_n       (tx_rst_n[lan]),
        .o_queued         (queued),
        .o_fifo_rst_n     (fifo_wr_rst_n),
        .o_fifo_valid     (fifo_wr_valid),
        .o_fifo_data      (fifo_wr_data),
        .i_fifo_ready     (fifo_wr_ready),
        .i_fifo_flush     (fifo_wr_flush),
        .i_cancel_r       (cancel_r),
        .o_cancel_hit     (lane_cancel_hit[lan]),
        .i_exp_push       (exp_push[lan]),
        .i_exp_push_length(exp_push_length),
        .i_exp_push_pub   (exp_push_pub),
        .i_exp_push_stale (exp_push_stale),
        .o_exp_wr_ptr     (exp_wr_ptr[lan]),
        .o_exp_tail       (exp_tail[lan]),
        .o_exp_room       (exp_room[lan]),
        .i_exp_we         (exp_we[lan]),
        .i_exp_addr       (exp_addr[lan]),
        .i_exp_wdata      (exp_wdata),
        .i_build_active   (build_active[lan]),
        .i_build_entry    (build_entry[lan]),
        .i_build_words    (build_words),
        .o_started        (started[lan]),
        .i_nrm_push       (nrm_push[lan]),
        .i_nrm_desc       (nrm_desc),
        .o_nrm_wr_ptr     (nrm_wr_ptr[lan]),
        .o_nrm_room       (nrm_room[lan]),
        .i_nrm_we         (nrm_we[lan]),
        .i_nrm_addr       (nrm_addr[lan]),
        .i_nrm_wdata      (nrm_wdata),
        .o_sfd            (sfd),
        .o_frame_ts_req   (frame_ts_req[lan]),
        .o_frame_tag      (frame_tag[lan]),
        .o_fragment       (ev_fragment[lan]),
        .o_underrun       (ev_underrun[lan])
    );

    assign ev_sent[lan] = sfd;

    tbr_async_fifo #(
        .WIDTH($bits(tx_word_t)),
        .DEPTH(TX_FIFO_DEPTH)
    ) u_fifo (
        .i_wr_clk  (i_clk),
        .i_wr_rst_n(fifo_wr_rst_n),
        .i_wr_valid(fifo_wr_valid),
        .i_wr_data (fifo_wr_data),
        .o_wr_ready(fifo_wr_ready),
        .o_wr_flush(fifo_wr_flush),
        .i_rd_clk  (tx_clk[lan]),
        .i_rd_rst_n(tx_rst_n[lan]),
        .o_rd_valid(fifo_rd_valid),
        .o_rd_data (fifo_rd_data),
        .i_rd_ready(fifo_rd_ready),
        .o_rd_flush(fifo_rd_flush)
    );

    tbr_tx_mac u_mac (
        .i_tx_clk         (tx_clk[lan]),
        .i_tx_rst_n       (tx_rst_n[lan]),
        .i_fifo_valid     (fifo_rd_valid),
        .i_fifo_data      (fifo_rd_data),
        .o_fifo_ready     (fifo_rd_ready),
        .i_fifo_flush     (fifo_rd_flush),
        .i_queued         (queued),
        .o_req_toggle     (req_toggle),
        .o_sfd_toggle     (sfd_toggle),
        .o_underrun_toggle(underrun_toggle),
        .o_clk_toggle     (clk_toggle),
        .o_txd            (txd[lan]),
        .o_tx_en          (tx_en[lan]),
        .o_tx_er          (tx_er[lan])
    );

    tbr_tx_stamp u_stamp (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_sfd         (sfd),
        .i_ts_req      (frame_ts_req[lan]),
        .i_tag         (frame_tag[lan]),
        .i_ptp_time    (i_ptp_time),
        .i_phy_delay_ns(phy_delay_ns[lan]),
        .o_last_valid  (last_valid[lan]),
        .o_last        (last_stamp[lan]),
        .i_pop         (ts_pop[lan]),
        .o_pop_valid   (ts_pop_valid[lan]),
        .o_pop_lost    (ts_pop_lost[lan]),
        .o_pop_data    (ts_pop_data[lan]),
        .o_not_empty   (ts_not_empty[lan]),
        .o_lost        (ts_lost[lan])
    );
  end

  assign o_gmii_txd_a   = txd[PORT_A];
  assign o_gmii_tx_en_a = tx_en[PORT_A];
  assign o_gmii_tx_er_a = tx_er[PORT_A];
  assign o_gmii_txd_b   = txd[PORT_B];
  assign o_gmii_tx_en_b = tx_en[PORT_B];
  assign o_gmii_tx_er_b = tx_er[PORT_B];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a dropped dispatch takes no sequence number
  a_no_seq_on_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_dispatch_drop |-> !build_seq_take);

  // the builder is busy while it pushes
  a_push_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (exp_push != '0) |-> !o_dispatch_ready);
`endif

endmodule
