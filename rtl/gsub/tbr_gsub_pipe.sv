// =============================================================================
// tbr_gsub_pipe.sv : commit pipeline and supervision state
// =============================================================================

module tbr_gsub_pipe
  import tbr_pkg::*;
  import tbr_gsub_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_init_done,
    input logic [US_W-1:0] i_now_us,
    input logic [    31:0] i_ptp_sec,
    input logic [NS_W-1:0] i_ptp_ns,

    // frame operations of both ports
    input  logic      [PORT_N-1:0] i_frame_req,
    input  frame_op_t [PORT_N-1:0] i_frame_op,
    output logic      [PORT_N-1:0] o_frame_gnt,

    // configuration commit
    input  logic             i_config_req,
    input  logic [SUB_W-1:0] i_config_sub,
    output logic             o_config_gnt,
    output logic             o_config_done,

    // deadline check from the wheel, answered in the cycle after the grant
    input  logic             i_check_req,
    input  logic [SUB_W-1:0] i_check_sub,
    input  logic [ US_W-1:0] i_check_us,
    output logic             o_check_gnt,
    output logic             o_check_ret,
    output logic [SUB_W-1:0] o_check_ret_sub,
    output logic             o_check_keep,

    // wheel insert
    output logic              o_insert_valid,
    output logic [ SUB_W-1:0] o_insert_sub,
    output logic [SLOT_W-1:0] o_insert_slot,

    // change events and counters
    output logic               o_event_valid,
    output event_t             o_event,
    output logic   [CNT_N-1:0] o_count_inc,

    // stNum and sqNum for the registers, data in the cycle after the grant
    input  logic             i_host_req,
    input  logic [SUB_W-1:0] i_host_sub,
    output logic             o_host_gnt,
    output logic [     31:0] o_host_stnum,
    output logic [     31:0] o_host_sqnum,

    // supervision state
    output logic [SUB_N-1:0][ MEMBER_N-1:0] o_data,
    output logic [SUB_N-1:0][QUALITY_W-1:0] o_quality,
    output logic [SUB_N-1:0]                o_known,
    output logic [SUB_N-1:0]                o_sched
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    op_kind_e         kind;
    logic [SUB_W-1:0] sub;
    frame_op_t        frame;
    logic [US_W-1:0]  check_us;
  } c1_t;

  typedef struct packed {
    logic                valid;
    op_kind_e            kind;
    logic [SUB_W-1:0]    sub;
    outcome_e            outcome;
    logic                commit;
    logic                oos;
    logic                due;
    logic                touch;
    logic [31:0]         stnum;
    logic [31:0]         sqnum;
    logic [US_W-1:0]     deadline;
    logic [MEMBER_N-1:0] data;
    logic [31:0]         ts_sec;
    logic [NS_W-1:0]     ts_ns;
  } c2_t;

  c1_t                                 c1_r;
  c2_t                                 c2_r;
  logic                                c3_valid_r;
  logic                                c3_touch_r;
  logic [    SUB_W-1:0]                c3_sub_r;

  // old state of the operation, read in stage 1
  logic [    SUB_N-1:0]                c1_sel_r;
  logic [ MEMBER_N-1:0]                c2_old_data_r;
  logic [QUALITY_W-1:0]                c2_old_quality_r;

  // ===========================================================================
  // Supervision state in flops
  // ===========================================================================

  logic [    SUB_N-1:0][ MEMBER_N-1:0] data_r;
  logic [    SUB_N-1:0][QUALITY_W-1:0] quality_r;
  logic [    SUB_N-1:0]                known_r;
  logic [    SUB_N-1:0]                sched_r;

  assign o_data    = data_r;
  assign o_quality = quality_r;
  assign o_known   = known_r;
  assign o_sched   = sched_r;

  // ===========================================================================
  // Stage 0: arbitration, RAM reads
  // ===========================================================================

  logic      [PORT_N-1:0] frame_ok;
  logic                   gnt_a;
  logic                   gnt_b;
  logic                   gnt_config;
  logic                   gnt_check;
  frame_op_t              frame_sel;
  logic                   sq_read;
  logic                   sq_rd_en;
  logic      [ SUB_W-1:0] sq_rd_addr;
  logic      [      63:0] sq_rd_data;
  logic                   sq_wr_en;
  logic      [  US_W-1:0] dl_rd_data;
  logic                   dl_wr_en;

  // frame commits insert into the wheel, so they wait for its clear
  assign frame_ok     = i_init_done ? i_frame_req : '0;
  assign gnt_a        = frame_ok[PORT_A];
  assign gnt_b        = frame_ok[PORT_B] && !frame_ok[PORT_A];
  assign gnt_config   = i_config_req && (frame_ok == '0);
  assign gnt_check    = i_check_req && (frame_ok == '0) && !i_config_req;
  assign o_frame_gnt  = {gnt_b, gnt_a};
  assign o_config_gnt = gnt_config;
  assign o_check_gnt  = gnt_check;
  assign frame_sel    = gnt_a ? i_frame_op[PORT_A] : i_frame_op[PORT_B];

  // A status read waits while a frame or configuration is in stage 1, because
  // that stage has already set the state-known flag but neither the RAM
  // read below nor the quality would show the rest of the operation.
  assign sq_read      = (gnt_a || gnt_b) && (frame_sel.outcome == OUT_GOOD);
  assign o_host_gnt   = i_host_req && !sq_read && !(c1_r.valid && c1_r.kind != OP_CHECK);
  assign sq_rd_en     = sq_read || o_host_gnt;
  assign sq_rd_addr   = sq_read ? frame_sel.sub : i_host_sub;

  assign o_host_stnum = sq_rd_data[63:32];
  assign o_host_sqnum = sq_rd_data[31:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_r.valid <= 1'b0;
    end else begin
      c1_r.valid <= gnt_a || gnt_b || gnt_config || gnt_check;
    end
  end

  // The state read of stage 1 takes a one-hot select decoded here, so its
  // wide multiplexer does not wait for a decode of c1_r.sub.
  logic [SUB_W-1:0] c0_sub;

  always_comb begin
    if (gnt_a || gnt_b) c0_sub = frame_sel.sub;
    else if (gnt_config) c0_sub = i_config_sub;
    else c0_sub = i_check_sub;
  end

  always_ff @(posedge i_clk) begin
    c1_r.frame    <= frame_sel;
    c1_r.check_us <= i_check_us;
    c1_r.sub      <= c0_sub;
    c1_sel_r      <= SUB_N'(1) << c0_sub;
    if (gnt_a || gnt_b) c1_r.kind <= OP_FRAME;
    else if (gnt_config) c1_r.kind <= OP_CONFIG;
    else c1_r.kind <= OP_CHECK;
  end

  // ===========================================================================
  // Stage 1: compare
  // ===========================================================================

  logic            c1_frame;
  logic            c1_good;
  logic [    31:0] last_st;
  logic [    31:0] last_sq;
  logic            known;
  logic            st_same;
  logic            sq_same;
  logic            st_next;
  logic            sq_next;
  logic            repeat_pair;
  logic            in_seq;
  logic            commit;
  logic [US_W-1:0] deadline_new;
  logic            sched;
  logic            cancel;
  logic [US_W-1:0] dl_diff;
  logic            slot_match;
  logic            reached;
  logic            due;

  assign c1_frame = c1_r.valid && (c1_r.kind == OP_FRAME);
  assign c1_good  = c1_frame && (c1_r.frame.outcome == OUT_GOOD);

  // the frame one stage ahead wrote its pair in the cycle this one read it
  always_comb begin
    if (c2_r.valid && c2_r.kind == OP_FRAME && c2_r.outcome == OUT_GOOD && c2_r.sub == c1_r.sub) begin
      last_st = c2_r.stnum;
      last_sq = c2_r.sqnum;
    end else begin
      last_st = sq_rd_data[63:32];
      last_sq = sq_rd_data[31:0];
    end
  end

  assign known = known_r[c1_r.sub];
  assign st_same = (c1_r.frame.stnum == last_st);
  assign sq_same = (c1_r.frame.sqnum == last_sq);
  assign st_next = (c1_r.frame.stnum_m1 == last_st) || (c1_r.frame.stnum == 32'd1 && last_st == '1);
  assign sq_next = (c1_r.frame.sqnum_m1 == last_sq) || (c1_r.frame.sqnum == 32'd1 && last_sq == '1);
  assign repeat_pair = known && st_same && sq_same;
  assign in_seq = (st_same && sq_next) || (st_next && c1_r.frame.sqnum == '0);
  assign commit = !repeat_pair;
  assign deadline_new = i_now_us + US_W'(c1_r.frame.tal_us);

  assign sq_wr_en = c1_good;

  // a deadline check behind an operation that moved the deadline is void
  assign sched = sched_r[c1_r.sub];
  assign cancel     = (c2_r.valid && c2_r.touch && c2_r.sub == c1_r.sub)
                      || (c3_valid_r && c3_touch_r && c3_sub_r == c1_r.sub);
  assign dl_diff = c1_r.check_us - dl_rd_data;
  assign slot_match = (dl_rd_data[SLOT_W-1:0] == c1_r.check_us[SLOT_W-1:0]);
  assign reached = !dl_diff[US_W-1];
  assign due = !cancel && sched && slot_match && reached;

  assign o_check_ret = c1_r.valid && (c1_r.kind == OP_CHECK);
  assign o_check_ret_sub = c1_r.sub;
  assign o_check_keep = cancel || (sched && slot_match && !reached);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r    <= '0;
      c2_r.valid <= 1'b0;
    end else begin
      if (c1_good) known_r[c1_r.sub] <= 1'b1;
      if (c1_r.valid && c1_r.kind == OP_CONFIG) known_r[c1_r.sub] <= 1'b0;
      c2_r.valid <= c1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_r.kind     <= c1_r.kind;
    c2_r.sub      <= c1_r.sub;
    c2_r.outcome  <= c1_r.frame.outcome;
    c2_r.commit   <= commit;
    c2_r.oos      <= known && !in_seq;
    c2_r.due      <= due;
    c2_r.touch    <= (c1_good && commit) || (c1_r.kind == OP_CONFIG);
    c2_r.stnum    <= c1_r.frame.stnum;
    c2_r.sqnum    <= c1_r.frame.sqnum;
    c2_r.deadline <= deadline_new;
    c2_r.data     <= c1_r.frame.data;
    c2_r.ts_sec   <= c1_r.frame.ts_sec;
    c2_r.ts_ns    <= c1_r.frame.ts_ns;
  end

  // ===========================================================================
  // Stage 2: apply
  // ===========================================================================

  logic                   c2_commit;
  logic                   c2_expire;
  logic                   c2_config;
  logic                   c2_write;
  logic   [ MEMBER_N-1:0] old_data;
  logic   [QUALITY_W-1:0] old_quality;
  logic   [ MEMBER_N-1:0] new_data;
  logic   [QUALITY_W-1:0] new_quality;
  cause_e                 cause;

  assign c2_commit = c2_r.valid && c2_r.kind == OP_FRAME && c2_r.outcome == OUT_GOOD && c2_r.commit;
  assign c2_expire = c2_r.valid && c2_r.kind == OP_CHECK && c2_r.due;
  assign c2_config = c2_r.valid && c2_r.kind == OP_CONFIG;
  assign c2_write = c2_commit || c2_expire || c2_config;
  assign old_data = c2_old_data_r;
  assign old_quality = c2_old_quality_r;

  always_comb begin
    new_data    = old_data;
    new_quality = old_quality;
    cause       = CAUSE_FRAME;
    if (c2_commit) begin
      new_data             = c2_r.data;
      new_quality          = '0;
      new_quality[Q_VALID] = 1'b1;
      new_quality[Q_OOS]   = c2_r.oos;
    end else if (c2_expire) begin
      new_quality[Q_VALID]   = 1'b0;
      new_quality[Q_EXPIRED] = 1'b1;
      cause                  = CAUSE_EXPIRY;
    end else if (c2_config) begin
      new_data    = '0;
      new_quality = '0;
      cause       = CAUSE_CONFIG;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r     <= '0;
      quality_r  <= '0;
      sched_r    <= '0;
      c3_valid_r <= 1'b0;
      c3_touch_r <= 1'b0;
      c3_sub_r   <= '0;
    end else begin
      if (c2_write) begin
        data_r[c2_r.sub]    <= new_data;
        quality_r[c2_r.sub] <= new_quality;
        sched_r[c2_r.sub]   <= c2_commit;
      end
      c3_valid_r <= c2_r.valid;
      c3_touch_r <= c2_r.touch;
      c3_sub_r   <= c2_r.sub;
    end
  end

  // ===========================================================================
  // Stage 1: state read for stage 2
  // ===========================================================================

  // Stage 2 writes the state of its own operation at the end of the cycle in
  // which stage 1 reads, so a read of the same subscription takes that write.
  logic                 read_fwd;
  logic [ MEMBER_N-1:0] read_data;
  logic [QUALITY_W-1:0] read_quality;

  always_comb begin
    read_data    = '0;
    read_quality = '0;
    for (int sub = 0; sub < SUB_N; sub++) begin
      read_data |= data_r[sub] & {MEMBER_N{c1_sel_r[sub]}};
      read_quality |= quality_r[sub] & {QUALITY_W{c1_sel_r[sub]}};
    end
  end

  assign read_fwd = c2_write && (c2_r.sub == c1_r.sub);

  always_ff @(posedge i_clk) begin
    c2_old_data_r    <= read_fwd ? new_data : read_data;
    c2_old_quality_r <= read_fwd ? new_quality : read_quality;
  end

  assign dl_wr_en = c2_commit;
  assign o_insert_valid = c2_commit;
  assign o_insert_sub = c2_r.sub;
  assign o_insert_slot = c2_r.deadline[SLOT_W-1:0];
  assign o_config_done = c2_config;

  assign o_event_valid = c2_write && (new_data != old_data || new_quality != old_quality);
  assign o_event = '{
          ts_sec: (c2_r.kind == OP_FRAME) ? c2_r.ts_sec : i_ptp_sec,
          ts_ns: (c2_r.kind == OP_FRAME) ? c2_r.ts_ns : i_ptp_ns,
          data: new_data,
          quality: new_quality,
          cause: cause,
          sub: c2_r.sub
      };

  always_comb begin
    o_count_inc = '0;
    o_count_inc[CNT_MALFORMED] = c2_r.valid && c2_r.kind == OP_FRAME
                                 && c2_r.outcome == OUT_MALFORMED;
    o_count_inc[CNT_CUTOFF] = c2_r.valid && c2_r.kind == OP_FRAME && c2_r.outcome == OUT_CUT;
    o_count_inc[CNT_OVERRUN] = c2_r.valid && c2_r.kind == OP_FRAME && c2_r.outcome == OUT_OVERRUN;
    o_count_inc[CNT_OOS] = c2_commit && c2_r.oos;
    o_count_inc[CNT_EXPIRED] = c2_expire;
  end

  // ===========================================================================
  // Memories
  // ===========================================================================

  // last stNum and sqNum, written in stage 1
  tbr_ram_1r1w #(
      .DEPTH(SUB_N),
      .WIDTH(64)
  ) u_seq_ram (
      .i_clk    (i_clk),
      .i_wr_en  (sq_wr_en),
      .i_wr_addr(c1_r.sub),
      .i_wr_data({c1_r.frame.stnum, c1_r.frame.sqnum}),
      .i_rd_en  (sq_rd_en),
      .i_rd_addr(sq_rd_addr),
      .o_rd_data(sq_rd_data)
  );

  // deadlines, written in stage 2
  tbr_ram_1r1w #(
      .DEPTH(SUB_N),
      .WIDTH(US_W)
  ) u_deadline_ram (
      .i_clk    (i_clk),
      .i_wr_en  (dl_wr_en),
      .i_wr_addr(c2_r.sub),
      .i_wr_data(c2_r.deadline),
      .i_rd_en  (gnt_check),
      .i_rd_addr(i_check_sub),
      .o_rd_data(dl_rd_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {gnt_a, gnt_b, gnt_config, gnt_check}
  ));

  a_no_frame_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_init_done |-> !(gnt_a || gnt_b || gnt_check));

  // a running deadline belongs to a valid subscription
  a_sched_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c3_valid_r |-> (!sched_r[c3_sub_r] || quality_r[c3_sub_r][Q_VALID]));

  // valid and expired are never both set
  a_valid_xor_expired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c3_valid_r |-> !(quality_r[c3_sub_r][Q_VALID] && quality_r[c3_sub_r][Q_EXPIRED]));

  // a state is committed only with a known pair stored
  a_known_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_commit |-> known_r[c2_r.sub]);

  // the state read of stage 1 is the state that stage 2 sees
  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c1_r.valid |-> (c1_sel_r == SUB_N'(1) << c1_r.sub));

  a_old_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c2_r.valid |-> (c2_old_data_r == data_r[c2_r.sub] && c2_old_quality_r == quality_r[c2_r.sub]));

  a_ret_follows_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_check |=> o_check_ret);
`endif

endmodule
