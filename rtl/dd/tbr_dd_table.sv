// =============================================================================
// tbr_dd_table.sv : node table RAMs, stash, bypass and match
// =============================================================================

module tbr_dd_table
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // arbitration stage
    input access_t i_arb,

    // reset clear of the RAMs
    input logic             i_clear,
    input logic [SET_W-1:0] i_clear_set,

    // write stage, and the access in the update stage that writes next
    input write_t  i_write,
    input access_t i_update_acc,

    // settings and time
    input logic [TIME_W-1:0] i_now,
    input logic [TIME_W-1:0] i_oldest,
    input logic [TIME_W-1:0] i_recent,
    input logic [TIME_W-1:0] i_fresh,

    // decision stage
    output access_t               o_acc,
    output logic    [ENTRY_N-1:0] o_cand,
    output logic    [ENTRY_N-1:0] o_valid,
    output logic    [ENTRY_N-1:0] o_own,
    output logic    [ENTRY_N-1:0] o_live,
    output entry_t                o_own_entry,
    output logic    [ TIME_W-1:0] o_now,
    output logic    [ TIME_W-1:0] o_oldest,
    output logic    [ TIME_W-1:0] o_recent,
    output logic    [ TIME_W-1:0] o_fresh,
    output logic    [ BANK_N-1:0] o_ahead_set_eq,
    output logic                  o_ahead_mac_eq,

    // match stage, which decides in the cycle after the write stage of the
    // access in the update stage
    output logic [SEQ_W-1:0] o_match_seq,
    output logic             o_match_port,

    output logic [STASH_W:0] o_stash_used
);

  localparam int unsigned BANK_ENTRY_N = BANK_N * WAY_N;

  // ===========================================================================
  // Bank RAMs, one per way
  // ===========================================================================

  entry_t [BANK_ENTRY_N-1:0]            ram_r;
  logic                                 log_valid_r;
  logic   [      BANK_N-1:0][SET_W-1:0] log_set_r;
  logic   [     ENTRY_N-1:0]            log_put_r;
  logic   [     ENTRY_N-1:0]            log_kill_r;
  entry_t                               log_data_r;

  for (genvar bank = 0; bank < BANK_N; bank++) begin : g_bank
    for (genvar way = 0; way < WAY_N; way++) begin : g_way
      localparam int unsigned E = bank * WAY_N + way;

      logic               wr_en;
      logic   [SET_W-1:0] wr_addr;
      entry_t             wr_data;

      always_comb begin
        wr_en   = 1'b0;
        wr_addr = i_write.set[bank];
        wr_data = '0;
        if (i_clear) begin
          wr_en   = 1'b1;
          wr_addr = i_clear_set;
        end else if (i_write.valid && (i_write.put[E] || i_write.kill[E])) begin
          wr_en   = 1'b1;
          wr_data = i_write.put[E] ? i_write.data : '0;
        end
      end

      tbr_ram_1r1w #(
          .DEPTH(SET_N),
          .WIDTH(ENTRY_BITS)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (wr_en),
          .i_wr_addr(wr_addr),
          .i_wr_data(wr_data),
          .i_rd_en  (i_arb.valid && (i_arb.kind != KIND_PASS)),
          .i_rd_addr(i_arb.set[bank]),
          .o_rd_data(ram_r[E])
      );
    end
  end

  // ===========================================================================
  // Stash
  // ===========================================================================

  entry_t [STASH_N-1:0] stash_r;

  for (genvar slot = 0; slot < STASH_N; slot++) begin : g_stash
    localparam int unsigned E = BANK_ENTRY_N + slot;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stash_r[slot].valid <= 1'b0;
      end else if (i_write.valid && i_write.put[E]) begin
        stash_r[slot].valid <= 1'b1;
      end else if (i_write.valid && i_write.kill[E]) begin
        stash_r[slot].valid <= 1'b0;
      end
    end

    // contents behind the valid bit
    always_ff @(posedge i_clk) begin
      if (i_write.valid && i_write.put[E]) begin
        stash_r[slot].mac     <= i_write.data.mac;
        stash_r[slot].last    <= i_write.data.last;
        stash_r[slot].base    <= i_write.data.base;
        stash_r[slot].seen    <= i_write.data.seen;
        stash_r[slot].stored  <= i_write.data.stored;
        stash_r[slot].trial   <= i_write.data.trial;
        stash_r[slot].tbase   <= i_write.data.tbase;
        stash_r[slot].tseen_a <= i_write.data.tseen_a;
        stash_r[slot].tseen_b <= i_write.data.tseen_b;
        stash_r[slot].tstored <= i_write.data.tstored;
        stash_r[slot].tlast   <= i_write.data.tlast;
      end
    end
  end

  always_comb begin
    o_stash_used = '0;
    for (int slot = 0; slot < STASH_N; slot++) begin
      o_stash_used = o_stash_used + (STASH_W + 1)'(stash_r[slot].valid);
    end
  end

  // previous write, which a read in its own cycle did not see
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) log_valid_r <= 1'b0;
    else log_valid_r <= i_write.valid;
  end

  always_ff @(posedge i_clk) begin
    log_set_r  <= i_write.set;
    log_put_r  <= i_write.put;
    log_kill_r <= i_write.kill;
    log_data_r <= i_write.data;
  end

  // ===========================================================================
  // Read stage: bypass of the two writes the read missed
  // ===========================================================================

  access_t                    rd_acc;
  entry_t  [BANK_ENTRY_N-1:0] rd_view;

  // only the valid bit is reset; the fields follow it
  always_ff @(posedge i_clk) begin
    rd_acc <= i_arb;
    if (!i_rst_n) rd_acc.valid <= 1'b0;
  end

  // newest first: the write in flight now, then the one before
  always_comb begin
    for (int bank = 0; bank < BANK_N; bank++) begin
      for (int way = 0; way < WAY_N; way++) begin
        int unsigned e;
        e          = bank * WAY_N + way;
        rd_view[e] = ram_r[e];
        if (log_valid_r && (log_set_r[bank] == rd_acc.set[bank])) begin
          if (log_put_r[e]) rd_view[e] = log_data_r;
          else if (log_kill_r[e]) rd_view[e].valid = 1'b0;
        end
        if (i_write.valid && (i_write.set[bank] == rd_acc.set[bank])) begin
          if (i_write.put[e]) rd_view[e] = i_write.data;
          else if (i_write.kill[e]) rd_view[e].valid = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Match stage: bypass of the write in flight, compare and age
  // ===========================================================================

  access_t                    m_acc;
  entry_t  [BANK_ENTRY_N-1:0] m_bank;
  logic    [      BANK_N-1:0] m_write_set_eq;
  entry_t  [     ENTRY_N-1:0] m_stored;
  logic    [     ENTRY_N-1:0] m_cand;
  logic    [     ENTRY_N-1:0] m_put;
  logic    [     ENTRY_N-1:0] m_kill;
  logic                       m_write_own;
  logic                       m_write_live;
  logic    [     ENTRY_N-1:0] m_valid;
  logic    [     ENTRY_N-1:0] m_own;
  logic    [     ENTRY_N-1:0] m_live;
  entry_t                     m_own_entry;

  // The set match of the write in flight is formed a cycle early, from the
  // access in the update stage, to keep the compare off the bypass path.
  always_ff @(posedge i_clk) begin
    m_acc  <= rd_acc;
    m_bank <= rd_view;
    for (int bank = 0; bank < BANK_N; bank++) begin
      m_write_set_eq[bank] <= (i_update_acc.set[bank] == rd_acc.set[bank]);
    end
    if (!i_rst_n) m_acc.valid <= 1'b0;
  end

  // a sweep looks at both sets and one stash entry, a port access at all
  always_comb begin
    m_cand = '0;
    if (m_acc.kind == KIND_SWEEP) begin
      m_cand[BANK_ENTRY_N-1:0]                    = '1;
      m_cand[BANK_ENTRY_N+32'(m_acc.sweep_stash)] = 1'b1;
    end else if (m_acc.kind == KIND_PORT) begin
      m_cand = '1;
    end
  end

  // entries as stored, and where the write in flight lands
  always_comb begin
    for (int e = 0; e < ENTRY_N; e++) begin
      logic here;
      if (e < BANK_ENTRY_N) begin
        m_stored[e] = m_bank[e];
        here        = i_write.valid && m_write_set_eq[e/WAY_N];
      end else begin
        m_stored[e] = stash_r[e-BANK_ENTRY_N];
        here        = i_write.valid;
      end
      m_put[e]  = here && i_write.put[e];
      m_kill[e] = here && i_write.kill[e];
    end
  end

  // the written entry is compared beside the stored ones, not behind a mux
  assign m_write_own  = (m_acc.kind == KIND_PORT) && (i_write.data.mac == m_acc.mac);
  assign m_write_live = time_live(i_write.data.last, i_oldest, i_now);

  always_comb begin
    entry_t own_stored;
    own_stored = '0;
    for (int e = 0; e < ENTRY_N; e++) begin
      logic valid;
      logic own;
      valid = m_cand[e] && m_stored[e].valid;
      own   = valid && (m_acc.kind == KIND_PORT) && (m_stored[e].mac == m_acc.mac);
      if (m_put[e]) begin
        m_valid[e] = m_cand[e];
        m_own[e]   = m_cand[e] && m_write_own;
        m_live[e]  = m_cand[e] && m_write_live;
      end else if (m_kill[e]) begin
        m_valid[e] = 1'b0;
        m_own[e]   = 1'b0;
        m_live[e]  = 1'b0;
      end else begin
        m_valid[e] = valid;
        m_own[e]   = own;
        m_live[e]  = valid && time_live(m_stored[e].last, i_oldest, i_now);
        if (own) own_stored = own_stored | m_stored[e];
      end
    end
    m_own_entry = (|(m_own & m_put)) ? i_write.data : own_stored;
  end

  assign o_match_seq  = m_acc.seq;
  assign o_match_port = m_acc.port;

  // ===========================================================================
  // Decision stage registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_acc.valid <= 1'b0;
    else o_acc.valid <= m_acc.valid;
  end

  always_ff @(posedge i_clk) begin
    o_acc.kind        <= m_acc.kind;
    o_acc.port        <= m_acc.port;
    o_acc.lag         <= m_acc.lag;
    o_acc.mac         <= m_acc.mac;
    o_acc.set         <= m_acc.set;
    o_acc.sweep_stash <= m_acc.sweep_stash;
    o_acc.seq         <= m_acc.seq;
    o_acc.stored      <= m_acc.stored;
    o_acc.good        <= m_acc.good;
    o_acc.prp         <= m_acc.prp;
    o_acc.wrong_lan   <= m_acc.wrong_lan;
    o_acc.lan_id      <= m_acc.lan_id;
    o_cand            <= m_cand;
    o_valid           <= m_valid;
    o_own             <= m_own;
    o_live            <= m_live;
    o_own_entry       <= m_own_entry;
    o_now             <= i_now;
    o_oldest          <= i_oldest;
    o_recent          <= i_recent;
    o_fresh           <= i_fresh;

    // the access now in the update stage writes while this one decides
    for (int bank = 0; bank < BANK_N; bank++) begin
      o_ahead_set_eq[bank] <= (i_update_acc.set[bank] == m_acc.set[bank]);
    end
    o_ahead_mac_eq <= (i_update_acc.mac == m_acc.mac);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // no two valid entries among the candidates hold the node of a port access
  a_own_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_acc.valid && (m_acc.kind == KIND_PORT) |-> $onehot0(
      m_own
  ));

  // a read never coincides with the reset clear
  a_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> !(i_arb.valid && (i_arb.kind != KIND_PASS)) && !i_write.valid);
`endif

endmodule
