// =============================================================================
// tbr_dd_tag.sv : VLAN tag flag of each duplicate-discard request
// =============================================================================

module tbr_dd_tag
  import tbr_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  rx_hdr_t [PORT_N-1:0] i_hdr,
    input  dd_req_t [PORT_N-1:0] i_req,
    output dd_req_t [PORT_N-1:0] o_req
);

  // ===========================================================================
  // Tag flag of the frame in progress
  // ===========================================================================

  // The header extract of a frame comes at the latest with its end record,
  // and the request one cycle after that, so the flag is always the one of
  // the requesting frame. The next header is a whole frame start later.
  logic [PORT_N-1:0] vlan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vlan_r <= '0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        if (i_hdr[port].valid) vlan_r[port] <= i_hdr[port].key.vlan;
      end
    end
  end

  always_comb begin
    o_req = i_req;
    for (int port = 0; port < PORT_N; port++) begin
      o_req[port].vlan = vlan_r[port];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A frame cut by a core reset may end without a header, so the check starts
  // with the first header after reset.
  logic [PORT_N-1:0] hdr_seen_r;
  logic [PORT_N-1:0] armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_seen_r <= '0;
      armed_r    <= '0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        if (i_hdr[port].valid) begin
          hdr_seen_r[port] <= 1'b1;
          armed_r[port]    <= 1'b1;
        end else if (i_req[port].valid) begin
          hdr_seen_r[port] <= 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < PORT_N; port++) begin : g_port_sva
    a_header_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[port].valid && armed_r[port] |-> hdr_seen_r[port] && !i_hdr[port].valid);
  end
`endif

endmodule
