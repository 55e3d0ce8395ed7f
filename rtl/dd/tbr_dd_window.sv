// =============================================================================
// tbr_dd_window.sv : sequence window update of one node entry
// =============================================================================

module tbr_dd_window
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input  entry_t              i_entry,
    input  row_e                i_row,
    input  logic                i_ahead_far,
    input  logic                i_trial_shift,
    input  logic                i_trial_far,
    input  logic   [ SEQ_W-1:0] i_seq,
    input  logic                i_port,
    input  logic                i_stored,
    input  logic   [TIME_W-1:0] i_now,
    output entry_t              o_entry,
    output logic                o_sub,
    output logic                o_host,
    output logic                o_out_of_window
);

  logic refresh;

  // ===========================================================================
  // Positions
  // ===========================================================================

  logic [POS_W-1:0] pos;
  logic [WIN_N-1:0] pos_bit;
  logic [WIN_N-1:0] store_bit;
  logic [WIN_N-1:0] tseen_any;

  assign pos       = i_seq[POS_W-1:0];
  assign pos_bit   = WIN_N'(1) << pos;
  assign store_bit = i_stored ? pos_bit : '0;
  assign tseen_any = i_entry.tseen_a | i_entry.tseen_b;

  // ===========================================================================
  // C4: window moves ahead
  // ===========================================================================

  // An open trial is always at least a window behind base, so no trial number
  // falls inside the moved window and the trial is simply dropped.
  logic [WIN_N-1:0] pass_span;

  assign pass_span = i_ahead_far ? '1 : ring_range_win(i_entry.base[POS_W-1:0] + 1'b1, pos);

  // ===========================================================================
  // C5: trial moves ahead or opens
  // ===========================================================================

  logic [WIN_N-1:0] trial_pass;

  assign trial_pass = (!i_trial_shift || i_trial_far) ? '1 : ring_range_win(
      i_entry.tbase[POS_W-1:0] + 1'b1, pos
  );

  // ===========================================================================
  // Result
  // ===========================================================================

  always_comb begin
    o_entry         = i_entry;
    o_sub           = 1'b1;
    o_host          = 1'b1;
    refresh         = 1'b1;
    o_out_of_window = 1'b0;

    case (i_row)
      ROW_C1: begin
        o_sub          = !i_entry.seen[pos];
        o_host         = !i_entry.stored[pos];
        o_entry.seen   = i_entry.seen | pos_bit;
        o_entry.stored = i_entry.stored | store_bit;
        o_entry.trial  = 1'b0;
      end
      ROW_C2: begin
        o_sub          = 1'b0;
        o_host         = !i_entry.tstored[pos];
        o_entry.base   = i_entry.tbase;
        o_entry.seen   = tseen_any | pos_bit;
        o_entry.stored = i_entry.tstored | store_bit;
        o_entry.trial  = 1'b0;
      end
      ROW_C3: begin
        o_sub           = !tseen_any[pos];
        o_host          = !i_entry.tstored[pos];
        refresh         = 1'b0;
        o_out_of_window = 1'b1;
        o_entry.tstored = i_entry.tstored | store_bit;
        o_entry.tlast   = i_now;
        if (i_port) o_entry.tseen_b = i_entry.tseen_b | pos_bit;
        else o_entry.tseen_a = i_entry.tseen_a | pos_bit;
      end
      ROW_C4: begin
        o_entry.base   = i_seq;
        o_entry.seen   = (i_entry.seen & ~pass_span) | pos_bit;
        o_entry.stored = (i_entry.stored & ~pass_span) | store_bit;
        o_entry.trial  = 1'b0;
      end
      default: begin
        refresh         = 1'b0;
        o_out_of_window = 1'b1;
        o_entry.trial   = 1'b1;
        o_entry.tbase   = i_seq;
        o_entry.tseen_a = (i_entry.tseen_a & ~trial_pass) | (i_port ? '0 : pos_bit);
        o_entry.tseen_b = (i_entry.tseen_b & ~trial_pass) | (i_port ? pos_bit : '0);
        o_entry.tstored = (i_entry.tstored & ~trial_pass) | store_bit;
        o_entry.tlast   = i_now;
      end
    endcase

    if (refresh) o_entry.last = i_now;
  end

endmodule
