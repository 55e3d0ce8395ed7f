// =============================================================================
// tbr_gpub_sched.sv : state pipeline datapath, RAMs and next-copy schedule
// =============================================================================

module tbr_gpub_sched
  import tbr_pkg::*;
  import tbr_gpub_pkg::*;
#(
    parameter int unsigned PUB_COUNT = PUB_N,
    parameter int unsigned LEAD_NS   = 58,
    parameter int unsigned IDX_W     = $clog2(PUB_COUNT)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // issue (stage 0)
    input logic                      i_issue_valid,
    input op_e                       i_issue_op,
    input logic      [    IDX_W-1:0] i_issue_pub,
    input logic                      i_issue_nop,
    input logic      [MONO_NS_W-1:0] i_mono_ns,
    input ptp_time_t                 i_ptp_time,
    input logic      [         31:0] i_utc_offset,
    input logic      [   QUAL_W-1:0] i_quality,
    input logic      [         31:0] i_preset_stnum,
    input logic      [         31:0] i_preset_sqnum,

    // configuration commit
    input logic                 i_commit_valid,
    input logic     [IDX_W-1:0] i_commit_pub,
    input pub_cfg_t             i_commit_cfg,

    // stage 1: next copy of a dispatch, snapshot of a read
    output logic                   o_desc_valid,
    output dispatch_t              o_desc,
    output logic                   o_snap_valid,
    output pub_state_t             o_snap_state,
    output logic       [TAL_W-1:0] o_snap_tal,
    output pub_cfg_t               o_snap_cfg,

    // stage STAGE_STATE: leaf update
    output logic                 o_leaf_write,
    output logic [    IDX_W-1:0] o_leaf_pub,
    output logic                 o_leaf_active,
    output logic [MONO_NS_W-1:0] o_leaf_due,

    // stage STAGE_TAL: operation complete
    output logic             o_retire_valid,
    output op_e              o_retire_op,
    output logic [IDX_W-1:0] o_retire_pub
);

  localparam int unsigned CFG_W = $bits(pub_cfg_t);
  localparam int unsigned STATE_W = $bits(pub_state_t);
  localparam int unsigned HALF_W = MONO_NS_W / 2;
  localparam int unsigned RAM_ROW = 128;

  // a RAM that goes to macros must be a whole number of macro rows deep
  function automatic int unsigned ram_depth(input int unsigned width);
    if (PUB_COUNT * width <= 4096) return PUB_COUNT;
    return ((PUB_COUNT + RAM_ROW - 1) / RAM_ROW) * RAM_ROW;
  endfunction

  localparam int unsigned CFG_DEPTH = ram_depth(CFG_W);
  localparam int unsigned STATE_DEPTH = ram_depth(STATE_W);
  localparam int unsigned TAL_DEPTH = ram_depth(TAL_W);
  localparam int unsigned CFG_AW = $clog2(CFG_DEPTH);
  localparam int unsigned STATE_AW = $clog2(STATE_DEPTH);
  localparam int unsigned TAL_AW = $clog2(TAL_DEPTH);

  // ===========================================================================
  // Reset sweep
  // ===========================================================================

  logic [IDX_W:0] sweep_r;
  logic           sweeping;

  assign sweeping = (sweep_r != (IDX_W + 1)'(PUB_COUNT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sweep_r <= '0;
    else if (sweeping) sweep_r <= sweep_r + 1'b1;
  end

  assign o_init_done = !sweeping;

  // ===========================================================================
  // Stage pipeline control
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    op_e              op;
    logic [IDX_W-1:0] pub;
    logic             nop;
  } stage_t;

  stage_t stage_r[1:STAGE_TAL];
  logic   nop_1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= STAGE_TAL; s++) stage_r[s].valid <= 1'b0;
    end else begin
      stage_r[1].valid <= i_issue_valid;
      for (int s = 2; s <= STAGE_TAL; s++) stage_r[s].valid <= stage_r[s-1].valid;
    end
    stage_r[1].op  <= i_issue_op;
    stage_r[1].pub <= i_issue_pub;
    stage_r[1].nop <= i_issue_nop;
    for (int s = 2; s <= STAGE_TAL; s++) begin
      stage_r[s].op  <= stage_r[s-1].op;
      stage_r[s].pub <= stage_r[s-1].pub;
      stage_r[s].nop <= (s == 2) ? nop_1 : stage_r[s-1].nop;
    end
  end

  // ===========================================================================
  // RAMs
  // ===========================================================================

  pub_cfg_t               cfg_rd;
  pub_state_t             state_rd;
  logic       [TAL_W-1:0] tal_rd;

  logic                   state_we;
  logic       [IDX_W-1:0] state_wpub;
  pub_state_t             state_wdata;
  logic                   tal_we;
  logic       [IDX_W-1:0] tal_wpub;
  logic       [TAL_W-1:0] tal_wdata;

  tbr_ram_1r1w #(
      .DEPTH(CFG_DEPTH),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (sweeping || i_commit_valid),
      .i_wr_addr(CFG_AW'(sweeping ? sweep_r[IDX_W-1:0] : i_commit_pub)),
      .i_wr_data(sweeping ? '0 : i_commit_cfg),
      .i_rd_en  (i_issue_valid),
      .i_rd_addr(CFG_AW'(i_issue_pub)),
      .o_rd_data(cfg_rd)
  );

  tbr_ram_1r1w #(
      .DEPTH(STATE_DEPTH),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_wr_en  (sweeping || state_we),
      .i_wr_addr(STATE_AW'(sweeping ? sweep_r[IDX_W-1:0] : state_wpub)),
      .i_wr_data(sweeping ? '0 : state_wdata),
      .i_rd_en  (i_issue_valid),
      .i_rd_addr(STATE_AW'(i_issue_pub)),
      .o_rd_data(state_rd)
  );

  // The TAL array registers its read address, so the issue choice does not
  // feed its read mux in the same cycle. A TAL write never meets a read of
  // the same publication (a_tal_read_apart).
  tbr_ram_1r1w #(
      .DEPTH      (TAL_DEPTH),
      .WIDTH      (TAL_W),
      .RD_ADDR_REG(TAL_DEPTH * TAL_W <= 4096)
  ) u_tal_ram (
      .i_clk    (i_clk),
      .i_wr_en  (sweeping || tal_we),
      .i_wr_addr(TAL_AW'(sweeping ? sweep_r[IDX_W-1:0] : tal_wpub)),
      .i_wr_data(sweeping ? '0 : tal_wdata),
      .i_rd_en  (i_issue_valid),
      .i_rd_addr(TAL_AW'(i_issue_pub)),
      .o_rd_data(tal_rd)
  );

  // ===========================================================================
  // Stage 1: read, next counters, low half of the due add
  // ===========================================================================

  logic [MONO_NS_W-1:0] mono_1_r;
  logic [         31:0] ptp_sec_1_r;
  logic [     NS_W-1:0] ptp_ns_1_r;
  logic [         31:0] utc_offset_1_r;
  logic [   QUAL_W-1:0] quality_1_r;
  logic [         31:0] preset_stnum_1_r;
  logic [         31:0] preset_sqnum_1_r;

  always_ff @(posedge i_clk) begin
    mono_1_r         <= i_mono_ns;
    ptp_sec_1_r      <= i_ptp_time.sec[31:0];
    ptp_ns_1_r       <= i_ptp_time.ns;
    utc_offset_1_r   <= i_utc_offset;
    quality_1_r      <= i_quality;
    preset_stnum_1_r <= i_preset_stnum;
    preset_sqnum_1_r <= i_preset_sqnum;
  end

  op_e                  op_1;
  logic                 is_restart_1;
  logic                 is_dispatch_1;
  logic [         31:0] stnum_1;
  logic [         31:0] sqnum_1;
  logic [      K_W-1:0] k_1;
  logic [      K_W-1:0] k_in_1;
  logic [MONO_NS_W-1:0] base_1;
  logic [MONO_NS_W-1:0] addend_1;
  logic [     HALF_W:0] due_lo_1;

  assign op_1          = stage_r[1].op;
  assign is_restart_1  = (op_1 == OP_EVENT) || (op_1 == OP_RESUME);
  assign is_dispatch_1 = (op_1 == OP_DISPATCH);
  assign nop_1         = stage_r[1].nop || (op_1 == OP_RESUME && state_rd.stnum == '0);

  always_comb begin
    stnum_1 = state_rd.stnum;
    sqnum_1 = state_rd.sqnum;
    case (op_1)
      OP_EVENT: begin
        stnum_1 = inc_skip_zero(state_rd.stnum);
        sqnum_1 = '0;
      end
      OP_DISPATCH: sqnum_1 = inc_skip_zero(state_rd.sqnum);
      OP_PRESET: begin
        stnum_1 = preset_stnum_1_r;
        sqnum_1 = preset_sqnum_1_r;
      end
      default:     ;
    endcase
  end

  // k counts the copies of a state and stops where any t_min is capped
  always_comb begin
    k_1    = state_rd.k;
    k_in_1 = '0;
    if (is_dispatch_1) begin
      k_1    = (state_rd.k >= K_W'(K_MAX)) ? K_W'(K_MAX) : state_rd.k + 1'b1;
      k_in_1 = k_1;
    end else if (is_restart_1) begin
      k_1 = '0;
    end
  end

  always_comb begin
    base_1   = state_rd.due;
    addend_1 = '0;
    if (is_restart_1) begin
      base_1   = mono_1_r;
      addend_1 = MONO_NS_W'(LEAD_NS);
    end else if (is_dispatch_1) begin
      addend_1 = MONO_NS_W'(state_rd.step);
    end
  end

  assign due_lo_1 = {1'b0, base_1[HALF_W-1:0]} + {1'b0, addend_1[HALF_W-1:0]};

  // ===========================================================================
  // Stage 1: dispatch descriptor and snapshot
  // ===========================================================================

  always_comb begin
    o_desc.pub       = PUB_W'(stage_r[1].pub);
    o_desc.lans      = cfg_rd.lans;
    o_desc.stnum     = state_rd.stnum;
    o_desc.sqnum     = state_rd.sqnum;
    o_desc.tal       = 32'(tal_rd);
    o_desc.t_field   = state_rd.t_field;
    o_desc.off_stnum = cfg_rd.off_stnum;
    o_desc.off_sqnum = cfg_rd.off_sqnum;
    o_desc.off_tal   = cfg_rd.off_tal;
    o_desc.off_t     = cfg_rd.off_t;
    o_desc.length    = cfg_rd.length;
  end

  assign o_desc_valid = stage_r[1].valid && is_dispatch_1;
  assign o_snap_valid = stage_r[1].valid && (op_1 == OP_READ);
  assign o_snap_state = state_rd;
  assign o_snap_tal   = tal_rd;
  assign o_snap_cfg   = cfg_rd;

  // ===========================================================================
  // Interval to the copy after the next one
  // ===========================================================================

  logic [TIME_W-1:0] step_4;
  logic              cap_4;

  tbr_gpub_interval u_interval (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_t_min(cfg_rd.t_min),
      .i_t_max(cfg_rd.t_max),
      .i_k    (k_in_1),
      .o_step (step_4),
      .o_cap  (cap_4)
  );

  // ===========================================================================
  // T field: UTC seconds and binary fraction
  // ===========================================================================

  logic [FRAC24_W-1:0] frac_6;

  tbr_gpub_cmul #(
      .IN_W   (NS_W),
      .CONST_W(FRAC_RECIP_W),
      .CONST  (FRAC_RECIP),
      .SHIFT  (FRAC_SHIFT),
      .OUT_W  (FRAC24_W)
  ) u_frac (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_value(ptp_ns_1_r),
      .o_value(frac_6)
  );

  // ===========================================================================
  // Stages 2 to 6: carry the new state to its write
  // ===========================================================================

  typedef struct packed {
    logic [31:0]           stnum;
    logic [31:0]           sqnum;
    logic [K_W-1:0]        k;
    logic                  cap_old;
    logic [TIME_W-1:0]     step_old;
    logic [MONO_NS_W-1:0]  event_time;
    logic [TFIELD_W-1:0]   t_keep;
    logic [31:0]           t_sec;
    logic [QUAL_W-1:0]     quality;
    logic [TAL_MULT_W-1:0] tal_mult;
    logic [MONO_NS_W-1:0]  due;
    logic                  due_carry;
  } carry_t;

  carry_t              carry_r  [2:STAGE_STATE];

  logic   [HALF_W-1:0] due_hi_2;

  assign due_hi_2 = carry_r[2].due[MONO_NS_W-1:HALF_W] + HALF_W'(carry_r[2].due_carry);

  always_ff @(posedge i_clk) begin
    carry_r[2].stnum <= stnum_1;
    carry_r[2].sqnum <= sqnum_1;
    carry_r[2].k <= k_1;
    carry_r[2].cap_old <= state_rd.cap;
    carry_r[2].step_old <= state_rd.step;
    carry_r[2].event_time <= is_restart_1 ? mono_1_r : state_rd.event_time;
    carry_r[2].t_keep <= state_rd.t_field;
    carry_r[2].t_sec <= ptp_sec_1_r + utc_offset_1_r;
    carry_r[2].quality <= quality_1_r;
    carry_r[2].tal_mult <= cfg_rd.tal_mult;
    // high half holds base + addend before the low carry is added
    carry_r[2].due <= {
      base_1[MONO_NS_W-1:HALF_W] + addend_1[MONO_NS_W-1:HALF_W], due_lo_1[HALF_W-1:0]
    };
    carry_r[2].due_carry <= due_lo_1[HALF_W];

    carry_r[3] <= carry_r[2];
    carry_r[3].due <= {due_hi_2, carry_r[2].due[HALF_W-1:0]};
    carry_r[3].due_carry <= 1'b0;
    for (int s = 4; s <= STAGE_STATE; s++) carry_r[s] <= carry_r[s-1];
  end

  // interval result joins at stage 4
  logic [TIME_W-1:0] step_r[5:STAGE_STATE];
  logic              cap_r [5:STAGE_STATE];

  always_ff @(posedge i_clk) begin
    step_r[5] <= step_4;
    cap_r[5]  <= cap_4;
    for (int s = 6; s <= STAGE_STATE; s++) begin
      step_r[s] <= step_r[s-1];
      cap_r[s]  <= cap_r[s-1];
    end
  end

  // ===========================================================================
  // Stage STAGE_STATE: state and leaf write
  // ===========================================================================

  stage_t st_s;

  assign st_s = stage_r[STAGE_STATE];

  always_comb begin
    state_wdata.stnum      = carry_r[STAGE_STATE].stnum;
    state_wdata.sqnum      = carry_r[STAGE_STATE].sqnum;
    state_wdata.k          = carry_r[STAGE_STATE].k;
    state_wdata.cap        = cap_r[STAGE_STATE];
    state_wdata.due        = carry_r[STAGE_STATE].due;
    state_wdata.step       = step_r[STAGE_STATE];
    state_wdata.event_time = carry_r[STAGE_STATE].event_time;
    state_wdata.t_field    = carry_r[STAGE_STATE].t_keep;
    if (st_s.op == OP_EVENT)
      state_wdata.t_field = {carry_r[STAGE_STATE].t_sec, frac_6, carry_r[STAGE_STATE].quality};
    if (st_s.op == OP_PRESET) begin
      state_wdata.cap  = carry_r[STAGE_STATE].cap_old;
      state_wdata.step = carry_r[STAGE_STATE].step_old;
    end
  end

  assign state_we      = st_s.valid && !st_s.nop && (st_s.op inside {OP_EVENT, OP_RESUME,
                                                                     OP_DISPATCH, OP_PRESET});
  assign state_wpub = st_s.pub;
  assign o_leaf_write  = st_s.valid && !st_s.nop && (st_s.op inside {OP_EVENT, OP_RESUME,
                                                                     OP_DISPATCH, OP_DISABLE});
  assign o_leaf_pub = st_s.pub;
  assign o_leaf_active = (st_s.op != OP_DISABLE);
  assign o_leaf_due = carry_r[STAGE_STATE].due;

  // ===========================================================================
  // Stages 4 to STAGE_TAL: TAL of the next copy
  // ===========================================================================

  logic [TAL_W-1:0] tal_12;

  tbr_gpub_tal u_tal (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tal_mult(carry_r[4].tal_mult),
      .i_interval(step_4),
      .o_tal     (tal_12)
  );

  stage_t tal_s;

  assign tal_s = stage_r[STAGE_TAL];
  assign tal_we = tal_s.valid && !tal_s.nop && (tal_s.op inside {OP_EVENT, OP_RESUME, OP_DISPATCH});
  assign tal_wpub = tal_s.pub;
  assign tal_wdata = tal_12;

  assign o_retire_valid = tal_s.valid;
  assign o_retire_op = tal_s.op;
  assign o_retire_pub = tal_s.pub;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (4 + TAL_LAT == STAGE_TAL)
    else $error("tbr_gpub_sched: TAL stage mismatch");
    assert (1 + INTERVAL_LAT == 4)
    else $error("tbr_gpub_sched: interval stage mismatch");
    assert (1 + CMUL_LAT == STAGE_STATE)
    else $error("tbr_gpub_sched: fraction stage mismatch");
    assert (PUB_COUNT >= 2 && PUB_COUNT <= PUB_N)
    else $error("tbr_gpub_sched: %0d publications not supported", PUB_COUNT);
  end

  // nothing enters the pipeline while the RAMs are being cleared
  a_no_issue_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweeping |-> !i_issue_valid);

  // commits never meet the sweep
  a_no_commit_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweeping |-> !i_commit_valid);

  // the TAL read sees the array of its issue cycle, as a read-first array would
  a_tal_read_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid && (i_issue_op inside {OP_DISPATCH, OP_READ}) && tal_we |->
      tal_wpub != i_issue_pub);

  // k saturates where every t_min >= 1 is capped
  a_k_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_we |-> state_wdata.k <= K_W'(K_MAX));
`endif

endmodule
