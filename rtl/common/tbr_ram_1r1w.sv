// =============================================================================
// tbr_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// Arrays over 4,096 bits are tiled from 128 x 64 register-file macros; smaller
// ones stay in flops. Read data appears one cycle after i_rd_en. A read of the
// address written in the same cycle returns the old data.
//
// With RD_ADDR_REG set, a flop array registers the read address instead of the
// data, so the address may arrive late in its cycle. Such a read returns the
// data written in its own cycle, and the user must keep reads and writes of one
// address apart.
module tbr_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  parameter bit          RD_ADDR_REG = 1'b0,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  localparam int unsigned BITS        = DEPTH * WIDTH;
  localparam int unsigned TILE_DEPTH  = 128;
  localparam int unsigned TILE_WIDTH  = 64;
  localparam int unsigned TILE_ADDR_W = 7;
  localparam int unsigned ROWS        = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS        = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (BITS <= 4096) begin : g_flop

    logic [WIDTH-1:0] mem_r [DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
    end

    if (RD_ADDR_REG) begin : g_rd_addr
      logic [ADDR_W-1:0] rd_addr_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) rd_addr_r <= i_rd_addr;
      end

      assign o_rd_data = mem_r[rd_addr_r];
    end else begin : g_rd_data
      always_ff @(posedge i_clk) begin
        if (i_rd_en) o_rd_data <= mem_r[i_rd_addr];
      end
    end

  end else begin : g_macro

    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] row_data;
    logic [COLS*TILE_WIDTH-1:0]           wr_data_wide;
    logic [ROW_W-1:0]                     wr_row;
    logic [ROW_W-1:0]                     rd_row;

    assign wr_data_wide = {{(COLS*TILE_WIDTH-WIDTH){1'b0}}, i_wr_data};

    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(i_wr_addr >> TILE_ADDR_W);
      assign rd_row = ROW_W'(i_rd_addr >> TILE_ADDR_W);
    end else begin : g_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row_tile
      for (genvar col = 0; col < COLS; col++) begin : g_col_tile
        fakeregfile_128x64 u_macro (
          .rclk      (i_clk),
          .wclk      (i_clk),
          .ren_in    (i_rd_en && (rd_row == ROW_W'(row))),
          .raddr_in  (i_rd_addr[TILE_ADDR_W-1:0]),
          .rdata_out (row_data[row][col*TILE_WIDTH +: TILE_WIDTH]),
          .wen_in    (i_wr_en && (wr_row == ROW_W'(row))),
          .waddr_in  (i_wr_addr[TILE_ADDR_W-1:0]),
          .wdata_in  (wr_data_wide[col*TILE_WIDTH +: TILE_WIDTH]),
          .wmask_in  ({TILE_WIDTH{1'b1}})
        );
      end
    end

    // a single row of tiles needs no row select
    if (ROWS > 1) begin : g_rd_rows
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) rd_row_r <= rd_row;
      end

      assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];
    end else begin : g_rd_row
      assign o_rd_data = row_data[0][WIDTH-1:0];
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (BITS <= 4096 || DEPTH % TILE_DEPTH == 0)
      else $error("tbr_ram_1r1w: depth %0d is not a multiple of %0d", DEPTH, TILE_DEPTH);
    assert (!RD_ADDR_REG || BITS <= 4096)
      else $error("tbr_ram_1r1w: a registered read address needs a flop array");
  end
`endif

endmodule
