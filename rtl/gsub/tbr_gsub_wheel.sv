// =============================================================================
// tbr_gsub_wheel.sv : microsecond timer wheel of 256 slots
// =============================================================================

module tbr_gsub_wheel
  import tbr_pkg::*;
  import tbr_gsub_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_tick_us,
    output logic [US_W-1:0] o_now_us,
    output logic            o_init_done,

    // insert from a frame commit
    input logic              i_insert_valid,
    input logic [ SUB_W-1:0] i_insert_sub,
    input logic [SLOT_W-1:0] i_insert_slot,

    // deadline checks, answered in the cycle after the grant
    output logic             o_check_req,
    output logic [SUB_W-1:0] o_check_sub,
    output logic [ US_W-1:0] o_check_us,
    input  logic             i_check_gnt,
    input  logic             i_check_ret,
    input  logic [SUB_W-1:0] i_check_ret_sub,
    input  logic             i_check_keep
);

  localparam int unsigned PENDING_W = 4;

  typedef enum logic [2:0] {
    SC_IDLE,
    SC_LOAD,
    SC_WAIT,
    SC_SCAN,
    SC_STORE
  } scan_state_e;

  // ===========================================================================
  // Time and clear after reset
  // ===========================================================================

  logic [     US_W-1:0] now_us_r;
  logic [     US_W-1:0] next_us_r;
  logic [     US_W-1:0] scan_us_r;
  logic [PENDING_W-1:0] pending_r;
  logic [     SLOT_W:0] init_ptr_r;
  logic                 init_done;
  logic                 visit_start;

  assign init_done   = init_ptr_r[SLOT_W];
  assign o_init_done = init_done;
  assign o_now_us    = now_us_r;

  // the tick is registered first, because it arrives late from the clock unit
  logic tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r     <= 1'b0;
      now_us_r   <= '0;
      next_us_r  <= US_W'(1);
      scan_us_r  <= '0;
      pending_r  <= '0;
      init_ptr_r <= '0;
    end else begin
      tick_r <= i_tick_us;
      if (tick_r) now_us_r <= now_us_r + 1'b1;
      if (!init_done) init_ptr_r <= init_ptr_r + 1'b1;

      // slots passed during the clear hold nothing
      if (!init_done) begin
        if (tick_r) next_us_r <= next_us_r + 1'b1;
      end else begin
        if (visit_start) begin
          scan_us_r <= next_us_r;
          next_us_r <= next_us_r + 1'b1;
        end
        pending_r <= pending_r + PENDING_W'(tick_r) - PENDING_W'(visit_start);
      end
    end
  end

  // ===========================================================================
  // Wheel RAM ports
  // ===========================================================================

  logic              rd_en;
  logic [SLOT_W-1:0] rd_addr;
  logic [ SUB_N-1:0] rd_data;
  logic              wr_en;
  logic [SLOT_W-1:0] wr_addr;
  logic [ SUB_N-1:0] wr_data;

  logic [SLOT_W-1:0] rd_addr_r;
  logic              wlast_valid_r;
  logic [SLOT_W-1:0] wlast_addr_r;
  logic [ SUB_N-1:0] wlast_data_r;
  logic [ SUB_N-1:0] rd_fwd;

  // a read returns old data when the slot is written in its cycle
  assign rd_fwd = (wlast_valid_r && wlast_addr_r == rd_addr_r) ? wlast_data_r : rd_data;

  tbr_ram_1r1w #(
      .DEPTH(SLOT_N),
      .WIDTH(SUB_N)
  ) u_wheel_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wlast_valid_r <= 1'b0;
    end else begin
      wlast_valid_r <= wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) rd_addr_r <= rd_addr;
    wlast_addr_r <= wr_addr;
    wlast_data_r <= wr_data;
  end

  // ===========================================================================
  // Inserts: read, then set the bit and write
  // ===========================================================================

  scan_state_e              state_r;
  logic        [SLOT_W-1:0] slot_r;
  logic        [ SUB_N-1:0] todo_r;
  logic        [ SUB_N-1:0] keep_r;
  logic                     req_valid_r;
  logic        [ SUB_W-1:0] req_sub_r;
  logic                     outstanding_r;

  logic                     hold;
  logic                     ins_merge;
  logic                     ins_read;
  logic                     ins1_valid_r;
  logic        [ SUB_W-1:0] ins1_sub_r;
  logic        [SLOT_W-1:0] ins1_slot_r;
  logic                     ins_write;
  logic                     scan_read;
  logic                     store_write;

  assign ins_write = ins1_valid_r;
  assign store_write = (state_r == SC_STORE) && !ins_write;
  assign hold        = (state_r inside {SC_LOAD, SC_WAIT, SC_SCAN})
                       || (state_r == SC_STORE && !store_write);
  assign ins_merge = i_insert_valid && hold && (i_insert_slot == slot_r);
  assign ins_read = i_insert_valid && !ins_merge;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins1_valid_r <= 1'b0;
    end else begin
      ins1_valid_r <= ins_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ins_read) begin
      ins1_sub_r  <= i_insert_sub;
      ins1_slot_r <= i_insert_slot;
    end
  end

  // ===========================================================================
  // Slot visit
  // ===========================================================================

  logic [SUB_W-1:0] first_set;
  logic             req_take;
  logic             scan_end;

  // Lowest set bit in a tree of SUB_W levels. Pairs are merged in place, and
  // node k is written only after both of its children have been read.
  always_comb begin
    logic [SUB_N-1:0] node_any;
    logic [SUB_W-1:0] node_index[SUB_N];
    node_any = todo_r;
    for (int node = 0; node < SUB_N; node++) node_index[node] = '0;
    for (int level = 0; level < SUB_W; level++) begin
      for (int node = 0; node < (SUB_N >> (level + 1)); node++) begin
        node_index[node] = node_any[2*node] ? node_index[2*node]
                                             : (node_index[2*node+1] | SUB_W'(1 << level));
        node_any[node] = node_any[2*node] || node_any[2*node+1];
      end
    end
    first_set = node_index[0];
  end

  assign visit_start = init_done && (state_r == SC_IDLE) && (pending_r != '0);
  assign scan_read   = (visit_start || state_r == SC_LOAD) && !ins_read;
  assign req_take    = !req_valid_r || i_check_gnt;
  assign scan_end    = (todo_r == '0) && !req_valid_r && !outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SC_IDLE;
      req_valid_r   <= 1'b0;
      outstanding_r <= 1'b0;
    end else begin
      outstanding_r <= i_check_gnt;
      case (state_r)
        SC_IDLE:  if (visit_start) state_r <= scan_read ? SC_WAIT : SC_LOAD;
        SC_LOAD:  if (scan_read) state_r <= SC_WAIT;
        SC_WAIT:  state_r <= SC_SCAN;
        SC_SCAN:  if (scan_end) state_r <= SC_STORE;
        SC_STORE: if (store_write) state_r <= SC_IDLE;
        default:  state_r <= SC_IDLE;
      endcase

      if (state_r == SC_SCAN && req_take && todo_r != '0) req_valid_r <= 1'b1;
      else if (i_check_gnt) req_valid_r <= 1'b0;
    end
  end

  // Bits below each position, as a prefix OR in SUB_W levels. A decrement of
  // the whole vector to clear its lowest bit rippled through 128 bits and
  // missed the core clock in the whole top.
  logic [SUB_N-1:0] lower_any;

  always_comb begin
    logic [SUB_N-1:0] prefix;
    prefix = todo_r;
    for (int level = 0; level < SUB_W; level++) prefix = prefix | (prefix << (1 << level));
    lower_any = prefix << 1;
  end

  always_ff @(posedge i_clk) begin
    if (visit_start) slot_r <= next_us_r[SLOT_W-1:0];

    if (state_r == SC_WAIT) begin
      todo_r <= rd_fwd;
    end else if (state_r == SC_SCAN && req_take && todo_r != '0) begin
      todo_r    <= todo_r & lower_any;
      req_sub_r <= first_set;
    end

    if (visit_start) begin
      keep_r <= '0;
    end else begin
      if (ins_merge) keep_r[i_insert_sub] <= 1'b1;
      if (i_check_ret && i_check_keep) keep_r[i_check_ret_sub] <= 1'b1;
    end
  end

  assign o_check_req = req_valid_r;
  assign o_check_sub = req_sub_r;
  assign o_check_us  = scan_us_r;

  // ===========================================================================
  // RAM port selection
  // ===========================================================================

  always_comb begin
    rd_en   = ins_read || scan_read;
    rd_addr = ins_read ? i_insert_slot : (visit_start ? next_us_r[SLOT_W-1:0] : slot_r);

    wr_en   = !init_done || ins_write || store_write;
    if (!init_done) begin
      wr_addr = init_ptr_r[SLOT_W-1:0];
      wr_data = '0;
    end else if (ins_write) begin
      wr_addr             = ins1_slot_r;
      wr_data             = rd_fwd;
      wr_data[ins1_sub_r] = 1'b1;
    end else begin
      wr_addr = slot_r;
      wr_data = keep_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r != '1);

  a_no_insert_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !i_insert_valid);

  a_check_only_scanning :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_check_req |-> state_r == SC_SCAN);

  a_ret_matches_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check_ret |-> outstanding_r);

  // the insert read and the visit read never share a cycle
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ins_read && scan_read));
`endif

endmodule
