// =============================================================================
// tbr_hsr_dd_decide.sv : hit, placement and window row of one access
// =============================================================================

module tbr_hsr_dd_decide
  import tbr_pkg::*;
  import tbr_hsr_dd_pkg::*;
(
    // access and its candidates, from the match stage
    input access_t               i_acc,
    input logic    [ENTRY_N-1:0] i_cand,
    input logic    [ENTRY_N-1:0] i_valid,
    input logic    [ENTRY_N-1:0] i_own,
    input logic    [ENTRY_N-1:0] i_live,
    input node_t                 i_own_entry,
    input logic    [ TIME_W-1:0] i_now,
    input logic    [ TIME_W-1:0] i_oldest,
    input logic    [ TIME_W-1:0] i_recent,
    input logic    [ TIME_W-1:0] i_fresh,
    input logic    [ BANK_N-1:0] i_ahead_set_eq,
    input logic                  i_ahead_mac_eq,

    // the access two cycles ahead, writing in this cycle, with the row of its
    // entry formed for this access in the cycle before
    input write_t            i_ahead,
    input tbr_dd_pkg::rule_t i_ahead_rule,

    output judge_t o_judge
);

  // ===========================================================================
  // Candidates after the write of the access ahead
  // ===========================================================================

  logic [ENTRY_N-1:0] ahead_put;
  logic [ENTRY_N-1:0] ahead_kill;
  logic               ahead_live;
  logic               port_access;
  logic [ENTRY_N-1:0] valid;
  logic [ENTRY_N-1:0] own;
  logic [ENTRY_N-1:0] live;

  assign port_access = (i_acc.kind == KIND_HDR) || (i_acc.kind == KIND_END);

  always_comb begin
    for (int e = 0; e < ENTRY_N; e++) begin
      logic here;
      here = i_ahead.valid && i_cand[e] && ((e >= BANK_ENTRY_N) || i_ahead_set_eq[e/WAY_N]);
      ahead_put[e] = here && i_ahead.put[e];
      ahead_kill[e] = here && i_ahead.kill[e];
    end
  end

  // the entry just written is judged at the time of this access
  assign ahead_live = tbr_dd_pkg::time_live(i_ahead.data.last, i_oldest, i_now);

  always_comb begin
    for (int e = 0; e < ENTRY_N; e++) begin
      if (ahead_put[e]) begin
        valid[e] = 1'b1;
        own[e]   = port_access && i_ahead_mac_eq;
        live[e]  = ahead_live;
      end else if (ahead_kill[e]) begin
        valid[e] = 1'b0;
        own[e]   = 1'b0;
        live[e]  = 1'b0;
      end else begin
        valid[e] = i_valid[e];
        own[e]   = i_own[e];
        live[e]  = i_live[e];
      end
    end
  end

  // ===========================================================================
  // Hit
  // ===========================================================================

  logic  [ENTRY_N-1:0] hit_vec;
  logic                pick_ahead;
  node_t               hit_entry;

  assign hit_vec    = own & live;
  // At most one candidate holds the node, so the entry is chosen by the MAC
  // alone and the live rule stays off the path to the window row.
  assign pick_ahead = |(own & ahead_put);
  assign hit_entry  = pick_ahead ? i_ahead.data : i_own_entry;

  // ===========================================================================
  // Window row
  // ===========================================================================

  tbr_dd_pkg::rule_t rule;
  logic              own_quiet;
  logic              own_fresh;

  assign own_quiet = !tbr_dd_pkg::time_live(i_own_entry.last, i_recent, i_now);
  assign own_fresh = tbr_dd_pkg::time_live(i_own_entry.tlast, i_fresh, i_now);
  assign rule = pick_ahead ? i_ahead_rule : node_rule(
      i_own_entry, i_acc.seq, i_acc.port, own_quiet, own_fresh
  );

  // ===========================================================================
  // Placement of a new node
  // ===========================================================================

  logic [ENTRY_N-1:0] free;
  logic [ FREE_W-1:0] free_n[BANK_N];
  logic [ENTRY_N-1:0] place;

  assign free = i_cand & ~(valid & live);

  always_comb begin
    for (int bank = 0; bank < BANK_N; bank++) begin
      free_n[bank] = '0;
      for (int way = 0; way < WAY_N; way++) begin
        free_n[bank] = free_n[bank] + FREE_W'(free[bank*WAY_N+way]);
      end
    end
  end

  // emptier set, bank 0 on a tie, lowest way; the stash only when both are full
  always_comb begin
    int unsigned bank;
    logic        found;
    place = '0;
    found = 1'b0;
    bank  = (free_n[0] >= free_n[1]) ? 0 : 1;
    if ((free_n[0] != '0) || (free_n[1] != '0)) begin
      for (int way = 0; way < WAY_N; way++) begin
        if (!found && free[bank*WAY_N+way]) begin
          place[bank*WAY_N+way] = 1'b1;
          found                 = 1'b1;
        end
      end
    end else begin
      for (int slot = 0; slot < STASH_N; slot++) begin
        if (!found && free[BANK_ENTRY_N+slot]) begin
          place[BANK_ENTRY_N+slot] = 1'b1;
          found                    = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  always_comb begin
    o_judge         = '0;
    o_judge.acc     = i_acc;
    o_judge.hit     = |hit_vec;
    o_judge.hit_vec = hit_vec;
    o_judge.entry   = hit_entry;
    o_judge.rule    = rule;
    o_judge.place   = place;
    o_judge.kill    = own & ~place;
    o_judge.aged    = i_cand & valid & ~live;
    o_judge.now     = i_now;
  end

endmodule
