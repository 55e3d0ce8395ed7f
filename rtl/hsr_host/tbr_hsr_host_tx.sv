// =============================================================================
// tbr_hsr_host_tx.sv : HSR host transmit buffers shared by both ports
// =============================================================================

module tbr_hsr_host_tx
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
#(
    parameter int unsigned EXP_WORDS   = HOST_EXP_WORDS,
    parameter int unsigned NRM_WORDS   = HOST_NRM_WORDS,
    parameter int unsigned BYTES_MIN   = HSR_HOST_MIN,
    parameter int unsigned BYTES_MAX   = HSR_HOST_MAX,
    parameter int unsigned UNSENT_MAX  = HOST_UNSENT_MAX,
    parameter int unsigned MACRO_WORDS = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream from the host
    input  logic                   i_axis_tvalid,
    output logic                   o_axis_tready,
    input  logic [AXIS_DATA_W-1:0] i_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_axis_tkeep,
    input  logic                   i_axis_tlast,
    input  logic [AXIS_USER_W-1:0] i_axis_tuser,

    // local frames, indexed by the egress port
    input  logic            [PORT_N-1:0] i_up,
    output logic            [PORT_N-1:0] o_exp_queued,
    output logic            [PORT_N-1:0] o_exp_valid,
    output hsr_word_t       [PORT_N-1:0] o_exp_word,
    output hsr_local_desc_t [PORT_N-1:0] o_exp_desc,
    input  logic            [PORT_N-1:0] i_exp_ready,
    output logic            [PORT_N-1:0] o_nrm_queued,
    output logic            [PORT_N-1:0] o_nrm_valid,
    output hsr_word_t       [PORT_N-1:0] o_nrm_word,
    output hsr_local_desc_t [PORT_N-1:0] o_nrm_desc,
    input  logic            [PORT_N-1:0] i_nrm_ready,

    // status and events
    output logic           [HOST_EXP_FILL_W-1:0] o_exp_fill,
    output logic           [HOST_NRM_FILL_W-1:0] o_nrm_fill,
    output logic           [  HOST_UNSENT_W-1:0] o_unsent,
    output hsr_htx_count_t                       o_count
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int unsigned SLOT_W = 2;

  // the distance never passes UNSENT_MAX, so these low bits hold it
  localparam int unsigned DIST_W = $clog2(UNSENT_MAX) + 1;

  logic            [       SLOT_W-1:0] slot_r;
  logic                                write_slot;

  logic                                exp_start;
  logic                                nrm_start;
  logic                                express;
  logic                                write;
  logic            [             31:0] wdata;
  logic                                store;
  hsr_local_desc_t                     desc;
  logic                                drop;

  logic                                exp_room;
  logic                                nrm_room;
  logic                                exp_free;
  logic                                nrm_free;
  logic            [HOST_UNSENT_W-1:0] unsent_r;
  logic            [       DIST_W-1:0] next_seq;
  logic            [       DIST_W-1:0] exp_oldest_seq;
  logic            [       DIST_W-1:0] nrm_oldest_seq;
  logic            [       DIST_W-1:0] exp_distance;
  logic            [       DIST_W-1:0] nrm_distance;
  logic                                distance_full;

  // ===========================================================================
  // Buffer slots
  // ===========================================================================

  // slots 0 and 2 write, 1 reads for port A, 3 reads for port B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + 1'b1;
    end
  end

  assign write_slot = !slot_r[0];

  // ===========================================================================
  // Intake
  // ===========================================================================

  tbr_hsr_host_tx_intake #(
      .BYTES_MIN(BYTES_MIN),
      .BYTES_MAX(BYTES_MAX)
  ) u_intake (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write_slot (write_slot),
      .i_axis_tvalid(i_axis_tvalid),
      .o_axis_tready(o_axis_tready),
      .i_axis_tdata (i_axis_tdata),
      .i_axis_tkeep (i_axis_tkeep),
      .i_axis_tlast (i_axis_tlast),
      .i_axis_tuser (i_axis_tuser),
      .i_exp_room   (exp_room),
      .i_nrm_room   (nrm_room),
      .i_hold_off   (distance_full),
      .o_exp_start  (exp_start),
      .o_nrm_start  (nrm_start),
      .o_express    (express),
      .o_write      (write),
      .o_wdata      (wdata),
      .o_store      (store),
      .o_desc       (desc),
      .o_drop       (drop)
  );

  // ===========================================================================
  // Express and normal buffers
  // ===========================================================================

  tbr_hsr_host_tx_buffer #(
      .WORDS      (EXP_WORDS),
      .FILL_W     (HOST_EXP_FILL_W),
      .SLOT_W     (SLOT_W),
      .DIST_W     (DIST_W),
      .BYTES_MAX  (BYTES_MAX),
      .UNSENT_MAX (UNSENT_MAX),
      .MACRO_WORDS(MACRO_WORDS)
  ) u_exp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_slot  (slot_r),
      .i_start (exp_start),
      .i_write (write && express),
      .i_wdata (wdata),
      .i_store (store && express),
      .i_desc  (desc),
      .o_room  (exp_room),
      .i_up    (i_up),
      .o_queued(o_exp_queued),
      .o_valid (o_exp_valid),
      .o_word  (o_exp_word),
      .o_desc  (o_exp_desc),
      .i_ready (i_exp_ready),
      .o_fill  (o_exp_fill),
      .o_free  (exp_free),
      .i_seq   (next_seq),
      .o_oldest(exp_oldest_seq)
  );

  tbr_hsr_host_tx_buffer #(
      .WORDS      (NRM_WORDS),
      .FILL_W     (HOST_NRM_FILL_W),
      .SLOT_W     (SLOT_W),
      .DIST_W     (DIST_W),
      .BYTES_MAX  (BYTES_MAX),
      .UNSENT_MAX (UNSENT_MAX),
      .MACRO_WORDS(MACRO_WORDS)
  ) u_nrm (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_slot  (slot_r),
      .i_start (nrm_start),
      .i_write (write && !express),
      .i_wdata (wdata),
      .i_store (store && !express),
      .i_desc  (desc),
      .o_room  (nrm_room),
      .i_up    (i_up),
      .o_queued(o_nrm_queued),
      .o_valid (o_nrm_valid),
      .o_word  (o_nrm_word),
      .o_desc  (o_nrm_desc),
      .i_ready (i_nrm_ready),
      .o_fill  (o_nrm_fill),
      .o_free  (nrm_free),
      .i_seq   (next_seq),
      .o_oldest(nrm_oldest_seq)
  );

  // ===========================================================================
  // Sequence distance
  // ===========================================================================

  // The host is held off while the oldest frame that an up port still needs
  // is UNSENT_MAX or more sequence numbers behind the counter. Each
  // buffer gives its own oldest frame, and the larger distance counts.
  assign next_seq = desc.seq[DIST_W-1:0];
  assign exp_distance = next_seq - exp_oldest_seq;
  assign nrm_distance = next_seq - nrm_oldest_seq;
  assign distance_full = (exp_distance >= DIST_W'(UNSENT_MAX)) ||
                         (nrm_distance >= DIST_W'(UNSENT_MAX));

  // ===========================================================================
  // Unsent frames and events
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsent_r <= '0;
    end else begin
      unsent_r <= unsent_r + HOST_UNSENT_W'(store) - HOST_UNSENT_W'(exp_free) -
                  HOST_UNSENT_W'(nrm_free);
    end
  end

  assign o_unsent             = unsent_r;
  assign o_count.tx_stored    = store;
  assign o_count.tx_drop_size = drop;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_unsent_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unsent_r <= HOST_UNSENT_W'(UNSENT_MAX));

  a_distance_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (exp_distance <= DIST_W'(UNSENT_MAX)) && (nrm_distance <= DIST_W'(UNSENT_MAX)));

  // every unsent frame lies between the oldest one and the counter, so the
  // distance rule also bounds the unsent frames
  a_unsent_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (HOST_UNSENT_W'(exp_distance) >= unsent_r) || (HOST_UNSENT_W'(nrm_distance) >= unsent_r));

  // frames held in the buffers are the unsent frames
  a_unsent_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (unsent_r == '0) |-> (o_exp_fill == '0) && (o_nrm_fill == '0));
`endif

endmodule
