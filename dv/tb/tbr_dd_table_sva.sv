// =============================================================================
// tbr_dd_table_sva.sv : table view of each duplicate-discard decision
// =============================================================================

// Bound into every tbr_dd. A copy of the node table follows the reset clear
// and every write of the unit. Whenever a port access reaches the first
// decision stage, every candidate it sees must be that copy's entry with the
// write of the access ahead applied: valid, owned by the access's MAC, live
// at the table time of the decision, and the node entry itself.
module tbr_dd_table_sva
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_clear,
    input logic    [  SET_W-1:0] i_clear_set,
    input write_t                i_write,
    input access_t               i_acc,
    input logic    [ TIME_W-1:0] i_now,
    input logic    [ TIME_W-1:0] i_oldest,
    input logic    [ENTRY_N-1:0] i_valid,
    input logic    [ENTRY_N-1:0] i_own,
    input logic    [ENTRY_N-1:0] i_live,
    input entry_t                i_entry
);

  localparam int unsigned BANK_ENTRY_N = BANK_N * WAY_N;

  // ===========================================================================
  // Copy of the table
  // ===========================================================================

  entry_t copy_r [ BANK_N] [SET_N][WAY_N];
  entry_t stash_r[STASH_N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < STASH_N; slot++) stash_r[slot].valid <= 1'b0;
    end else if (i_clear) begin
      for (int bank = 0; bank < BANK_N; bank++) begin
        for (int way = 0; way < WAY_N; way++) copy_r[bank][i_clear_set][way] <= '0;
      end
    end else if (i_write.valid) begin
      for (int bank = 0; bank < BANK_N; bank++) begin
        for (int way = 0; way < WAY_N; way++) begin
          if (i_write.put[bank*WAY_N+way]) copy_r[bank][i_write.set[bank]][way] <= i_write.data;
          else if (i_write.kill[bank*WAY_N+way]) copy_r[bank][i_write.set[bank]][way].valid <= 1'b0;
        end
      end
      for (int slot = 0; slot < STASH_N; slot++) begin
        if (i_write.put[BANK_ENTRY_N+slot]) stash_r[slot] <= i_write.data;
        else if (i_write.kill[BANK_ENTRY_N+slot]) stash_r[slot].valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Candidates as the copy holds them, with the write in flight
  // ===========================================================================

  entry_t [ENTRY_N-1:0] held;

  always_comb begin
    for (int bank = 0; bank < BANK_N; bank++) begin
      for (int way = 0; way < WAY_N; way++) begin
        held[bank*WAY_N+way] = copy_r[bank][i_acc.set[bank]][way];
        if (i_write.valid && (i_write.set[bank] == i_acc.set[bank])) begin
          if (i_write.put[bank*WAY_N+way]) held[bank*WAY_N+way] = i_write.data;
          else if (i_write.kill[bank*WAY_N+way]) held[bank*WAY_N+way].valid = 1'b0;
        end
      end
    end
    for (int slot = 0; slot < STASH_N; slot++) begin
      held[BANK_ENTRY_N+slot] = stash_r[slot];
      if (i_write.valid) begin
        if (i_write.put[BANK_ENTRY_N+slot]) held[BANK_ENTRY_N+slot] = i_write.data;
        else if (i_write.kill[BANK_ENTRY_N+slot]) held[BANK_ENTRY_N+slot].valid = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic port_access;

  assign port_access = i_acc.valid && (i_acc.kind == KIND_PORT);

  for (genvar e = 0; e < ENTRY_N; e++) begin : g_entry_sva
    a_view_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_access |-> i_valid[e] == held[e].valid);

    a_view_own :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_access |-> i_own[e] == (held[e].valid && (held[e].mac == i_acc.mac)));

    a_view_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_access |-> i_live[e] == (held[e].valid && time_live(
        held[e].last, i_oldest, i_now
    )));

    a_view_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_access && i_own[e] |-> i_entry == held[e]);
  end

endmodule

bind tbr_dd tbr_dd_table_sva u_table_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (clear),
    .i_clear_set(clear_set),
    .i_write    (write_r),
    .i_acc      (dec_acc),
    .i_now      (dec_now),
    .i_oldest   (dec_oldest),
    .i_valid    (u_decide.valid),
    .i_own      (u_decide.own),
    .i_live     (u_decide.live),
    .i_entry    (u_decide.hit_entry)
);
