// =============================================================================
// tbr_hsr_dd_pkg.sv : HSR duplicate discard types and helpers
// =============================================================================

package tbr_hsr_dd_pkg;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // The table has the organisation of tbr_dd and takes its sizes, so the
  // window rules of tbr_dd apply bit for bit.
  localparam int unsigned SET_N = tbr_dd_pkg::SET_N;
  localparam int unsigned SET_W = tbr_dd_pkg::SET_W;
  localparam int unsigned WAY_N = tbr_dd_pkg::WAY_N;
  localparam int unsigned STASH_N = tbr_dd_pkg::STASH_N;
  localparam int unsigned STASH_W = tbr_dd_pkg::STASH_W;
  localparam int unsigned WIN_N = tbr_dd_pkg::WIN_N;
  localparam int unsigned SEQ_W = tbr_dd_pkg::SEQ_W;
  localparam int unsigned POS_W = tbr_dd_pkg::POS_W;
  localparam int unsigned TIME_W = tbr_dd_pkg::TIME_W;
  localparam int unsigned FREE_W = tbr_dd_pkg::FREE_W;
  localparam int unsigned SWEEP_PERIOD = tbr_dd_pkg::SWEEP_PERIOD;
  localparam int unsigned BANK_N = tbr_dd_pkg::BANK_N;
  localparam int unsigned BANK_ENTRY_N = BANK_N * WAY_N;
  localparam int unsigned ENTRY_N = BANK_ENTRY_N + STASH_N;

  localparam logic [TIME_W-1:0] FORGET_RESET = tbr_dd_pkg::FORGET_RESET;
  localparam logic [TIME_W-1:0] FORGET_MAX = tbr_dd_pkg::FORGET_MAX;
  localparam logic [TIME_W-1:0] QUIET_TIME = tbr_dd_pkg::QUIET_TIME;
  localparam logic [TIME_W-1:0] TRIAL_LIFE = tbr_dd_pkg::TRIAL_LIFE;

  // ===========================================================================
  // Slot schedule
  // ===========================================================================

  // Sources 0 to 3 read in slots 0, 2, 4 and 6 of a 10-cycle period, the
  // sweep in slot 8; odd slots write.
  localparam int unsigned SRC_N = 4;
  localparam int unsigned SRC_W = 2;
  localparam int unsigned SRC_HDR_A = 0;
  localparam int unsigned SRC_HDR_B = 1;
  localparam int unsigned SRC_END_A = 2;
  localparam int unsigned SRC_END_B = 3;
  localparam int unsigned SLOT_N = 10;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned SLOT_SWEEP = 8;

  // request to verdict, equal for both accesses
  localparam int unsigned LATENCY = HSR_HDR_LAT;
  localparam int unsigned AGE_W = $clog2(LATENCY + 1);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [CFG_ADDR_W-1:0] REG_FORGET = 16'h0004;
  localparam logic [CFG_ADDR_W-1:0] REG_STASH_USED = 16'h0008;
  localparam logic [CFG_ADDR_W-1:0] REG_OUT_OF_WINDOW = 16'h0014;
  localparam logic [CFG_ADDR_W-1:0] REG_TABLE_FULL = 16'h001C;
  localparam logic [CFG_ADDR_W-1:0] REG_NODE_NEW = 16'h0020;
  localparam logic [CFG_ADDR_W-1:0] REG_AGED_OUT = 16'h0024;

  localparam int unsigned CNT_N = 4;
  localparam int unsigned CNT_OUT_OF_WINDOW = 0;
  localparam int unsigned CNT_TABLE_FULL = 1;
  localparam int unsigned CNT_NODE_NEW = 2;
  localparam int unsigned CNT_AGED_OUT = 3;
  localparam int unsigned AGED_INC_W = 5;  // up to nine entries per sweep

  // ===========================================================================
  // Node entry
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic [47:0]       mac;
    logic [TIME_W-1:0] last;
    logic [SEQ_W-1:0]  base;
    logic [WIN_N-1:0]  sent_a;
    logic [WIN_N-1:0]  sent_b;
    logic [WIN_N-1:0]  host;
    logic              trial;
    logic [SEQ_W-1:0]  tbase;
    logic [WIN_N-1:0]  tseen_a;
    logic [WIN_N-1:0]  tseen_b;
    logic [WIN_N-1:0]  thost;
    logic [TIME_W-1:0] tlast;
  } node_t;

  localparam int unsigned NODE_BITS = $bits(node_t);

  // ===========================================================================
  // Pipeline access
  // ===========================================================================

  typedef enum logic [1:0] {
    KIND_PASS  = 2'd0,  // answered without the table
    KIND_HDR   = 2'd1,  // header access of a candidate
    KIND_END   = 2'd2,  // frame-end access of a good frame
    KIND_SWEEP = 2'd3
  } kind_e;

  typedef struct packed {
    logic                         valid;
    kind_e                        kind;
    logic [SRC_W-1:0]             source;
    logic                         port;
    logic [47:0]                  mac;
    logic [BANK_N-1:0][SET_W-1:0] set;
    logic [STASH_W-1:0]           sweep_stash;
    logic [SEQ_W-1:0]             seq;
    logic                         candidate;
    logic                         admitted;
    logic                         good;
    logic                         keep;         // to_host and stored
    logic                         forwarded;
  } access_t;

  // table writes of one access, as seen by the bypass
  typedef struct packed {
    logic                         valid;
    logic [BANK_N-1:0][SET_W-1:0] set;
    logic [ENTRY_N-1:0]           put;
    logic [ENTRY_N-1:0]           kill;
    node_t                        data;
    logic [TIME_W-1:0]            now;
  } write_t;

  // decide stage to update stage
  typedef struct packed {
    access_t            acc;
    logic               hit;
    logic [ENTRY_N-1:0] hit_vec;
    node_t              entry;
    tbr_dd_pkg::rule_t  rule;
    logic [ENTRY_N-1:0] place;
    logic [ENTRY_N-1:0] kill;
    logic [ENTRY_N-1:0] aged;
    logic [TIME_W-1:0]  now;
  } judge_t;

  // outcomes of the update stage; C1 to C5 keep the numbers of their rows
  localparam int unsigned OUTCOME_N = 6;
  localparam int unsigned OUTCOME_NEW = 0;
  localparam int unsigned OUTCOME_C1 = 1;
  localparam int unsigned OUTCOME_C2 = 2;
  localparam int unsigned OUTCOME_C3 = 3;
  localparam int unsigned OUTCOME_C4 = 4;
  localparam int unsigned OUTCOME_C5 = 5;

  // verdict of either access, held for its source
  typedef struct packed {
    logic valid;
    logic forward;
    logic refused;
    logic deliver;
    logic dup;
  } result_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // The host window and the trial take the places of the stored bitmap and
  // the trial of tbr_dd, so its window rules apply unchanged. Its seen bitmap
  // has no use here.
  function automatic tbr_dd_pkg::entry_t to_dd_entry(input node_t node);
    tbr_dd_pkg::entry_t entry;
    entry.valid   = node.valid;
    entry.mac     = node.mac;
    entry.last    = node.last;
    entry.base    = node.base;
    entry.seen    = '0;
    entry.stored  = node.host;
    entry.trial   = node.trial;
    entry.tbase   = node.tbase;
    entry.tseen_a = node.tseen_a;
    entry.tseen_b = node.tseen_b;
    entry.tstored = node.thost;
    entry.tlast   = node.tlast;
    return entry;
  endfunction

  function automatic tbr_dd_pkg::rule_t node_rule(input node_t node, input logic [SEQ_W-1:0] seq,
                                                  input logic port, input logic quiet,
                                                  input logic fresh);
    return tbr_dd_pkg::window_rule(to_dd_entry(node), seq, port, quiet, fresh);
  endfunction

  // outcome of a decided access, one-hot; rows outside C1 to C4 act as C5
  function automatic logic [OUTCOME_N-1:0] write_outcome(input logic hit,
                                                         input tbr_dd_pkg::row_e row);
    logic [OUTCOME_N-1:0] outcome;
    outcome = '0;
    if (!hit) outcome[OUTCOME_NEW] = 1'b1;
    else begin
      case (row)
        tbr_dd_pkg::ROW_C1: outcome[OUTCOME_C1] = 1'b1;
        tbr_dd_pkg::ROW_C2: outcome[OUTCOME_C2] = 1'b1;
        tbr_dd_pkg::ROW_C3: outcome[OUTCOME_C3] = 1'b1;
        tbr_dd_pkg::ROW_C4: outcome[OUTCOME_C4] = 1'b1;
        default: outcome[OUTCOME_C5] = 1'b1;
      endcase
    end
    return outcome;
  endfunction

endpackage
