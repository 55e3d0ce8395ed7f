// =============================================================================
// gpub_core_stubs.sv : free-output stand-ins for the core proof
// =============================================================================

// The core proof reads these in place of the TAL unit, the constant multiplier
// and the interval generator. No core property depends on the values they
// compute, and the interval generator has its own proof, so each is replaced
// by a free output. The ports are those of the real modules.
//
// Each free value is an undriven net, which sby makes free in every cycle. A
// variable without a driver would read as x and be folded to a constant.

module tbr_gpub_cmul #(
    parameter int unsigned               IN_W    = 38,
    parameter int unsigned               CONST_W = 36,
    parameter logic        [CONST_W-1:0] CONST   = '1,
    parameter int unsigned               SHIFT   = 49,
    parameter int unsigned               OUT_W   = 25
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [ IN_W-1:0] i_value,
    output logic [OUT_W-1:0] o_value
);
  (* anyseq *) wire [OUT_W-1:0] free_value;
  assign o_value = free_value;
endmodule

module tbr_gpub_tal
  import tbr_gpub_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TAL_MULT_W-1:0] i_tal_mult,
    input  logic [    TIME_W-1:0] i_interval,
    output logic [     TAL_W-1:0] o_tal
);
  (* anyseq *) wire [TAL_W-1:0] free_tal;
  assign o_tal = free_tal;
endmodule

module tbr_gpub_interval
  import tbr_gpub_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_t_min,
    input  logic [TIME_W-1:0] i_t_max,
    input  logic [   K_W-1:0] i_k,
    output logic [TIME_W-1:0] o_step,
    output logic              o_cap
);
  (* anyseq *)wire [TIME_W-1:0] free_step;
  (* anyseq *)wire              free_cap;
  assign o_step = free_step;
  assign o_cap  = free_cap;
endmodule
