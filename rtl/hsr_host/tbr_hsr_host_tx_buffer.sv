// =============================================================================
// tbr_hsr_host_tx_buffer.sv : one host frame buffer with its descriptors
// =============================================================================

module tbr_hsr_host_tx_buffer
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
#(
    parameter int unsigned WORDS       = HOST_NRM_WORDS,
    parameter int unsigned FILL_W      = HOST_NRM_FILL_W,
    parameter int unsigned SLOT_W      = 2,
    parameter int unsigned DIST_W      = 6,
    parameter int unsigned BYTES_MAX   = HSR_HOST_MAX,
    parameter int unsigned UNSENT_MAX  = HOST_UNSENT_MAX,
    parameter int unsigned MACRO_WORDS = 2048
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [SLOT_W-1:0] i_slot,

    // intake
    input  logic                   i_start,
    input  logic                   i_write,
    input  logic            [31:0] i_wdata,
    input  logic                   i_store,
    input  hsr_local_desc_t        i_desc,
    output logic                   o_room,

    // port streams
    input  logic            [PORT_N-1:0] i_up,
    output logic            [PORT_N-1:0] o_queued,
    output logic            [PORT_N-1:0] o_valid,
    output hsr_word_t       [PORT_N-1:0] o_word,
    output hsr_local_desc_t [PORT_N-1:0] o_desc,
    input  logic            [PORT_N-1:0] i_ready,

    // status
    output logic [FILL_W-1:0] o_fill,
    output logic              o_free,

    // low bits of the sequence counter and of the oldest held frame
    input  logic [DIST_W-1:0] i_seq,
    output logic [DIST_W-1:0] o_oldest
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // RAM depth rounded up to whole 2,048-word macros
  localparam int unsigned RAM_DEPTH = ((WORDS + MACRO_WORDS - 1) / MACRO_WORDS) * MACRO_WORDS;
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);

  localparam int unsigned FRAME_WORDS_MAX = (BYTES_MAX + 3) / 4;
  localparam int unsigned FRAME_WORDS_W = $clog2(FRAME_WORDS_MAX + 1);
  localparam int unsigned DESC_N = UNSENT_MAX;
  localparam int unsigned DESC_W = $clog2(DESC_N);
  localparam int unsigned IDX_W = DESC_W + 1;

  localparam logic [SLOT_W-1:0] READ_SLOT[PORT_N] = '{SLOT_W'(1), SLOT_W'(3)};

  // write side
  logic            [       ADDR_W-1:0]             wr_addr_r;
  logic            [       ADDR_W-1:0]             wr_addr_nxt;
  logic            [       ADDR_W-1:0]             wr_addr_inc;
  logic            [       ADDR_W-1:0]             wr_addr_end;
  logic            [       ADDR_W-1:0]             tail_r;
  logic            [       ADDR_W-1:0]             tail_nxt;

  // descriptors
  hsr_local_desc_t [       DESC_N-1:0]             desc_r;
  logic            [        IDX_W-1:0]             stored_idx_r;
  logic            [        IDX_W-1:0]             stored_idx_nxt;
  logic            [        IDX_W-1:0]             head_idx_r;
  logic            [FRAME_WORDS_W-1:0]             store_words;
  logic            [FRAME_WORDS_W-1:0]             free_words;
  logic            [       FILL_W-1:0]             fill_r;
  logic                                            free;
  logic                                            free_r;
  logic            [FRAME_WORDS_W-1:0]             free_words_r;
  logic                                            held;
  logic            [       DIST_W-1:0]             oldest_seq_r;

  // readers
  logic            [       PORT_N-1:0]             port_slot;
  logic            [       PORT_N-1:0][ IDX_W-1:0] fetch_idx;
  logic            [       PORT_N-1:0][ LEN_W-1:0] fetch_length;
  logic            [       PORT_N-1:0][ IDX_W-1:0] done_idx;
  logic            [       PORT_N-1:0]             port_done;
  logic            [       PORT_N-1:0]             read;
  logic            [       PORT_N-1:0][ADDR_W-1:0] read_addr;

  // RAM port
  logic                                            ram_en;
  logic            [       ADDR_W-1:0]             ram_addr;
  logic            [             31:0]             ram_rdata;

  // ===========================================================================
  // Write side
  // ===========================================================================

  // Each frame is written from the tail on. A dropped frame leaves the tail
  // where it was, so the next frame writes over its words.
  assign wr_addr_inc = (wr_addr_r == ADDR_W'(WORDS - 1)) ? '0 : wr_addr_r + 1'b1;
  assign wr_addr_end = i_write ? wr_addr_inc : wr_addr_r;
  assign wr_addr_nxt = i_start ? tail_r : wr_addr_end;

  // a store never meets a start, so the tail takes the address past the last word
  assign tail_nxt = i_store ? wr_addr_end : tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      tail_r    <= '0;
    end else begin
      wr_addr_r <= wr_addr_nxt;
      tail_r    <= tail_nxt;
    end
  end

  // ===========================================================================
  // Descriptors, fill and freeing
  // ===========================================================================

  assign stored_idx_nxt = stored_idx_r + IDX_W'(i_store);

  always_ff @(posedge i_clk) begin
    if (i_store) desc_r[stored_idx_r[DESC_W-1:0]] <= i_desc;
  end

  // A port that is down holds its done index at the stored index, so it
  // never keeps the head frame.
  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      port_done[port] = (done_idx[port] != head_idx_r);
    end
  end

  assign free        = (head_idx_r != stored_idx_r) && (&port_done);
  assign store_words = FRAME_WORDS_W'((i_desc.length + LEN_W'(3)) >> 2);
  assign free_words  = FRAME_WORDS_W'((desc_r[head_idx_r[DESC_W-1:0]].length + LEN_W'(3)) >> 2);

  // The freed words leave the fill one cycle after the head moves, to keep
  // the descriptor read out of the fill adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_idx_r <= '0;
      head_idx_r   <= '0;
      free_r       <= 1'b0;
      fill_r       <= '0;
    end else begin
      stored_idx_r <= stored_idx_nxt;
      if (free) head_idx_r <= head_idx_r + 1'b1;
      free_r <= free;
      fill_r <= fill_r + (i_store ? FILL_W'(store_words) : '0) -
                (free_r ? FILL_W'(free_words_r) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (free) free_words_r <= free_words;
  end

  assign o_room = (fill_r <= FILL_W'(WORDS - FRAME_WORDS_MAX));
  assign o_fill = fill_r;
  assign o_free = free_r;

  // ===========================================================================
  // Oldest held frame
  // ===========================================================================

  // An empty buffer takes the counter, the sequence of the next frame it can
  // hold, so its distance is zero. The register follows the head with the
  // same latency as the fill.
  assign held   = (head_idx_r != stored_idx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) oldest_seq_r <= '0;
    else if (held) oldest_seq_r <= desc_r[head_idx_r[DESC_W-1:0]].seq[DIST_W-1:0];
    else oldest_seq_r <= i_seq;
  end

  assign o_oldest = oldest_seq_r;

  // ===========================================================================
  // Port readers
  // ===========================================================================

  for (genvar port = 0; port < PORT_N; port++) begin : g_port
    assign port_slot[port]    = (i_slot == READ_SLOT[port]);
    assign fetch_length[port] = desc_r[fetch_idx[port][DESC_W-1:0]].length;
    assign o_desc[port]       = desc_r[done_idx[port][DESC_W-1:0]];

    tbr_hsr_host_tx_reader #(
        .WORDS    (WORDS),
        .ADDR_W   (ADDR_W),
        .IDX_W    (IDX_W),
        .BYTES_MAX(BYTES_MAX)
    ) u_reader (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_up            (i_up[port]),
        .i_slot          (port_slot[port]),
        .i_stored_idx    (stored_idx_r),
        .i_stored_idx_nxt(stored_idx_nxt),
        .i_tail_nxt      (tail_nxt),
        .o_fetch_idx     (fetch_idx[port]),
        .i_fetch_length  (fetch_length[port]),
        .o_done_idx      (done_idx[port]),
        .o_read          (read[port]),
        .o_read_addr     (read_addr[port]),
        .i_rdata         (ram_rdata),
        .o_queued        (o_queued[port]),
        .o_valid         (o_valid[port]),
        .o_word          (o_word[port]),
        .i_ready         (i_ready[port])
    );
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  // the slots keep the write and the two reads in separate cycles
  always_comb begin
    ram_addr = wr_addr_r;
    for (int port = 0; port < PORT_N; port++) begin
      if (read[port]) ram_addr = read_addr[port];
    end
  end

  assign ram_en = i_write || (|read);

  tbr_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(32)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (i_write),
      .i_addr (ram_addr),
      .i_wdata(i_wdata),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // one access per cycle
  a_ram_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_write, read}));

  // writes stay inside the room of one maximum frame past the tail
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> ((wr_addr_r >= tail_r) ? (wr_addr_r - tail_r) : (wr_addr_r + ADDR_W'(WORDS) - tail_r))
                < ADDR_W'(FRAME_WORDS_MAX));

  a_start_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && (i_store || i_write)));

  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_room);

  // no descriptor overflow
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_store |-> IDX_W'(stored_idx_r - head_idx_r) < IDX_W'(DESC_N));

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(WORDS));

  // the fill is the distance from the oldest held frame to the tail
  a_empty_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_idx_r == stored_idx_r && !free_r) == (fill_r == '0));

  // every port stands between the oldest held frame and the newest
  for (genvar port = 0; port < PORT_N; port++) begin : g_assert_port
    a_done_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      IDX_W'(done_idx[port] - head_idx_r) <= IDX_W'(stored_idx_r - head_idx_r));
  end
`endif

endmodule
