// =============================================================================
// hsr_tx_stubs.sv : free-output stand-ins for the ring port choice proof
// =============================================================================

// The choice proof reads these in place of the shaper, the transmit FIFO, the
// transmitter and the stamp unit. The choice sees them only through the
// shaper's idle flag, the FIFO's flush and the transmitter's request and
// clock flags, so each of these is free in every cycle. The ports are those
// of the real modules.
//
// Each free value is an undriven net, which sby makes free in every cycle.

module tbr_hsr_tx_shaper
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_hsr_tx_pkg::*;
#(
    parameter logic LAN_ID = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_start,
    input  src_e                         i_src,
    input  logic         [    LEN_W-1:0] i_length,
    input  logic         [HSR_SEQ_W-1:0] i_seq,
    input  logic         [ NET_ID_W-1:0] i_net_id,
    input  logic                         i_abandon,
    output logic                         o_idle,
    input  logic                         i_head_valid,
    input  hsr_word_t                    i_head_word,
    output logic                         o_head_pop,
    output logic                         o_fifo_valid,
    output hsr_tx_word_t                 o_fifo_data,
    input  logic                         i_fifo_ready
);
  (* anyseq *)wire free_idle;
  (* anyseq *)wire free_pop;
  assign o_idle       = free_idle;
  assign o_head_pop   = free_pop && i_head_valid;
  assign o_fifo_valid = 1'b0;
  assign o_fifo_data  = '0;
endmodule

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

module tbr_tx_mac
  import tbr_pkg::*;
  import tbr_tx_pkg::*;
#(
    parameter type word_t = tx_word_t,
    parameter bit FRAME_CTRL = 1'b0
) (
    input  logic        i_tx_clk,
    input  logic        i_tx_rst_n,
    input  logic        i_fifo_valid,
    input  word_t       i_fifo_data,
    output logic        o_fifo_ready,
    input  logic        i_fifo_flush,
    input  logic        i_queued,
    output logic        o_req_toggle,
    output logic        o_sfd_toggle,
    output logic        o_underrun_toggle,
    output logic        o_clk_toggle,
    output logic  [7:0] o_txd,
    output logic        o_tx_en,
    output logic        o_tx_er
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
