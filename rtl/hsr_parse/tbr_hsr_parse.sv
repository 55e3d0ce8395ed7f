// =============================================================================
// tbr_hsr_parse.sv : HSR tag, address class and frame-end record
// =============================================================================

module tbr_hsr_parse
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
#(
    parameter int unsigned PORT = PORT_A
) (
    input logic i_clk,
    input logic i_rst_n,

    input hsr_cfg_t i_cfg,

    // gmii_rx records
    input rx_hdr_t i_hdr,
    input rx_end_t i_end,

    // records and count events, one cycle later
    output hsr_hdr_t         o_hdr,
    output hsr_end_t         o_end,
    output hsr_parse_count_t o_count
);

  localparam logic [47:0] BROADCAST = '1;
  localparam int unsigned LSDU_SUM_W = LEN_W + 2;
  localparam int unsigned LSDU_BASE = 18;
  localparam int unsigned VLAN_BYTES = 4;

  // ===========================================================================
  // Multicast filter index
  // ===========================================================================

  // FCS value over the six DA bytes, as the frame of those bytes alone would
  // carry it: CRC register preset to ones, inverted at the end
  function automatic logic [MCAST_W-1:0] mcast_index(input logic [47:0] mac);
    logic [31:0] crc;
    crc = '1;
    for (int byte_idx = 0; byte_idx < 6; byte_idx++) begin
      crc = crc32_byte(crc, mac[47-8*byte_idx-:8]);
    end
    crc = ~crc;
    return crc[MCAST_W-1:0];
  endfunction

  // ===========================================================================
  // Header record
  // ===========================================================================

  hsr_hdr_t                  hdr_nxt;
  logic     [   MCAST_W-1:0] hash;
  logic                      broadcast;
  logic                      taken;
  logic     [LSDU_SUM_W-1:0] lsdu_sum_nxt;

  assign hash = mcast_index(i_hdr.key.dst);
  assign broadcast = i_hdr.key.dst == BROADCAST;

  always_comb begin
    hdr_nxt         = '0;
    hdr_nxt.valid   = i_hdr.valid;
    hdr_nxt.accept  = i_cfg.port_enable[PORT];
    hdr_nxt.has_tag = i_hdr.key.ethertype == HSR_ETHERTYPE;
    hdr_nxt.vlan    = i_hdr.key.vlan;
    hdr_nxt.dst     = i_hdr.key.dst;
    hdr_nxt.src     = i_hdr.src;
    hdr_nxt.group   = i_hdr.key.dst[40];
    hdr_nxt.own_dst = !hdr_nxt.group && (i_hdr.key.dst == i_cfg.own_mac);
    hdr_nxt.own_src = i_hdr.src == i_cfg.own_mac;
    hdr_nxt.path    = i_hdr.key.payload[31:28];
    hdr_nxt.lsdu    = i_hdr.key.payload[27:16];
    hdr_nxt.seq     = i_hdr.key.payload[15:0];

    // a disabled port or an own frame back from the ring never reaches the host
    taken           = hdr_nxt.own_dst || broadcast || (hdr_nxt.group && i_cfg.mcast_filter[hash]);
    hdr_nxt.to_host = taken && hdr_nxt.accept && !(hdr_nxt.has_tag && hdr_nxt.own_src);
  end

  // expected length of a frame with this LSDU size, compared at the end
  assign lsdu_sum_nxt = LSDU_SUM_W'(i_hdr.key.payload[27:16]) + LSDU_SUM_W'(LSDU_BASE) +
                        (i_hdr.key.vlan ? LSDU_SUM_W'(VLAN_BYTES) : '0);

  hsr_hdr_t                  hdr_r;
  logic     [LSDU_SUM_W-1:0] lsdu_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_r.valid <= 1'b0;
    end else begin
      hdr_r.valid <= i_hdr.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr.valid) begin
      {hdr_r.accept, hdr_r.has_tag, hdr_r.vlan, hdr_r.own_src, hdr_r.own_dst, hdr_r.group,
       hdr_r.to_host} <= {
        hdr_nxt.accept,
        hdr_nxt.has_tag,
        hdr_nxt.vlan,
        hdr_nxt.own_src,
        hdr_nxt.own_dst,
        hdr_nxt.group,
        hdr_nxt.to_host
      };
      {hdr_r.dst, hdr_r.src, hdr_r.path, hdr_r.lsdu, hdr_r.seq} <= {
        hdr_nxt.dst, hdr_nxt.src, hdr_nxt.path, hdr_nxt.lsdu, hdr_nxt.seq
      };
      lsdu_sum_r <= lsdu_sum_nxt;
    end
  end

  assign o_hdr = hdr_r;

  // ===========================================================================
  // End record
  // ===========================================================================

  // a frame short enough to complete its header with its end word has both
  // records in one cycle, so the header is taken before its register
  hsr_hdr_t         end_hdr;
  logic             lsdu_err_new;
  logic             lsdu_err_held;
  hsr_end_t         end_nxt;
  hsr_end_t         end_r;
  hsr_parse_count_t count_nxt;
  hsr_parse_count_t count_r;

  always_comb begin
    end_hdr       = i_hdr.valid ? hdr_nxt : hdr_r;
    end_hdr.valid = 1'b0;
  end

  // both candidates are compared, so the header valid only selects the result
  assign lsdu_err_new  = hdr_nxt.has_tag && (lsdu_sum_nxt != LSDU_SUM_W'(i_end.length));
  assign lsdu_err_held = hdr_r.has_tag && (lsdu_sum_r != LSDU_SUM_W'(i_end.length));

  always_comb begin
    end_nxt          = '0;
    end_nxt.valid    = i_end.valid;
    end_nxt.hdr      = end_hdr;
    end_nxt.good     = i_end.status == '0;
    end_nxt.status   = i_end.status;
    end_nxt.lsdu_err = i_hdr.valid ? lsdu_err_new : lsdu_err_held;
    end_nxt.length   = i_end.length;
    end_nxt.ts       = i_end.ts;
  end

  always_comb begin
    count_nxt = '0;
    count_nxt.received = i_end.valid;
    count_nxt.crc_err = i_end.valid && end_hdr.accept && !end_nxt.good;
    count_nxt.own_removed = i_end.valid && end_hdr.accept && end_nxt.good && end_hdr.has_tag &&
                            end_hdr.own_src;
    count_nxt.untagged = i_end.valid && end_hdr.accept && end_nxt.good && !end_hdr.has_tag;
    count_nxt.lsdu_err = i_end.valid && end_hdr.accept && end_nxt.good && end_nxt.lsdu_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r.valid <= 1'b0;
      count_r     <= '0;
    end else begin
      end_r.valid <= end_nxt.valid;
      count_r     <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_end.valid) begin
      {end_r.hdr, end_r.good, end_r.status, end_r.lsdu_err, end_r.length, end_r.ts} <= {
        end_nxt.hdr, end_nxt.good, end_nxt.status, end_nxt.lsdu_err, end_nxt.length, end_nxt.ts
      };
    end
  end

  assign o_end   = end_r;
  assign o_count = count_r;

  // settings of other units, and end fields that only the PRP path uses
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg.net_id, i_cfg.fwd_enable, i_cfg.port_enable, i_end.trailer,
                           i_end.src};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic hdr_open_r;

  // a frame's header comes in or before the cycle of its end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hdr_open_r <= 1'b0;
    else if (i_end.valid) hdr_open_r <= 1'b0;
    else if (i_hdr.valid) hdr_open_r <= 1'b1;
  end

  a_hdr_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_end.valid |-> (i_hdr.valid || hdr_open_r));

  a_one_hdr_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr.valid |-> !hdr_open_r);

  a_hdr_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr.valid |=> o_hdr.valid);

  a_end_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_end.valid |=> o_end.valid && !o_end.hdr.valid);

  a_count_with_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_count != '0) |-> o_end.valid);

  a_received_each_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count.received == o_end.valid);

  a_host_needs_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hdr.valid && o_hdr.to_host |-> o_hdr.accept && !(o_hdr.has_tag && o_hdr.own_src));
`endif

endmodule
