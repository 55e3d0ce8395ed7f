// =============================================================================
// tbr_gpub_regs.sv : window 5 registers, staging and commands
// =============================================================================

module tbr_gpub_regs
  import tbr_pkg::*;
  import tbr_gpub_pkg::*;
#(
    parameter int unsigned PUB_COUNT = PUB_N,
    parameter int unsigned LEAD_NS   = 58,
    parameter int unsigned IDX_W     = $clog2(PUB_COUNT)
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  cfg_req_t i_cfg,
    output cfg_rsp_t o_cfg,

    // requests to the core
    output logic                   o_event_req,
    output logic      [ IDX_W-1:0] o_event_pub,
    output logic                   o_enable_req,
    output logic      [ IDX_W-1:0] o_enable_pub,
    output logic                   o_op_req,
    output req_e                   o_op_kind,
    output logic      [ IDX_W-1:0] o_op_pub,
    input  logic                   i_op_grant,
    output logic                   o_commit_valid,
    output logic      [ IDX_W-1:0] o_commit_pub,
    output pub_cfg_t               o_commit_cfg,
    output pub_trip_t              o_commit_trip,
    output logic      [      31:0] o_preset_stnum,
    output logic      [      31:0] o_preset_sqnum,
    output logic      [      31:0] o_utc_offset,
    output logic      [QUAL_W-1:0] o_quality,

    // status from the core
    input logic                      i_init_done,
    input logic                      i_snap_valid,
    input pub_snap_t                 i_snap,
    input logic      [PUB_COUNT-1:0] i_enabled,
    input logic      [PUB_COUNT-1:0] i_active,
    input logic                      i_event_issued,
    input logic                      i_accepted,
    input logic                      i_withdrawn
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [CFG_ADDR_W-1:0] ADDR_LEAD = 16'h0000;
  localparam logic [CFG_ADDR_W-1:0] ADDR_UTC_OFFSET = 16'h0008;
  localparam logic [CFG_ADDR_W-1:0] ADDR_QUALITY = 16'h000C;
  localparam logic [CFG_ADDR_W-1:0] ADDR_EVENTS = 16'h0010;
  localparam logic [CFG_ADDR_W-1:0] ADDR_DISPATCHES = 16'h0014;
  localparam logic [CFG_ADDR_W-1:0] ADDR_WITHDRAWALS = 16'h0018;
  localparam logic [CFG_ADDR_W-1:0] ADDR_ENABLED_LO = 16'h0020;
  localparam logic [CFG_ADDR_W-1:0] ADDR_ENABLED_HI = 16'h0024;
  localparam logic [CFG_ADDR_W-1:0] ADDR_ACTIVE_LO = 16'h0028;
  localparam logic [CFG_ADDR_W-1:0] ADDR_ACTIVE_HI = 16'h002C;
  localparam logic [CFG_ADDR_W-1:0] ADDR_STG_BASE = 16'h0100;
  localparam logic [CFG_ADDR_W-1:0] ADDR_COMMIT = 16'h0200;
  localparam logic [CFG_ADDR_W-1:0] ADDR_ENABLE = 16'h0204;
  localparam logic [CFG_ADDR_W-1:0] ADDR_DISABLE = 16'h0208;
  localparam logic [CFG_ADDR_W-1:0] ADDR_EVENT = 16'h020C;
  localparam logic [CFG_ADDR_W-1:0] ADDR_RESUME = 16'h0210;
  localparam logic [CFG_ADDR_W-1:0] ADDR_PRESET = 16'h0214;
  localparam logic [CFG_ADDR_W-1:0] ADDR_PUB_BASE = 16'h1000;
  localparam int unsigned PUB_BLOCK_W = 7;

  // staging words, 0x100 + 4 * index; the configuration words read back per publication
  localparam int unsigned STG_LANS = 0;
  localparam int unsigned STG_T_MIN_LO = 1;
  localparam int unsigned STG_T_MIN_HI = 2;
  localparam int unsigned STG_T_MAX_LO = 3;
  localparam int unsigned STG_T_MAX_HI = 4;
  localparam int unsigned STG_TAL_MULT = 5;
  localparam int unsigned STG_OFF_A = 6;
  localparam int unsigned STG_OFF_B = 7;
  localparam int unsigned STG_LENGTH = 8;
  localparam int unsigned STG_TRIP = 9;
  localparam int unsigned STG_ST_NUM = 10;
  localparam int unsigned STG_SQ_NUM = 11;
  localparam int unsigned STG_N = 12;
  localparam int unsigned STG_CFG_N = 10;

  // words of a publication block
  localparam int unsigned PW_ST_NUM = 0;
  localparam int unsigned PW_SQ_NUM = 1;
  localparam int unsigned PW_SCHED = 2;
  localparam int unsigned PW_DUE_LO = 3;
  localparam int unsigned PW_DUE_HI = 4;
  localparam int unsigned PW_TAL = 5;
  localparam int unsigned PW_STEP_LO = 6;
  localparam int unsigned PW_STEP_HI = 7;
  localparam int unsigned PW_T_SEC = 8;
  localparam int unsigned PW_T_FRAC = 9;
  localparam int unsigned PW_EVENT_LO = 10;
  localparam int unsigned PW_EVENT_HI = 11;
  localparam int unsigned PW_CFG_BASE = 16;

  // ===========================================================================
  // Staging and global registers
  // ===========================================================================

  logic [      31:0] stage_r       [STG_N];
  logic [      31:0] utc_offset_r;
  logic [QUAL_W-1:0] quality_r;
  logic [      31:0] events_r;
  logic [      31:0] dispatches_r;
  logic [      31:0] withdrawals_r;
  logic [      31:0] enabled_hi_r;
  logic [      31:0] active_hi_r;

  // field masks of the staging words
  function automatic logic [31:0] stage_mask(input int unsigned index);
    logic [31:0] mask;
    case (index)
      STG_LANS:                   mask = 32'h0000_0003;
      STG_T_MIN_HI, STG_T_MAX_HI: mask = 32'h0000_000F;
      STG_TAL_MULT:               mask = 32'h0000_00FF;
      STG_OFF_A, STG_OFF_B:       mask = 32'h01FF_01FF;
      STG_LENGTH:                 mask = 32'h0000_03FF;
      STG_TRIP:                   mask = 32'h0000_0107;
      default:                    mask = 32'hFFFF_FFFF;
    endcase
    return mask;
  endfunction

  function automatic pub_cfg_t stage_to_cfg(input logic [31:0] words[STG_N]);
    pub_cfg_t cfg;
    cfg.lans      = words[STG_LANS][1:0];
    cfg.t_min     = {words[STG_T_MIN_HI][3:0], words[STG_T_MIN_LO]};
    cfg.t_max     = {words[STG_T_MAX_HI][3:0], words[STG_T_MAX_LO]};
    cfg.tal_mult  = words[STG_TAL_MULT][7:0];
    cfg.off_stnum = words[STG_OFF_A][8:0];
    cfg.off_sqnum = words[STG_OFF_A][24:16];
    cfg.off_tal   = words[STG_OFF_B][8:0];
    cfg.off_t     = words[STG_OFF_B][24:16];
    cfg.length    = words[STG_LENGTH][9:0];
    return cfg;
  endfunction

  function automatic logic [31:0] cfg_word(input pub_cfg_t cfg, input pub_trip_t trip,
                                           input int unsigned index);
    logic [31:0] word;
    case (index)
      STG_LANS:     word = 32'(cfg.lans);
      STG_T_MIN_LO: word = cfg.t_min[31:0];
      STG_T_MIN_HI: word = 32'(cfg.t_min[TIME_W-1:32]);
      STG_T_MAX_LO: word = cfg.t_max[31:0];
      STG_T_MAX_HI: word = 32'(cfg.t_max[TIME_W-1:32]);
      STG_TAL_MULT: word = 32'(cfg.tal_mult);
      STG_OFF_A:    word = {7'd0, cfg.off_sqnum, 7'd0, cfg.off_stnum};
      STG_OFF_B:    word = {7'd0, cfg.off_t, 7'd0, cfg.off_tal};
      STG_LENGTH:   word = 32'(cfg.length);
      default:      word = {23'd0, trip.bound, 5'd0, trip.input_idx};
    endcase
    return word;
  endfunction

  function automatic logic [31:0] snap_word(input pub_snap_t snap, input int unsigned index);
    logic [31:0] word;
    case (index)
      PW_ST_NUM: word = snap.state.stnum;
      PW_SQ_NUM: word = snap.state.sqnum;
      PW_SCHED:
      word = {
        13'd0, snap.pending, snap.enabled, snap.active, 7'd0, snap.state.cap, 2'd0, snap.state.k
      };
      PW_DUE_LO: word = snap.state.due[31:0];
      PW_DUE_HI: word = 32'(snap.state.due[MONO_NS_W-1:32]);
      PW_TAL: word = 32'(snap.tal);
      PW_STEP_LO: word = snap.state.step[31:0];
      PW_STEP_HI: word = 32'(snap.state.step[TIME_W-1:32]);
      PW_T_SEC: word = snap.state.t_field[63:32];
      PW_T_FRAC: word = snap.state.t_field[31:0];
      PW_EVENT_LO: word = snap.state.event_time[31:0];
      PW_EVENT_HI: word = 32'(snap.state.event_time[MONO_NS_W-1:32]);
      default: word = cfg_word(snap.cfg, snap.trip, index - PW_CFG_BASE);
    endcase
    return word;
  endfunction

  function automatic logic pub_word_valid(input int unsigned index);
    return (index <= PW_EVENT_HI) || (index >= PW_CFG_BASE && index < PW_CFG_BASE + STG_CFG_N);
  endfunction

  // ===========================================================================
  // Request decode
  // ===========================================================================

  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT_OP,
    S_WAIT_SNAP,
    S_DONE
  } state_e;

  state_e                       state_r;
  logic                         ack_r;
  logic                         err_r;
  logic        [          31:0] rdata_r;
  logic                         snap_have_r;
  logic        [     IDX_W-1:0] snap_pub_r;
  pub_snap_t                    snap_r;
  logic        [           4:0] snap_word_r;
  req_e                         op_kind_r;
  logic        [     IDX_W-1:0] op_pub_r;

  logic        [CFG_ADDR_W-1:0] addr;
  logic        [CFG_ADDR_W-1:0] pub_rel;
  logic                         in_pub_block;
  logic        [           5:0] block_pub;
  logic        [           4:0] block_word;
  logic        [           5:0] cmd_pub;
  logic                         cmd_pub_ok;
  logic                         in_stage;
  logic        [CFG_ADDR_W-3:0] stage_word;
  int unsigned                  stage_index;
  pub_cfg_t                     staged_cfg;
  logic                         staged_ok;
  logic                         start;

  assign addr = {i_cfg.addr[CFG_ADDR_W-1:2], 2'b00};
  assign pub_rel = addr - ADDR_PUB_BASE;
  assign in_pub_block = (addr >= ADDR_PUB_BASE) &&
                        (pub_rel < CFG_ADDR_W'(PUB_COUNT << PUB_BLOCK_W));
  assign block_pub = pub_rel[PUB_BLOCK_W+5:PUB_BLOCK_W];
  assign block_word = pub_rel[PUB_BLOCK_W-1:2];
  assign cmd_pub = i_cfg.wdata[5:0];
  assign cmd_pub_ok = ({1'b0, cmd_pub} < 7'(PUB_COUNT));
  assign in_stage = (addr >= ADDR_STG_BASE) && (addr < ADDR_STG_BASE + 16'(4 * STG_N));
  assign stage_word = addr[CFG_ADDR_W-1:2] - ADDR_STG_BASE[CFG_ADDR_W-1:2];
  assign stage_index = 32'(stage_word);
  assign staged_cfg = stage_to_cfg(stage_r);
  assign staged_ok = (staged_cfg.t_min != '0) && (staged_cfg.t_max >= staged_cfg.t_min);
  assign start = (state_r == S_IDLE) && i_cfg.valid && i_init_done;

  // ===========================================================================
  // Request handling
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      ack_r          <= 1'b0;
      err_r          <= 1'b0;
      rdata_r        <= '0;
      snap_have_r    <= 1'b0;
      utc_offset_r   <= '0;
      quality_r      <= '0;
      enabled_hi_r   <= '0;
      active_hi_r    <= '0;
      o_event_req    <= 1'b0;
      o_enable_req   <= 1'b0;
      o_commit_valid <= 1'b0;
      for (int w = 0; w < STG_N; w++) stage_r[w] <= '0;
    end else begin
      ack_r          <= 1'b0;
      err_r          <= 1'b0;
      rdata_r        <= '0;
      o_event_req    <= 1'b0;
      o_enable_req   <= 1'b0;
      o_commit_valid <= 1'b0;

      case (state_r)
        S_IDLE: begin
          if (start) begin
            state_r <= S_DONE;
            ack_r   <= 1'b1;

            if (in_pub_block) begin
              // publication block: read-only, taken from a snapshot
              if (i_cfg.write || !pub_word_valid(int'(block_word))) begin
                err_r <= 1'b1;
              end else if (block_word == 5'(PW_ST_NUM) || !snap_have_r ||
                           snap_pub_r != IDX_W'(block_pub)) begin
                state_r     <= S_WAIT_OP;
                ack_r       <= 1'b0;
                op_kind_r   <= REQ_READ;
                op_pub_r    <= IDX_W'(block_pub);
                snap_word_r <= block_word;
              end else begin
                rdata_r <= snap_word(snap_r, int'(block_word));
              end

            end else if (in_stage) begin
              for (int w = 0; w < STG_N; w++) begin
                if (stage_index == w) begin
                  if (i_cfg.write) stage_r[w] <= i_cfg.wdata & stage_mask(w);
                  else rdata_r <= stage_r[w];
                end
              end

            end else if (i_cfg.write) begin
              case (addr)
                ADDR_UTC_OFFSET: utc_offset_r <= i_cfg.wdata;
                ADDR_QUALITY:    quality_r <= i_cfg.wdata[QUAL_W-1:0];
                ADDR_COMMIT: begin
                  if (cmd_pub_ok && staged_ok) begin
                    o_commit_valid <= 1'b1;
                    o_commit_pub   <= IDX_W'(cmd_pub);
                  end else begin
                    err_r <= 1'b1;
                  end
                end
                ADDR_ENABLE: begin
                  if (cmd_pub_ok) begin
                    o_enable_req <= 1'b1;
                    o_enable_pub <= IDX_W'(cmd_pub);
                  end else begin
                    err_r <= 1'b1;
                  end
                end
                ADDR_EVENT: begin
                  if (cmd_pub_ok) begin
                    o_event_req <= 1'b1;
                    o_event_pub <= IDX_W'(cmd_pub);
                  end else begin
                    err_r <= 1'b1;
                  end
                end
                ADDR_DISABLE, ADDR_RESUME, ADDR_PRESET: begin
                  if (!cmd_pub_ok || (addr == ADDR_PRESET && i_enabled[IDX_W'(cmd_pub)])) begin
                    err_r <= 1'b1;
                  end else begin
                    state_r <= S_WAIT_OP;
                    ack_r <= 1'b0;
                    op_pub_r <= IDX_W'(cmd_pub);
                    op_kind_r <= (addr == ADDR_DISABLE) ? REQ_DISABLE :
                                 (addr == ADDR_RESUME)  ? REQ_RESUME  : REQ_PRESET;
                  end
                end
                default:         err_r <= 1'b1;
              endcase

            end else begin
              case (addr)
                ADDR_LEAD:        rdata_r <= 32'(LEAD_NS);
                ADDR_UTC_OFFSET:  rdata_r <= utc_offset_r;
                ADDR_QUALITY:     rdata_r <= 32'(quality_r);
                ADDR_EVENTS:      rdata_r <= events_r;
                ADDR_DISPATCHES:  rdata_r <= dispatches_r;
                ADDR_WITHDRAWALS: rdata_r <= withdrawals_r;
                ADDR_ENABLED_LO: begin
                  rdata_r      <= 32'(i_enabled);
                  enabled_hi_r <= 32'(64'(i_enabled) >> 32);
                end
                ADDR_ENABLED_HI:  rdata_r <= enabled_hi_r;
                ADDR_ACTIVE_LO: begin
                  rdata_r     <= 32'(i_active);
                  active_hi_r <= 32'(64'(i_active) >> 32);
                end
                ADDR_ACTIVE_HI:   rdata_r <= active_hi_r;
                ADDR_COMMIT, ADDR_ENABLE, ADDR_DISABLE, ADDR_EVENT, ADDR_RESUME, ADDR_PRESET: begin
                  rdata_r <= '0;
                end
                default:          err_r <= 1'b1;
              endcase
            end
          end
        end

        S_WAIT_OP: begin
          if (i_op_grant) begin
            if (op_kind_r == REQ_READ) begin
              state_r <= S_WAIT_SNAP;
            end else begin
              state_r <= S_DONE;
              ack_r   <= 1'b1;
            end
          end
        end

        S_WAIT_SNAP: begin
          if (i_snap_valid) begin
            state_r     <= S_DONE;
            ack_r       <= 1'b1;
            snap_have_r <= 1'b1;
            snap_pub_r  <= op_pub_r;
            snap_r      <= i_snap;
            rdata_r     <= snap_word(i_snap, int'(snap_word_r));
          end
        end

        default: begin
          if (!i_cfg.valid) state_r <= S_IDLE;
        end
      endcase
    end
  end

  assign o_commit_cfg = staged_cfg;
  assign o_commit_trip = '{
          bound: stage_r[STG_TRIP][8],
          input_idx: stage_r[STG_TRIP][TRIP_IDX_W-1:0]
      };

  assign o_op_req = (state_r == S_WAIT_OP);
  assign o_op_kind = op_kind_r;
  assign o_op_pub = op_pub_r;

  assign o_preset_stnum = stage_r[STG_ST_NUM];
  assign o_preset_sqnum = stage_r[STG_SQ_NUM];
  assign o_utc_offset = utc_offset_r;
  assign o_quality = quality_r;

  assign o_cfg.ack = ack_r;
  assign o_cfg.err = err_r;
  assign o_cfg.rdata = rdata_r;

  // ===========================================================================
  // Counters
  // ===========================================================================

  // The accept comes late from the transmit handshake, so it is registered
  // before it is counted and the count lags it by one cycle.
  logic accepted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r    <= 1'b0;
      events_r      <= '0;
      dispatches_r  <= '0;
      withdrawals_r <= '0;
    end else begin
      accepted_r <= i_accepted;
      if (i_event_issued) events_r <= events_r + 1'b1;
      if (accepted_r) dispatches_r <= dispatches_r + 1'b1;
      if (i_withdrawn) withdrawals_r <= withdrawals_r + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.ack |=> !o_cfg.ack);

  a_ack_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.ack |-> i_cfg.valid);

  a_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_grant |-> o_op_req);

  a_snap_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_valid |-> state_r == S_WAIT_SNAP);
`endif

endmodule
