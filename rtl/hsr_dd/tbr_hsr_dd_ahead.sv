// =============================================================================
// tbr_hsr_dd_ahead.sv : window row of the entry being written
// =============================================================================

module tbr_hsr_dd_ahead
  import tbr_pkg::*;
  import tbr_hsr_dd_pkg::*;
(
    // the access in the update stage, from the judge registers
    input logic  [    SEQ_W-1:0] i_seq,
    input logic                  i_port,
    input node_t                 i_entry,
    input logic                  i_trial_shift,
    input logic                  i_trial_far,
    input logic  [   TIME_W-1:0] i_judge_now,
    input logic  [OUTCOME_N-1:0] i_outcome,

    // the access in the match stage, which decides next
    input logic [ SEQ_W-1:0] i_match_seq,
    input logic              i_match_port,
    input logic [TIME_W-1:0] i_now,
    input logic [TIME_W-1:0] i_recent,
    input logic [TIME_W-1:0] i_fresh,

    output tbr_dd_pkg::rule_t o_rule
);

  // ===========================================================================
  // Written entry of each outcome
  // ===========================================================================

  // Only the fields that a row reads are set per outcome: base, trial, tbase,
  // the trial seen windows and the two times. Each is formed from the judge
  // registers, so the row does not wait for the window update.
  logic  [POS_W-1:0] pos;
  logic  [WIN_N-1:0] pos_bit;
  logic  [WIN_N-1:0] trial_pass;
  node_t             written    [OUTCOME_N];

  assign pos = i_seq[POS_W-1:0];
  assign pos_bit = WIN_N'(1) << pos;
  assign trial_pass = (!i_trial_shift || i_trial_far) ? '1 : tbr_dd_pkg::ring_range_win(
      i_entry.tbase[POS_W-1:0] + 1'b1, pos
  );

  always_comb begin
    for (int outcome = 0; outcome < OUTCOME_N; outcome++) begin
      written[outcome]       = i_entry;
      written[outcome].trial = 1'b0;
      written[outcome].last  = i_judge_now;
    end

    // new node
    written[OUTCOME_NEW]      = '0;
    written[OUTCOME_NEW].base = i_seq;
    written[OUTCOME_NEW].last = i_judge_now;

    // confirm
    written[OUTCOME_C2].base  = i_entry.tbase;

    // trial window
    written[OUTCOME_C3].trial = i_entry.trial;
    written[OUTCOME_C3].last  = i_entry.last;
    written[OUTCOME_C3].tlast = i_judge_now;
    if (i_port) written[OUTCOME_C3].tseen_b = i_entry.tseen_b | pos_bit;
    else written[OUTCOME_C3].tseen_a = i_entry.tseen_a | pos_bit;

    // ahead
    written[OUTCOME_C4].base    = i_seq;

    // behind, trial moves or opens
    written[OUTCOME_C5].trial   = 1'b1;
    written[OUTCOME_C5].last    = i_entry.last;
    written[OUTCOME_C5].tlast   = i_judge_now;
    written[OUTCOME_C5].tbase   = i_seq;
    written[OUTCOME_C5].tseen_a = (i_entry.tseen_a & ~trial_pass) | (i_port ? '0 : pos_bit);
    written[OUTCOME_C5].tseen_b = (i_entry.tseen_b & ~trial_pass) | (i_port ? pos_bit : '0);
  end

  // ===========================================================================
  // Row of each outcome, then the outcome taken
  // ===========================================================================

  tbr_dd_pkg::rule_t [OUTCOME_N-1:0] rule;

  always_comb begin
    for (int outcome = 0; outcome < OUTCOME_N; outcome++) begin
      logic quiet;
      logic fresh;
      quiet         = !tbr_dd_pkg::time_live(written[outcome].last, i_recent, i_now);
      fresh         = tbr_dd_pkg::time_live(written[outcome].tlast, i_fresh, i_now);
      rule[outcome] = node_rule(written[outcome], i_match_seq, i_match_port, quiet, fresh);
    end
  end

  always_comb begin
    o_rule = '0;
    for (int outcome = 0; outcome < OUTCOME_N; outcome++) begin
      if (i_outcome[outcome]) o_rule = o_rule | rule[outcome];
    end
  end

endmodule
