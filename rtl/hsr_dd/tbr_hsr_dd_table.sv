// =============================================================================
// tbr_hsr_dd_table.sv : node table RAMs, stash, read bypass and match
// =============================================================================

module tbr_hsr_dd_table
  import tbr_pkg::*;
  import tbr_hsr_dd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // read stage
    input access_t i_arb,

    // reset clear of the RAMs
    input logic             i_clear,
    input logic [SET_W-1:0] i_clear_set,

    // write stage, and the access in the update stage that writes next
    input write_t  i_write,
    input access_t i_update_acc,

    // time of the match stage
    input logic [TIME_W-1:0] i_now,
    input logic [TIME_W-1:0] i_oldest,
    input logic [TIME_W-1:0] i_recent,
    input logic [TIME_W-1:0] i_fresh,

    // decide stage
    output access_t               o_acc,
    output logic    [ENTRY_N-1:0] o_cand,
    output logic    [ENTRY_N-1:0] o_valid,
    output logic    [ENTRY_N-1:0] o_own,
    output logic    [ENTRY_N-1:0] o_live,
    output node_t                 o_own_entry,
    output logic    [ TIME_W-1:0] o_now,
    output logic    [ TIME_W-1:0] o_oldest,
    output logic    [ TIME_W-1:0] o_recent,
    output logic    [ TIME_W-1:0] o_fresh,
    output logic    [ BANK_N-1:0] o_ahead_set_eq,
    output logic                  o_ahead_mac_eq,

    // match stage, for the row of the entry that the access ahead writes
    output logic [SEQ_W-1:0] o_match_seq,
    output logic             o_match_port,

    output logic [STASH_W:0] o_stash_used
);

  // ===========================================================================
  // Bank RAMs, one per way
  // ===========================================================================

  // Reads come in even slots and writes in odd ones, so one port serves both.
  node_t [BANK_ENTRY_N-1:0] ram_rd;
  logic                     read;

  assign read = i_arb.valid && (i_arb.kind != KIND_PASS);

  for (genvar bank = 0; bank < BANK_N; bank++) begin : g_bank
    for (genvar way = 0; way < WAY_N; way++) begin : g_way
      localparam int unsigned E = bank * WAY_N + way;

      logic              write;
      logic              en;
      logic              we;
      logic  [SET_W-1:0] addr;
      node_t             wdata;

      assign write = i_write.valid && (i_write.put[E] || i_write.kill[E]);
      assign en    = i_clear || write || read;
      assign we    = i_clear || write;

      always_comb begin
        addr  = i_arb.set[bank];
        wdata = '0;
        if (i_clear) begin
          addr = i_clear_set;
        end else if (write) begin
          addr = i_write.set[bank];
          if (i_write.put[E]) wdata = i_write.data;
        end
      end

      tbr_ram_sp #(
          .DEPTH(SET_N),
          .WIDTH(NODE_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (en),
          .i_we   (we),
          .i_addr (addr),
          .i_wdata(wdata),
          .o_rdata(ram_rd[E])
      );
    end
  end

  // ===========================================================================
  // Stash
  // ===========================================================================

  node_t [STASH_N-1:0] stash_r;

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
        stash_r[slot].sent_a  <= i_write.data.sent_a;
        stash_r[slot].sent_b  <= i_write.data.sent_b;
        stash_r[slot].host    <= i_write.data.host;
        stash_r[slot].trial   <= i_write.data.trial;
        stash_r[slot].tbase   <= i_write.data.tbase;
        stash_r[slot].tseen_a <= i_write.data.tseen_a;
        stash_r[slot].tseen_b <= i_write.data.tseen_b;
        stash_r[slot].thost   <= i_write.data.thost;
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

  // ===========================================================================
  // Read bypass
  // ===========================================================================

  // The access four cycles ahead writes in the cycle after the read, which
  // the read data does not hold yet.
  access_t                    rd_acc;
  node_t   [BANK_ENTRY_N-1:0] rd_view;

  always_ff @(posedge i_clk) begin
    rd_acc <= i_arb;
    if (!i_rst_n) rd_acc.valid <= 1'b0;
  end

  always_comb begin
    for (int bank = 0; bank < BANK_N; bank++) begin
      for (int way = 0; way < WAY_N; way++) begin
        int unsigned e;
        e          = bank * WAY_N + way;
        rd_view[e] = ram_rd[e];
        if (i_write.valid && (i_write.set[bank] == rd_acc.set[bank])) begin
          if (i_write.put[e]) rd_view[e] = i_write.data;
          else if (i_write.kill[e]) rd_view[e].valid = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Match
  // ===========================================================================

  // No write falls in the match cycle, so the ways as bypassed and the stash
  // as held are the table of every access taken before, except the one two
  // cycles ahead, which the decide stage lays over.
  access_t                    m_acc;
  node_t   [BANK_ENTRY_N-1:0] m_bank;
  node_t   [     ENTRY_N-1:0] m_entry;
  logic    [     ENTRY_N-1:0] m_cand;
  logic    [     ENTRY_N-1:0] m_valid;
  logic    [     ENTRY_N-1:0] m_own;
  logic    [     ENTRY_N-1:0] m_live;
  node_t                      m_own_entry;
  logic                       m_port_access;

  always_ff @(posedge i_clk) begin
    m_acc  <= rd_acc;
    m_bank <= rd_view;
    if (!i_rst_n) m_acc.valid <= 1'b0;
  end

  assign m_port_access = (m_acc.kind == KIND_HDR) || (m_acc.kind == KIND_END);

  // a sweep looks at both sets and one stash entry, a port access at all
  always_comb begin
    m_cand = '0;
    if (m_acc.kind == KIND_SWEEP) begin
      m_cand[BANK_ENTRY_N-1:0]                    = '1;
      m_cand[BANK_ENTRY_N+32'(m_acc.sweep_stash)] = 1'b1;
    end else if (m_port_access) begin
      m_cand = '1;
    end
  end

  always_comb begin
    m_own_entry = '0;
    for (int e = 0; e < ENTRY_N; e++) begin
      m_entry[e] = (e < BANK_ENTRY_N) ? m_bank[e] : stash_r[e-BANK_ENTRY_N];
      m_valid[e] = m_cand[e] && m_entry[e].valid;
      m_own[e]   = m_valid[e] && m_port_access && (m_entry[e].mac == m_acc.mac);
      m_live[e]  = m_valid[e] && tbr_dd_pkg::time_live(m_entry[e].last, i_oldest, i_now);
      if (m_own[e]) m_own_entry = m_own_entry | m_entry[e];
    end
  end

  assign o_match_seq  = m_acc.seq;
  assign o_match_port = m_acc.port;

  // ===========================================================================
  // Decide stage registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_acc.valid <= 1'b0;
    else o_acc.valid <= m_acc.valid;
  end

  always_ff @(posedge i_clk) begin
    o_acc.kind        <= m_acc.kind;
    o_acc.source      <= m_acc.source;
    o_acc.port        <= m_acc.port;
    o_acc.mac         <= m_acc.mac;
    o_acc.set         <= m_acc.set;
    o_acc.sweep_stash <= m_acc.sweep_stash;
    o_acc.seq         <= m_acc.seq;
    o_acc.candidate   <= m_acc.candidate;
    o_acc.admitted    <= m_acc.admitted;
    o_acc.good        <= m_acc.good;
    o_acc.keep        <= m_acc.keep;
    o_acc.forwarded   <= m_acc.forwarded;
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
  // a read never shares a cycle with a write or the clear
  a_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read |-> !i_write.valid && !i_clear);

  // no write in the match cycle, which the match stage does not lay over
  a_match_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_acc.valid |-> !i_write.valid);

  // no two valid entries among the candidates hold the node of an access
  a_own_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_acc.valid |-> $onehot0(m_own));
`endif

endmodule
