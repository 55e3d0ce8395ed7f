// =============================================================================
// tbr_gsub.sv : GOOSE subscription supervision
// =============================================================================

module tbr_gsub
  import tbr_pkg::*;
  import tbr_gsub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_req_t i_cfg,
    output cfg_rsp_t o_cfg,

    // receive side of both ports
    input rx_word_t    [PORT_N-1:0] i_rx_word,
    input rx_end_t     [PORT_N-1:0] i_rx_end,
    input cls_result_t [PORT_N-1:0] i_cls,
    input dd_verdict_t [PORT_N-1:0] i_verdict,

    // time
    input ptp_time_t  i_ptp_time,
    input mono_time_t i_mono_time,
    input logic       i_tick_us,

    // protection outputs
    output logic [SUB_N-1:0][ MEMBER_N-1:0] o_sub_data,
    output logic [SUB_N-1:0][QUALITY_W-1:0] o_sub_quality,

    output logic o_irq
);

  // ===========================================================================
  // Internal buses
  // ===========================================================================

  logic         [  PORT_N-1:0][   SUB_W-1:0] lookup_sub;
  sub_cfg_t     [  PORT_N-1:0]               lookup_cfg;
  logic         [  PORT_N-1:0]               walk_mem_req;
  logic         [  PORT_N-1:0][MWORD_AW-1:0] walk_mem_addr;
  logic         [  PORT_N-1:0]               walk_mem_gnt;
  walk_result_t [  PORT_N-1:0]               walk_result;
  logic         [  PORT_N-1:0]               walk_result_ready;

  logic         [  PORT_N-1:0]               frame_req;
  frame_op_t    [  PORT_N-1:0]               frame_op;
  logic         [  PORT_N-1:0]               frame_gnt;

  logic                                      busy;
  logic         [   SUB_W-1:0]               busy_sub;
  logic                                      config_req;
  logic         [   SUB_W-1:0]               config_sub;
  logic                                      config_gnt;
  logic                                      config_done;

  logic                                      check_req;
  logic         [   SUB_W-1:0]               check_sub;
  logic         [    US_W-1:0]               check_us;
  logic                                      check_gnt;
  logic                                      check_ret;
  logic         [   SUB_W-1:0]               check_ret_sub;
  logic                                      check_keep;

  logic                                      insert_valid;
  logic         [   SUB_W-1:0]               insert_sub;
  logic         [  SLOT_W-1:0]               insert_slot;

  logic                                      event_valid;
  event_t                                    event_entry;
  logic         [   CNT_N-1:0]               count_inc;
  logic         [  PORT_N-1:0]               start_lost;

  logic                                      host_req;
  logic         [   SUB_W-1:0]               host_sub;
  logic                                      host_gnt;
  logic         [        31:0]               host_stnum;
  logic         [        31:0]               host_sqnum;

  logic         [   SUB_N-1:0]               known;
  logic         [   SUB_N-1:0]               sched;
  logic         [    US_W-1:0]               now_us;
  logic                                      init_done;

  logic                                      evq_rd_en;
  event_t                                    evq_head;
  logic                                      evq_pop;
  logic         [    EVQ_AW:0]               evq_count;
  logic                                      evq_overflow;
  logic                                      evq_overflow_clear;

  logic                                      mem_wr_en;
  logic         [MWORD_AW-1:0]               mem_wr_addr;
  logic         [ MWORD_W-1:0]               mem_wr_data;
  logic                                      regs_mem_req;
  logic         [MWORD_AW-1:0]               regs_mem_addr;
  logic                                      regs_mem_gnt;
  logic                                      mem_rd_en;
  logic         [MWORD_AW-1:0]               mem_rd_addr;
  logic         [ MWORD_W-1:0]               mem_rd_data;

  // ===========================================================================
  // Walkers and pending frames
  // ===========================================================================

  for (genvar port = 0; port < PORT_N; port++) begin : g_port
    tbr_gsub_walker u_walker (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_word         (i_rx_word[port]),
        .i_cls_valid    (i_cls[port].valid),
        .i_cls_sub_valid(i_cls[port].sub_valid),
        .i_cls_sub      (i_cls[port].sub),
        .o_cfg_sub      (lookup_sub[port]),
        .i_cfg          (lookup_cfg[port]),
        .o_mem_req      (walk_mem_req[port]),
        .o_mem_addr     (walk_mem_addr[port]),
        .i_mem_gnt      (walk_mem_gnt[port]),
        .i_mem_data     (mem_rd_data),
        .i_busy         (busy),
        .i_busy_sub     (busy_sub),
        .o_result       (walk_result[port]),
        .i_result_ready (walk_result_ready[port]),
        .o_start_lost   (start_lost[port])
    );

    tbr_gsub_pend u_pend (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_end_valid     (i_rx_end[port].valid),
        .i_end_good      (i_rx_end[port].status == '0),
        .i_end_ts        (i_rx_end[port].ts),
        .i_verdict_valid (i_verdict[port].valid),
        .i_verdict_accept(i_verdict[port].sub_accept),
        .i_result        (walk_result[port]),
        .i_busy          (busy),
        .i_busy_sub      (busy_sub),
        .o_req           (frame_req[port]),
        .o_op            (frame_op[port]),
        .i_gnt           (frame_gnt[port]),
        .o_result_ready  (walk_result_ready[port])
    );
  end

  // ===========================================================================
  // Member positions: port A, port B, then register loads
  // ===========================================================================

  assign walk_mem_gnt[PORT_A] = walk_mem_req[PORT_A];
  assign walk_mem_gnt[PORT_B] = walk_mem_req[PORT_B] && !walk_mem_req[PORT_A];
  assign regs_mem_gnt = regs_mem_req && (walk_mem_req == '0);
  assign mem_rd_en = (walk_mem_req != '0) || regs_mem_req;
  assign mem_rd_addr          = walk_mem_req[PORT_A] ? walk_mem_addr[PORT_A]
                              : walk_mem_req[PORT_B] ? walk_mem_addr[PORT_B] : regs_mem_addr;

  tbr_ram_1r1w #(
      .DEPTH(SUB_N * MWORD_N),
      .WIDTH(MWORD_W)
  ) u_member_ram (
      .i_clk    (i_clk),
      .i_wr_en  (mem_wr_en),
      .i_wr_addr(mem_wr_addr),
      .i_wr_data(mem_wr_data),
      .i_rd_en  (mem_rd_en),
      .i_rd_addr(mem_rd_addr),
      .o_rd_data(mem_rd_data)
  );

  // ===========================================================================
  // Commit pipeline, wheel and event queue
  // ===========================================================================

  tbr_gsub_pipe u_pipe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done),
      .i_now_us       (now_us),
      .i_ptp_sec      (i_ptp_time.sec[31:0]),
      .i_ptp_ns       (i_ptp_time.ns),
      .i_frame_req    (frame_req),
      .i_frame_op     (frame_op),
      .o_frame_gnt    (frame_gnt),
      .i_config_req   (config_req),
      .i_config_sub   (config_sub),
      .o_config_gnt   (config_gnt),
      .o_config_done  (config_done),
      .i_check_req    (check_req),
      .i_check_sub    (check_sub),
      .i_check_us     (check_us),
      .o_check_gnt    (check_gnt),
      .o_check_ret    (check_ret),
      .o_check_ret_sub(check_ret_sub),
      .o_check_keep   (check_keep),
      .o_insert_valid (insert_valid),
      .o_insert_sub   (insert_sub),
      .o_insert_slot  (insert_slot),
      .o_event_valid  (event_valid),
      .o_event        (event_entry),
      .o_count_inc    (count_inc),
      .i_host_req     (host_req),
      .i_host_sub     (host_sub),
      .o_host_gnt     (host_gnt),
      .o_host_stnum   (host_stnum),
      .o_host_sqnum   (host_sqnum),
      .o_data         (o_sub_data),
      .o_quality      (o_sub_quality),
      .o_known        (known),
      .o_sched        (sched)
  );

  tbr_gsub_wheel u_wheel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tick_us      (i_tick_us),
      .o_now_us       (now_us),
      .o_init_done    (init_done),
      .i_insert_valid (insert_valid),
      .i_insert_sub   (insert_sub),
      .i_insert_slot  (insert_slot),
      .o_check_req    (check_req),
      .o_check_sub    (check_sub),
      .o_check_us     (check_us),
      .i_check_gnt    (check_gnt),
      .i_check_ret    (check_ret),
      .i_check_ret_sub(check_ret_sub),
      .i_check_keep   (check_keep)
  );

  tbr_gsub_evq u_evq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push          (event_valid),
      .i_event         (event_entry),
      .i_rd_en         (evq_rd_en),
      .o_head          (evq_head),
      .i_pop           (evq_pop),
      .o_count         (evq_count),
      .o_overflow      (evq_overflow),
      .i_overflow_clear(evq_overflow_clear),
      .o_irq           (o_irq)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  tbr_gsub_regs u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .o_cfg               (o_cfg),
      .i_lookup_sub        (lookup_sub),
      .o_lookup_cfg        (lookup_cfg),
      .o_mem_wr_en         (mem_wr_en),
      .o_mem_wr_addr       (mem_wr_addr),
      .o_mem_wr_data       (mem_wr_data),
      .o_mem_rd_req        (regs_mem_req),
      .o_mem_rd_addr       (regs_mem_addr),
      .i_mem_rd_gnt        (regs_mem_gnt),
      .i_mem_rd_data       (mem_rd_data),
      .o_busy              (busy),
      .o_busy_sub          (busy_sub),
      .o_config_req        (config_req),
      .o_config_sub        (config_sub),
      .i_config_gnt        (config_gnt),
      .i_config_done       (config_done),
      .i_data              (o_sub_data),
      .i_quality           (o_sub_quality),
      .i_known             (known),
      .i_sched             (sched),
      .o_host_req          (host_req),
      .o_host_sub          (host_sub),
      .i_host_gnt          (host_gnt),
      .i_host_stnum        (host_stnum),
      .i_host_sqnum        (host_sqnum),
      .o_evq_rd_en         (evq_rd_en),
      .i_evq_head          (evq_head),
      .o_evq_pop           (evq_pop),
      .i_evq_count         (evq_count),
      .i_evq_overflow      (evq_overflow),
      .o_evq_overflow_clear(evq_overflow_clear),
      .i_count_inc         (count_inc),
      .i_start_lost        (start_lost),
      .i_now_us            (now_us)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_mem_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({walk_mem_gnt, regs_mem_gnt}));

  // one verdict per port follows each frame end, never with it
  for (genvar port = 0; port < PORT_N; port++) begin : g_port_sva
    a_verdict_after_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_end[port].valid |-> !i_verdict[port].valid);
  end
`endif

endmodule
