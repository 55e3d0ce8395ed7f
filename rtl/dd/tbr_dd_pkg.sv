// =============================================================================
// tbr_dd_pkg.sv : duplicate discard types and helpers
// =============================================================================

package tbr_dd_pkg;

  import tbr_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // The proofs run the unit at a reduced size: two sets of one way in each
  // bank and two stash entries hold any four nodes, with an 8-frame window
  // and sequence numbers of five bits. The trial window is as wide as the
  // main window at both sizes.
`ifdef TBR_DD_PROOF_SIZE
  localparam int unsigned SET_N = 2;
  localparam int unsigned SET_W = 1;
  localparam int unsigned WAY_N = 1;
  localparam int unsigned STASH_N = 2;
  localparam int unsigned STASH_W = 1;
  localparam int unsigned WIN_N = 8;
  localparam int unsigned SWEEP_PERIOD = 8;
  localparam int unsigned SEQ_W = 5;
`else
  localparam int unsigned SET_N = 256;
  localparam int unsigned SET_W = 8;
  localparam int unsigned WAY_N = 4;
  localparam int unsigned STASH_N = 16;
  localparam int unsigned STASH_W = 4;
  localparam int unsigned WIN_N = WINDOW_N;
  localparam int unsigned SWEEP_PERIOD = 2048;
  localparam int unsigned SEQ_W = 16;
`endif

  localparam int unsigned BANK_N = 2;
  localparam int unsigned ENTRY_N = BANK_N * WAY_N + STASH_N;  // candidates of one access
  localparam int unsigned POS_W = $clog2(WIN_N);
  localparam int unsigned FREE_W = $clog2(WAY_N + 1);
  localparam int unsigned TIME_W = 16;

  // An access waits at most two cycles for the table: one for an access
  // taken in the cycle before and one for port A in the same cycle.
  localparam int unsigned LAG_MAX = 2;
  localparam int unsigned LAG_W = 2;

  localparam logic [7:0] HASH_POLY0 = 8'h07;
  localparam logic [7:0] HASH_POLY1 = 8'h1D;

  localparam logic [TIME_W-1:0] FORGET_RESET = 16'd400;
  localparam logic [TIME_W-1:0] FORGET_MAX = 16'd60000;

  // A trial confirms only once the main window has had no refresh for
  // QUIET_TIME, and a trial with no decision for TRIAL_LIFE counts as closed.
  localparam logic [TIME_W-1:0] QUIET_TIME = 16'd100;
  localparam logic [TIME_W-1:0] TRIAL_LIFE = 16'd20;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [CFG_ADDR_W-1:0] REG_CTRL = 16'h0000;
  localparam logic [CFG_ADDR_W-1:0] REG_FORGET = 16'h0004;
  localparam logic [CFG_ADDR_W-1:0] REG_STASH_USED = 16'h0008;
  localparam logic [CFG_ADDR_W-1:0] REG_DUPLICATE = 16'h0010;
  localparam logic [CFG_ADDR_W-1:0] REG_OUT_OF_WINDOW = 16'h0014;
  localparam logic [CFG_ADDR_W-1:0] REG_WRONG_LAN = 16'h0018;
  localparam logic [CFG_ADDR_W-1:0] REG_TABLE_FULL = 16'h001C;
  localparam logic [CFG_ADDR_W-1:0] REG_NODE_NEW = 16'h0020;
  localparam logic [CFG_ADDR_W-1:0] REG_AGED_OUT = 16'h0024;

  localparam int unsigned CNT_N = 6;
  localparam int unsigned CNT_DUPLICATE = 0;
  localparam int unsigned CNT_OUT_OF_WINDOW = 1;
  localparam int unsigned CNT_WRONG_LAN = 2;
  localparam int unsigned CNT_TABLE_FULL = 3;
  localparam int unsigned CNT_NODE_NEW = 4;
  localparam int unsigned CNT_AGED_OUT = 5;
  localparam int unsigned AGED_INC_W = 5;  // up to nine entries per sweep

  // ===========================================================================
  // Table entry
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic [47:0]       mac;
    logic [TIME_W-1:0] last;
    logic [SEQ_W-1:0]  base;
    logic [WIN_N-1:0]  seen;
    logic [WIN_N-1:0]  stored;
    logic              trial;
    logic [SEQ_W-1:0]  tbase;
    logic [WIN_N-1:0]  tseen_a;
    logic [WIN_N-1:0]  tseen_b;
    logic [WIN_N-1:0]  tstored;
    logic [TIME_W-1:0] tlast;
  } entry_t;

  localparam int unsigned ENTRY_BITS = $bits(entry_t);

  // ===========================================================================
  // Pipeline access
  // ===========================================================================

  typedef enum logic [1:0] {
    KIND_PORT  = 2'd0,  // port request that uses the table
    KIND_PASS  = 2'd1,  // port request answered without the table
    KIND_SWEEP = 2'd2
  } kind_e;

  typedef struct packed {
    logic                         valid;
    kind_e                        kind;
    logic                         port;
    logic [LAG_W-1:0]             lag;          // cycles waited for the table
    logic [47:0]                  mac;
    logic [BANK_N-1:0][SET_W-1:0] set;
    logic [STASH_W-1:0]           sweep_stash;
    logic [SEQ_W-1:0]             seq;
    logic                         stored;
    logic                         good;
    logic                         prp;
    logic                         wrong_lan;
    logic [3:0]                   lan_id;
  } access_t;

  // table writes of one access, as seen by the bypass
  typedef struct packed {
    logic                         valid;
    logic [BANK_N-1:0][SET_W-1:0] set;
    logic [ENTRY_N-1:0]           put;    // entry written with data
    logic [ENTRY_N-1:0]           kill;   // entries invalidated
    entry_t                       data;
    logic [TIME_W-1:0]            now;
  } write_t;

  // window rule of a hit, chosen in the first decision stage
  typedef enum logic [2:0] {
    ROW_C1 = 3'd1,  // main window
    ROW_C2 = 3'd2,  // other LAN confirms the trial
    ROW_C3 = 3'd3,  // trial window
    ROW_C4 = 3'd4,  // ahead of the main window
    ROW_C5 = 3'd5   // behind the window, trial moves or opens
  } row_e;

  typedef struct packed {
    row_e row;
    logic ahead_far;    // C4 passes the whole window
    logic trial_shift;  // C5 moves an open trial ahead
    logic trial_far;    // and passes the whole trial
  } rule_t;

  // first decision stage to second
  typedef struct packed {
    access_t            acc;
    logic               hit;
    logic [ENTRY_N-1:0] hit_vec;
    entry_t             entry;    // node entry of a hit
    rule_t              rule;
    logic [ENTRY_N-1:0] place;
    logic [ENTRY_N-1:0] kill;
    logic [ENTRY_N-1:0] aged;
    logic [TIME_W-1:0]  now;
  } judge_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [SET_W-1:0] mac_hash(input logic [47:0] mac, input logic [7:0] poly);
    logic [7:0] crc;
    crc = '0;
    for (int byte_idx = 5; byte_idx >= 0; byte_idx--) begin
      crc = crc ^ mac[byte_idx*8+:8];
      for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
        if (crc[7]) crc = (crc << 1) ^ poly;
        else crc = crc << 1;
      end
    end
    return crc[SET_W-1:0];
  endfunction

  // An entry is live while last lies in the circular span from the oldest
  // live time to now, both included. The oldest time is formed once a cycle,
  // so no subtraction is needed for each entry.
  function automatic logic time_live(input logic [TIME_W-1:0] last, input logic [TIME_W-1:0] oldest,
                                     input logic [TIME_W-1:0] now);
    logic from_oldest;
    logic to_now;
    from_oldest = (last >= oldest);
    to_now      = (last <= now);
    return (oldest <= now) ? (from_oldest && to_now) : (from_oldest || to_now);
  endfunction

  // positions lo to hi of a circular bitmap, both included
  function automatic logic [WIN_N-1:0] ring_range_win(input logic [POS_W-1:0] lo,
                                                      input logic [POS_W-1:0] hi);
    logic [WIN_N-1:0] from_lo;
    logic [WIN_N-1:0] to_hi;
    for (int pos = 0; pos < WIN_N; pos++) begin
      from_lo[pos] = (POS_W'(pos) >= lo);
      to_hi[pos]   = (POS_W'(pos) <= hi);
    end
    return (lo <= hi) ? (from_lo & to_hi) : (from_lo | to_hi);
  endfunction

  // Window row of a copy of sequence number seq from the given port. quiet
  // tells that the main window has had no refresh for QUIET_TIME, and fresh
  // that the trial has had a decision within TRIAL_LIFE.
  function automatic rule_t window_rule(input entry_t entry, input logic [SEQ_W-1:0] seq,
                                        input logic port, input logic quiet, input logic fresh);
    logic  [SEQ_W-1:0] ahead;
    logic  [SEQ_W-1:0] behind;
    logic  [SEQ_W-1:0] trial_ahead;
    logic  [SEQ_W-1:0] trial_behind;
    logic  [WIN_N-1:0] tseen_other;
    logic              in_window;
    logic              open;
    logic              in_trial;
    logic              confirm;
    logic              is_ahead;
    rule_t             rule;

    ahead        = seq - entry.base;
    behind       = entry.base - seq;
    trial_ahead  = seq - entry.tbase;
    trial_behind = entry.tbase - seq;
    tseen_other  = port ? entry.tseen_a : entry.tseen_b;

    in_window    = (behind <= SEQ_W'(WIN_N - 1));
    open         = entry.trial && fresh;
    in_trial     = open && (trial_behind <= SEQ_W'(WIN_N - 1));
    confirm      = in_trial && quiet && tseen_other[seq[POS_W-1:0]];
    is_ahead     = (ahead != '0) && !ahead[SEQ_W-1];

    if (in_window) rule.row = ROW_C1;
    else if (confirm) rule.row = ROW_C2;
    else if (in_trial) rule.row = ROW_C3;
    else if (is_ahead) rule.row = ROW_C4;
    else rule.row = ROW_C5;
    rule.ahead_far   = (ahead[SEQ_W-1:POS_W] != '0);
    rule.trial_shift = open && (trial_ahead != '0) && !trial_ahead[SEQ_W-1];
    rule.trial_far   = (trial_ahead[SEQ_W-1:POS_W] != '0);
    return rule;
  endfunction

endpackage
