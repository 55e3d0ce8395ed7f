// =============================================================================
// tx_stubs.sv : free-output stand-ins for the transmit proof
// =============================================================================

// The transmit proof reads these in place of the registers, the template
// store, the host path, the stamp unit, the transmit FIFO, the transmitter and
// the buffer RAMs. None of them takes part in the choice or the cancel, so
// each output is free in every cycle. The ports are those of the real modules.
//
// Each free value is an undriven net, which sby makes free in every cycle. A
// variable without a driver would read as x and be folded to a constant.

module tbr_tx_regs
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  cfg_req_t                        i_cfg,
    output cfg_rsp_t                        o_cfg,
    output logic     [    PORT_N-1:0]       o_lan_enable,
    output logic     [    PORT_N-1:0][15:0] o_phy_delay_ns,
    input  logic     [    PORT_N-1:0]       i_up,
    input  logic     [    PORT_N-1:0]       i_clk_alive,
    output logic                            o_stg_en,
    output logic                            o_stg_we,
    output logic     [STG_ADDR_W-1:0]       o_stg_addr,
    output logic     [          31:0]       o_stg_wdata,
    input  logic     [          31:0]       i_stg_rdata,
    output logic                            o_commit,
    output logic     [     PUB_W-1:0]       o_commit_slot,
    input  logic                            i_tpl_busy,
    input  logic                            i_tpl_copying,
    input  logic                            i_commit_done,
    output logic     [    PORT_N-1:0]       o_ts_pop,
    input  logic     [    PORT_N-1:0]       i_ts_pop_valid,
    input  logic     [    PORT_N-1:0]       i_ts_pop_lost,
    input  stamp_t   [    PORT_N-1:0]       i_ts_pop_data,
    input  logic     [    PORT_N-1:0]       i_ts_not_empty,
    input  logic     [    PORT_N-1:0]       i_ts_lost,
    input  logic     [    PORT_N-1:0]       i_last_valid,
    input  tstamp_t  [    PORT_N-1:0]       i_last,
    input  logic     [    PORT_N-1:0]       i_ev_sent,
    input  logic     [    PORT_N-1:0]       i_ev_fragment,
    input  logic     [    PORT_N-1:0]       i_ev_underrun,
    input  logic     [    PORT_N-1:0]       i_ev_down,
    input  logic                            i_ev_host_error,
    input  logic                            i_ev_host_discard,
    input  logic                            i_ev_host_frame,
    input  logic                            i_ev_cancel,
    input  logic                            i_ev_dispatch_drop,
    input  logic                            i_ev_dispatch,
    output logic                            o_irq
);
  (* anyseq *) wire [PORT_N-1:0] free_enable;
  assign o_cfg          = '0;
  assign o_lan_enable   = free_enable;
  assign o_phy_delay_ns = '0;
  assign o_stg_en       = 1'b0;
  assign o_stg_we       = 1'b0;
  assign o_stg_addr     = '0;
  assign o_stg_wdata    = '0;
  assign o_commit       = 1'b0;
  assign o_commit_slot  = '0;
  assign o_ts_pop       = '0;
  assign o_irq          = 1'b0;
endmodule

module tbr_tx_template
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_stg_en,
    input  logic                  i_stg_we,
    input  logic [STG_ADDR_W-1:0] i_stg_addr,
    input  logic [          31:0] i_stg_wdata,
    output logic [          31:0] o_stg_rdata,
    input  logic                  i_commit,
    input  logic [     PUB_W-1:0] i_commit_slot,
    output logic                  o_busy,
    output logic                  o_copying,
    output logic                  o_done,
    input  logic                  i_build_busy,
    input  logic                  i_dispatch_valid,
    input  logic                  i_rd_en,
    input  logic [TPL_ADDR_W-1:0] i_rd_addr,
    output logic [          31:0] o_rd_data
);
  (* anyseq *)wire        free_copying;
  (* anyseq *)wire [31:0] free_data;
  assign o_stg_rdata = '0;
  assign o_busy      = free_copying;
  assign o_copying   = free_copying;
  assign o_done      = 1'b0;
  assign o_rd_data   = free_data;
endmodule

module tbr_tx_host
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_even,
    input  logic                                        i_axis_tvalid,
    output logic                                        o_axis_tready,
    input  logic      [AXIS_DATA_W-1:0]                 i_axis_tdata,
    input  logic      [AXIS_KEEP_W-1:0]                 i_axis_tkeep,
    input  logic                                        i_axis_tlast,
    input  logic      [AXIS_USER_W-1:0]                 i_axis_tuser,
    input  logic      [     PORT_N-1:0]                 i_up,
    input  logic      [     PORT_N-1:0]                 i_nrm_room,
    input  logic      [     PORT_N-1:0][NRM_ADDR_W-1:0] i_nrm_wr_ptr,
    output logic                                        o_seq_take,
    input  logic      [           15:0]                 i_seq,
    output logic      [     PORT_N-1:0]                 o_nrm_we,
    output logic      [     PORT_N-1:0][NRM_ADDR_W-1:0] o_nrm_addr,
    output logic      [           63:0]                 o_nrm_wdata,
    output logic      [     PORT_N-1:0]                 o_nrm_push,
    output nrm_desc_t                                   o_nrm_desc,
    output logic                                        o_queued,
    output logic                                        o_error,
    output logic                                        o_discard
);
  (* anyseq *)wire            [PORT_N-1:0] free_push;
  (* anyseq *)wire nrm_desc_t              free_desc;
  assign o_axis_tready = 1'b0;
  assign o_seq_take    = 1'b0;
  assign o_nrm_we      = '0;
  assign o_nrm_addr    = '0;
  assign o_nrm_wdata   = '0;
  assign o_nrm_push    = free_push;
  assign o_nrm_desc    = free_desc;
  assign o_queued      = 1'b0;
  assign o_error       = 1'b0;
  assign o_discard     = 1'b0;
endmodule

module tbr_tx_stamp
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_sfd,
    input  logic                     i_ts_req,
    input  logic      [TS_TAG_W-1:0] i_tag,
    input  ptp_time_t                i_ptp_time,
    input  logic      [        15:0] i_phy_delay_ns,
    output logic                     o_last_valid,
    output tstamp_t                  o_last,
    input  logic                     i_pop,
    output logic                     o_pop_valid,
    output logic                     o_pop_lost,
    output stamp_t                   o_pop_data,
    output logic                     o_not_empty,
    output logic                     o_lost
);
  assign o_last_valid = 1'b0;
  assign o_last       = '0;
  assign o_pop_valid  = 1'b0;
  assign o_pop_lost   = 1'b0;
  assign o_pop_data   = '0;
  assign o_not_empty  = 1'b0;
  assign o_lost       = 1'b0;
endmodule

// The transmitter's flags are free toggles; the harness bounds how often the
// next-frame request may toggle.
module tbr_tx_mac
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
(
    input  logic           i_tx_clk,
    input  logic           i_tx_rst_n,
    input  logic           i_fifo_valid,
    input  tx_word_t       i_fifo_data,
    output logic           o_fifo_ready,
    input  logic           i_fifo_flush,
    input  logic           i_queued,
    output logic           o_req_toggle,
    output logic           o_sfd_toggle,
    output logic           o_underrun_toggle,
    output logic           o_clk_toggle,
    output logic     [7:0] o_txd,
    output logic           o_tx_en,
    output logic           o_tx_er
);
  (* anyseq *)wire free_req;
  (* anyseq *)wire free_clk;
  assign o_fifo_ready      = 1'b0;
  assign o_req_toggle      = free_req;
  assign o_sfd_toggle      = 1'b0;
  assign o_underrun_toggle = 1'b0;
  assign o_clk_toggle      = free_clk;
  assign o_txd             = '0;
  assign o_tx_en           = 1'b0;
  assign o_tx_er           = 1'b0;
endmodule

// The write side of the transmit FIFO takes a word or not, and may flush, in
// any cycle.
module tbr_async_fifo #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned STAGES = 2
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_ready,
    output logic             o_wr_flush,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_rd_ready,
    output logic             o_rd_flush
);
  (* anyseq *)wire free_ready;
  (* anyseq *)wire free_flush;
  assign o_wr_ready = free_ready;
  assign o_wr_flush = free_flush;
  assign o_rd_valid = 1'b0;
  assign o_rd_data  = '0;
  assign o_rd_flush = 1'b0;
endmodule

module tbr_ram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);
  (* anyseq *) wire [WIDTH-1:0] free_data;
  assign o_rdata = free_data;
endmodule

// The normal descriptor queue is the only user in the proof; its contents do
// not reach the choice of an express frame.
module tbr_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);
  (* anyseq *) wire [WIDTH-1:0] free_data;
  assign o_rd_data = free_data;
endmodule
