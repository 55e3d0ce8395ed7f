// =============================================================================
// tbr_gsub_regs.sv : window 4 registers, staging and configuration
// =============================================================================

module tbr_gsub_regs
  import tbr_pkg::*;
  import tbr_gsub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_req_t i_cfg,
    output cfg_rsp_t o_cfg,

    // scalar configuration lookups of both walkers
    input  logic     [PORT_N-1:0][SUB_W-1:0] i_lookup_sub,
    output sub_cfg_t [PORT_N-1:0]            o_lookup_cfg,

    // member RAM: write port, and reads at the lowest priority
    output logic                o_mem_wr_en,
    output logic [MWORD_AW-1:0] o_mem_wr_addr,
    output logic [ MWORD_W-1:0] o_mem_wr_data,
    output logic                o_mem_rd_req,
    output logic [MWORD_AW-1:0] o_mem_rd_addr,
    input  logic                i_mem_rd_gnt,
    input  logic [ MWORD_W-1:0] i_mem_rd_data,

    // configuration commit
    output logic             o_busy,
    output logic [SUB_W-1:0] o_busy_sub,
    output logic             o_config_req,
    output logic [SUB_W-1:0] o_config_sub,
    input  logic             i_config_gnt,
    input  logic             i_config_done,

    // subscription status
    input  logic [SUB_N-1:0][ MEMBER_N-1:0] i_data,
    input  logic [SUB_N-1:0][QUALITY_W-1:0] i_quality,
    input  logic [SUB_N-1:0]                i_known,
    input  logic [SUB_N-1:0]                i_sched,
    output logic                            o_host_req,
    output logic [SUB_W-1:0]                o_host_sub,
    input  logic                            i_host_gnt,
    input  logic [     31:0]                i_host_stnum,
    input  logic [     31:0]                i_host_sqnum,

    // event queue
    output logic              o_evq_rd_en,
    input  event_t            i_evq_head,
    output logic              o_evq_pop,
    input  logic   [EVQ_AW:0] i_evq_count,
    input  logic              i_evq_overflow,
    output logic              o_evq_overflow_clear,

    input logic [ CNT_N-1:0] i_count_inc,
    input logic [PORT_N-1:0] i_start_lost,
    input logic [  US_W-1:0] i_now_us
);

  typedef enum logic [3:0] {
    R_IDLE,
    R_ACK,
    R_COMMIT,
    R_CFGOP,
    R_CFGWAIT,
    R_LOAD,
    R_STATUS,
    R_STATUS_CAP,
    R_STATUS_DATA,
    R_EVQ,
    R_EVQ_DATA
  } rstate_e;

  // ===========================================================================
  // Request decode
  // ===========================================================================

  rstate_e             state_r;
  logic                taken_r;
  logic                req_new;
  logic    [     15:0] addr;
  logic    [     31:0] wdata;
  logic                is_write;
  logic                in_status;
  logic    [SUB_W-1:0] status_sub;
  logic    [      1:0] status_word;
  logic                in_member;
  logic    [      3:0] member_word;
  logic                in_counter;
  logic    [      2:0] counter_idx;

  assign req_new     = i_cfg.valid && !taken_r && (state_r == R_IDLE);
  assign addr        = {i_cfg.addr[15:2], 2'b00};
  assign wdata       = i_cfg.wdata;
  assign is_write    = i_cfg.write;
  assign in_status   = (addr[15:11] == REG_SUB_STATUS[15:11]);
  assign status_sub  = addr[4+:SUB_W];
  assign status_word = addr[3:2];
  assign in_member   = (addr[15:6] == REG_STG_MEMBER[15:6]);
  assign member_word = addr[5:2];
  assign in_counter  = (addr >= REG_CNT_BASE) && (addr < REG_CNT_BASE + 16'(4 * CNT_N));
  assign counter_idx = 3'((addr - REG_CNT_BASE) >> 2);

  // ===========================================================================
  // Staging and committed configuration
  // ===========================================================================

  logic                                         stg_enable_r;
  logic     [    COUNT_W-1:0]                   stg_count_r;
  logic     [            7:0]                   stg_pdu_tag_r;
  logic     [            7:0]                   stg_data_tag_r;
  logic     [   MEMBER_N-1:0][MEMBER_POS_W-1:0] stg_member_r;
  sub_cfg_t [      SUB_N-1:0]                   cfg_r;

  logic     [      SUB_W-1:0]                   cmd_sub_r;
  logic     [MWORD_IDX_W-1:0]                   word_r;
  logic     [  MWORD_IDX_W:0]                   load_issue_r;
  logic                                         load_data_r;
  logic     [MWORD_IDX_W-1:0]                   load_word_r;
  logic                                         load_done;
  logic                                         busy_r;

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      o_lookup_cfg[port] = cfg_r[i_lookup_sub[port]];
    end
  end

  assign o_mem_wr_en   = (state_r == R_COMMIT);
  assign o_mem_wr_addr = {cmd_sub_r, word_r};
  assign o_mem_wr_data = stg_member_r[MWORD_MEMBERS*word_r+:MWORD_MEMBERS];

  assign o_mem_rd_req  = (state_r == R_LOAD) && !load_issue_r[MWORD_IDX_W];
  assign o_mem_rd_addr = {cmd_sub_r, load_issue_r[MWORD_IDX_W-1:0]};
  assign load_done     = load_issue_r[MWORD_IDX_W] && !load_data_r;

  assign o_busy        = busy_r;
  assign o_busy_sub    = cmd_sub_r;
  assign o_config_req  = (state_r == R_CFGOP);
  assign o_config_sub  = cmd_sub_r;

  // ===========================================================================
  // Counters
  // ===========================================================================

  localparam int unsigned STEP_W = $clog2(PORT_N + 1);

  logic [CNT_N-1:0][      31:0] count_r;
  logic [CNT_N-1:0]             count_clear;
  logic [CNT_N-1:0][STEP_W-1:0] count_step;

  always_comb begin
    count_clear = '0;
    if (req_new && is_write && in_counter) count_clear[counter_idx] = 1'b1;
  end

  // both ports can lose a frame start in the same cycle
  always_comb begin
    for (int idx = 0; idx < CNT_N; idx++) count_step[idx] = STEP_W'(i_count_inc[idx]);
    for (int port = 0; port < PORT_N; port++) begin
      count_step[CNT_START_LOST] = count_step[CNT_START_LOST] + STEP_W'(i_start_lost[port]);
    end
  end

  // Counters saturate at 2^32 - 1. Each sum is formed in two halves from the
  // count alone: the upper half and its increment are both ready when the
  // carry of the lower half picks one, and the step only picks a sum. A carry
  // chain through all 32 bits missed the core clock in the whole top.
  localparam int unsigned HALF_W = 16;

  logic [CNT_N-1:0][PORT_N:1][31:0] count_sum;
  logic [CNT_N-1:0][    31:0]       count_next;

  always_comb begin
    for (int idx = 0; idx < CNT_N; idx++) begin
      logic [HALF_W-1:0] upper;
      logic [HALF_W-1:0] upper_inc;
      logic              upper_full;
      upper      = count_r[idx][31:HALF_W];
      upper_inc  = upper + 1'b1;
      upper_full = &upper;
      for (int step = 1; step <= PORT_N; step++) begin
        logic [HALF_W:0] lower;
        lower = {1'b0, count_r[idx][HALF_W-1:0]} + (HALF_W + 1)'(step);
        count_sum[idx][step] = (lower[HALF_W] && upper_full) ? '1
                             : {lower[HALF_W] ? upper_inc : upper, lower[HALF_W-1:0]};
      end
    end
  end

  // the step of a counter is at most PORT_N
  always_comb begin
    for (int idx = 0; idx < CNT_N; idx++) begin
      count_next[idx] = count_r[idx];
      for (int step = 1; step <= PORT_N; step++) begin
        if (count_step[idx] == STEP_W'(step)) count_next[idx] = count_sum[idx][step];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int idx = 0; idx < CNT_N; idx++) begin
        if (count_clear[idx]) count_r[idx] <= 32'(count_step[idx]);
        else count_r[idx] <= count_next[idx];
      end
    end
  end

  // ===========================================================================
  // Snapshots
  // ===========================================================================

  logic             snap_valid_r;
  logic [SUB_W-1:0] snap_sub_r;
  logic [     31:0] snap_data_r;
  logic [     31:0] snap_st_r;
  logic [     31:0] snap_sq_r;
  logic [     31:0] evq_snap_data_r;
  logic [ NS_W-1:0] evq_snap_ns_r;
  logic [     31:0] evq_snap_sec_r;

  logic [     31:0] status_word0;
  logic [     31:0] status_now      [4];
  logic [     31:0] cap_r           [4];
  logic [     31:0] status_value;

  always_comb begin
    status_word0                = '0;
    status_word0[QUALITY_W-1:0] = i_quality[cmd_sub_r];
    status_word0[4]             = i_known[cmd_sub_r];
    status_word0[5]             = i_sched[cmd_sub_r];
    status_word0[8]             = cfg_r[cmd_sub_r].enable;
    status_now[0]               = status_word0;
    status_now[1]               = i_data[cmd_sub_r];
    status_now[2]               = i_known[cmd_sub_r] ? i_host_stnum : '0;
    status_now[3]               = i_known[cmd_sub_r] ? i_host_sqnum : '0;
    if (word_r[1:0] != 2'd0 && snap_valid_r && snap_sub_r == cmd_sub_r) begin
      case (word_r[1:0])
        2'd1:    status_value = snap_data_r;
        2'd2:    status_value = snap_st_r;
        default: status_value = snap_sq_r;
      endcase
    end else begin
      status_value = cap_r[word_r[1:0]];
    end
  end

  // ===========================================================================
  // Read data of simple registers
  // ===========================================================================

  logic [31:0] simple_rdata;
  logic        simple_err;

  always_comb begin
    simple_rdata = '0;
    simple_err   = 1'b0;
    if (in_counter) begin
      for (int idx = 0; idx < CNT_N; idx++) begin
        if (counter_idx == 3'(idx)) simple_rdata = count_r[idx];
      end
    end else if (in_member) begin
      simple_rdata = {stg_member_r[2*member_word+1], stg_member_r[2*member_word]};
    end else begin
      case (addr)
        REG_INFO: begin
          simple_rdata = INFO_VALUE;
          simple_err   = is_write;
        end
        REG_NOW_US: begin
          simple_rdata = i_now_us;
          simple_err   = is_write;
        end
        REG_EVQ_STATUS: begin
          simple_rdata[EVQ_AW:0] = i_evq_count;
          simple_rdata[8]        = i_evq_overflow;
        end
        REG_EVQ_ENTRY0: begin
          simple_err = is_write;
        end
        REG_EVQ_ENTRY1: begin
          simple_rdata = evq_snap_data_r;
          simple_err   = is_write;
        end
        REG_EVQ_ENTRY2: begin
          simple_rdata = 32'(evq_snap_ns_r);
          simple_err   = is_write;
        end
        REG_EVQ_ENTRY3: begin
          simple_rdata = evq_snap_sec_r;
          simple_err   = is_write;
        end
        REG_STG_CONFIG: begin
          simple_rdata[0]    = stg_enable_r;
          simple_rdata[13:8] = stg_count_r;
          simple_err         = is_write && (wdata[13:8] > 6'(MEMBER_N));
        end
        REG_STG_TAGS: begin
          simple_rdata[7:0]  = stg_pdu_tag_r;
          simple_rdata[15:8] = stg_data_tag_r;
        end
        REG_SUB_COMMAND: begin
          simple_err = is_write && (wdata[9:8] != CMD_COMMIT) && (wdata[9:8] != CMD_LOAD);
        end
        default: begin
          simple_err = 1'b1;
        end
      endcase
    end
  end

  // ===========================================================================
  // Request sequencer
  // ===========================================================================

  logic [31:0] rdata_r;
  logic        err_r;

  // The busy flag of a commit has a register of its own, because a decode of
  // state_r reaches both walkers and both pending frames.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (req_new && is_write && !simple_err && !in_status && addr == REG_SUB_COMMAND
                 && wdata[9:8] == CMD_COMMIT) begin
      busy_r <= 1'b1;
    end else if (state_r == R_CFGOP && i_config_gnt) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= R_IDLE;
      taken_r        <= 1'b0;
      rdata_r        <= '0;
      err_r          <= 1'b0;
      cmd_sub_r      <= '0;
      word_r         <= '0;
      load_issue_r   <= '0;
      load_data_r    <= 1'b0;
      load_word_r    <= '0;
      stg_enable_r   <= 1'b0;
      stg_count_r    <= '0;
      stg_pdu_tag_r  <= PDU_TAG_DEFAULT;
      stg_data_tag_r <= DATA_TAG_DEFAULT;
      stg_member_r   <= '0;
      snap_valid_r   <= 1'b0;
      snap_sub_r     <= '0;
      snap_data_r    <= '0;
      snap_st_r      <= '0;
      snap_sq_r      <= '0;
      for (int word = 0; word < 4; word++) cap_r[word] <= '0;
      evq_snap_data_r <= '0;
      evq_snap_ns_r   <= '0;
      evq_snap_sec_r  <= '0;
      for (int sub = 0; sub < SUB_N; sub++) cfg_r[sub] <= SUB_CFG_RESET;
    end else begin
      if (!i_cfg.valid) taken_r <= 1'b0;

      case (state_r)
        R_IDLE: begin
          if (req_new) begin
            taken_r   <= 1'b1;
            rdata_r   <= simple_rdata;
            err_r     <= simple_err;
            cmd_sub_r <= in_status ? status_sub : wdata[SUB_W-1:0];
            word_r    <= MWORD_IDX_W'(status_word);
            state_r   <= R_ACK;

            if (in_status) begin
              err_r   <= is_write;
              state_r <= is_write ? R_ACK : R_STATUS;
            end else if (!simple_err && is_write) begin
              if (in_member) begin
                stg_member_r[2*member_word]   <= wdata[15:0];
                stg_member_r[2*member_word+1] <= wdata[31:16];
              end
              case (addr)
                REG_STG_CONFIG: begin
                  stg_enable_r <= wdata[0];
                  stg_count_r  <= wdata[13:8];
                end
                REG_STG_TAGS: begin
                  stg_pdu_tag_r  <= wdata[7:0];
                  stg_data_tag_r <= wdata[15:8];
                end
                REG_SUB_COMMAND: begin
                  word_r <= '0;
                  if (wdata[9:8] == CMD_COMMIT) begin
                    state_r <= R_COMMIT;
                  end else begin
                    load_issue_r   <= '0;
                    load_data_r    <= 1'b0;
                    stg_enable_r   <= cfg_r[wdata[SUB_W-1:0]].enable;
                    stg_count_r    <= cfg_r[wdata[SUB_W-1:0]].count;
                    stg_pdu_tag_r  <= cfg_r[wdata[SUB_W-1:0]].pdu_tag;
                    stg_data_tag_r <= cfg_r[wdata[SUB_W-1:0]].data_tag;
                    state_r        <= R_LOAD;
                  end
                end
                default: ;
              endcase
            end else if (!simple_err && addr == REG_EVQ_ENTRY0) begin
              state_r <= R_EVQ;
            end
          end
        end

        R_COMMIT: begin
          word_r <= word_r + 1'b1;
          if (word_r == MWORD_IDX_W'(MWORD_N - 1)) begin
            cfg_r[cmd_sub_r] <= '{
                enable: stg_enable_r,
                count: stg_count_r,
                data_tag: stg_data_tag_r,
                pdu_tag: stg_pdu_tag_r
            };
            state_r <= R_CFGOP;
          end
        end

        R_CFGOP: begin
          if (i_config_gnt) state_r <= R_CFGWAIT;
        end

        R_CFGWAIT: begin
          if (i_config_done) state_r <= R_ACK;
        end

        R_LOAD: begin
          if (o_mem_rd_req && i_mem_rd_gnt) load_issue_r <= load_issue_r + 1'b1;
          load_data_r <= o_mem_rd_req && i_mem_rd_gnt;
          load_word_r <= load_issue_r[MWORD_IDX_W-1:0];
          if (load_data_r) begin
            stg_member_r[MWORD_MEMBERS*load_word_r+:MWORD_MEMBERS] <= i_mem_rd_data;
          end
          if (load_done) state_r <= R_ACK;
        end

        R_STATUS: begin
          if (i_host_gnt) state_r <= R_STATUS_CAP;
        end

        // the four words are taken in one cycle, the one after the RAM read
        R_STATUS_CAP: begin
          for (int word = 0; word < 4; word++) cap_r[word] <= status_now[word];
          state_r <= R_STATUS_DATA;
        end

        R_STATUS_DATA: begin
          rdata_r <= status_value;
          if (word_r[1:0] == 2'd0) begin
            snap_valid_r <= 1'b1;
            snap_sub_r   <= cmd_sub_r;
            snap_data_r  <= cap_r[1];
            snap_st_r    <= cap_r[2];
            snap_sq_r    <= cap_r[3];
          end
          state_r <= R_ACK;
        end

        R_EVQ: begin
          if (i_evq_count == '0) begin
            rdata_r         <= '0;
            evq_snap_data_r <= '0;
            evq_snap_ns_r   <= '0;
            evq_snap_sec_r  <= '0;
            state_r         <= R_ACK;
          end else begin
            state_r <= R_EVQ_DATA;
          end
        end

        R_EVQ_DATA: begin
          evq_snap_data_r <= i_evq_head.data;
          evq_snap_ns_r   <= i_evq_head.ts_ns;
          evq_snap_sec_r  <= i_evq_head.ts_sec;
          rdata_r         <= '0;
          rdata_r[31]     <= 1'b1;
          rdata_r[26:24]  <= i_evq_head.quality;
          rdata_r[17:16]  <= i_evq_head.cause;
          rdata_r[6:0]    <= i_evq_head.sub;
          state_r         <= R_ACK;
        end

        default: begin
          state_r <= R_IDLE;
        end
      endcase
    end
  end

  assign o_host_req           = (state_r == R_STATUS);
  assign o_host_sub           = cmd_sub_r;
  assign o_evq_rd_en          = (state_r == R_EVQ);
  assign o_evq_pop            = (state_r == R_EVQ_DATA);
  assign o_evq_overflow_clear = req_new && is_write && (addr == REG_EVQ_STATUS) && wdata[8];

  assign o_cfg.ack            = (state_r == R_ACK);
  assign o_cfg.err            = err_r;
  assign o_cfg.rdata          = rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a request is answered only while it is presented
  a_ack_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.ack |-> i_cfg.valid);

  a_ack_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.ack |=> !o_cfg.ack);

  // the request is held and stable while it is served
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != R_IDLE |-> i_cfg.valid);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != R_IDLE && $past(
      state_r
  ) != R_IDLE) |-> $stable(
      i_cfg
  ));

  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_step[CNT_START_LOST] <= STEP_W'(PORT_N));

  a_busy_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r == (state_r == R_COMMIT || state_r == R_CFGOP));

  a_busy_commit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> o_busy_sub == cmd_sub_r);
`endif

endmodule
