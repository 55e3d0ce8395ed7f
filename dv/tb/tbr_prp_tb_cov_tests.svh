// =============================================================================
// tbr_prp_tb_cov_tests.svh : tests that close coverage holes
// =============================================================================

// ===========================================================================
// AXI4-Lite error responses in every window
// ===========================================================================

// an address inside each unit window that no unit map lists
localparam logic [15:0] UNLISTED_OFFSET = 16'h8000;

task automatic test_cov_axil_errors();
  logic [31:0] value;
  logic [31:0] pattern;

  pattern = 32'hC0DE_0000 | 32'(rng.range(0, 16'hFFFF));
  reg_write("SCRATCH", pattern);

  // reserved windows: DECERR, read data zero, nothing forwarded
  for (int window = 7; window < 16; window++) begin
    logic [19:0] address;
    address = {4'(window), 16'(4 * rng.range(0, 16'h3FFF))};
    axil_read(address, value, AXI_RESP_DECERR);
    check(value == '0, $sformatf("read of reserved %05x returned %08x", address, value));
    axil_write(address, ~pattern, AXI_RESP_DECERR);
  end

  // unlisted addresses of every unit window: SLVERR, read data zero
  for (int window = 0; window < 7; window++) begin
    logic [19:0] address;
    address = {4'(window), UNLISTED_OFFSET};
    axil_read(address, value, AXI_RESP_SLVERR);
    check(value == '0, $sformatf("read of unlisted %05x returned %08x", address, value));
    axil_write(address, ~pattern, AXI_RESP_SLVERR);
  end

  // partial strobes: SLVERR and no change, in window 0 and in a unit window
  for (int strobe = 0; strobe < 15; strobe++) begin
    axil_write(reg_address("SCRATCH"), ~pattern, AXI_RESP_SLVERR, 4'(strobe));
  end
  reg_expect("SCRATCH", pattern);

  reg_write("DD.FORGET", 400);
  axil_write(reg_address("DD.FORGET"), 32'd900, AXI_RESP_SLVERR, 4'h3);
  reg_expect("DD.FORGET", 400);

  // address bits [1:0] are ignored
  axil_write(reg_address("SCRATCH") | 20'h3, ~pattern);
  axil_read(reg_address("SCRATCH") | 20'h1, value);
  check(value == ~pattern, $sformatf("SCRATCH with low address bits reads %08x", value));
  reg_write("DD.FORGET", 500);
endtask

// ===========================================================================
// Publication staging, configuration and state read back
// ===========================================================================

localparam logic [19:0] PUB_BASE = 20'h5_0000;
localparam logic [19:0] PUB_BLOCK = 20'h5_1000;

// staging registers 0x100 to 0x12C and the bits each one keeps
localparam logic [31:0] STAGING_MASK[12] = '{
    32'h0000_0003,
    32'hFFFF_FFFF,
    32'h0000_000F,
    32'hFFFF_FFFF,
    32'h0000_000F,
    32'h0000_00FF,
    32'h01FF_01FF,
    32'h01FF_01FF,
    32'h0000_03FF,
    32'h0000_0107,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF
};

task automatic pub_word_expect(int pub, int offset, logic [31:0] want, logic [31:0] mask,
                               string what);
  logic [31:0] value;
  axil_read(PUB_BLOCK + 20'(pub * 'h80 + offset), value);
  check((value & mask) == (want & mask), $sformatf(
        "publication %0d %s reads %08x, expected %08x (mask %08x)", pub, what, value, want, mask));
endtask

task automatic test_cov_pub_readback();
  logic [31:0] staged   [12];
  logic [31:0] committed[10];
  logic [31:0] value;
  int          pub;

  pub = rng.range(0, 63);

  // every staging register keeps exactly its listed bits
  foreach (staged[index]) begin
    staged[index] = {rng.next32()};
    axil_write(PUB_BASE + 20'h100 + 20'(4 * index), staged[index]);
  end
  foreach (staged[index]) begin
    axil_read(PUB_BASE + 20'h100 + 20'(4 * index), value);
    check(value == (staged[index] & STAGING_MASK[index]), $sformatf(
          "staging register %03x reads %08x, expected %08x",
          'h100 + 4 * index,
          value,
          staged[index] & STAGING_MASK[index]
          ));
  end

  // a valid configuration: t_min below 2^32, t_max above it
  staged[1] = staged[1] | 32'd1;
  staged[2] = '0;
  staged[4] = 32'd1;
  axil_write(PUB_BASE + 20'h104, staged[1]);
  axil_write(PUB_BASE + 20'h108, staged[2]);
  axil_write(PUB_BASE + 20'h110, staged[4]);
  axil_write(PUB_BASE + 20'h200, 32'(pub) | 32'hFFFF_FFC0 & {rng.next32()});
  foreach (committed[index]) committed[index] = staged[index] & STAGING_MASK[index];

  // a commit with t_min zero or t_max below t_min changes nothing
  axil_write(PUB_BASE + 20'h104, 32'd0);
  axil_write(PUB_BASE + 20'h200, 32'(pub), AXI_RESP_SLVERR);
  axil_write(PUB_BASE + 20'h104, 32'd100);
  axil_write(PUB_BASE + 20'h110, 32'd0);
  axil_write(PUB_BASE + 20'h10C, 32'd99);
  axil_write(PUB_BASE + 20'h200, 32'(pub), AXI_RESP_SLVERR);

  // preset of a disabled publication, refused while it is enabled
  axil_write(PUB_BASE + 20'h214, 32'(pub));
  axil_write(PUB_BASE + 20'h128, ~staged[10]);
  axil_write(PUB_BASE + 20'h204, 32'(pub));
  axil_write(PUB_BASE + 20'h214, 32'(pub), AXI_RESP_SLVERR);
  axil_write(PUB_BASE + 20'h208, 32'(pub));

  // the block of the publication, first read through ST_NUM
  pub_word_expect(pub, 'h00, staged[10], '1, "ST_NUM");
  pub_word_expect(pub, 'h04, staged[11], '1, "SQ_NUM");
  pub_word_expect(pub, 'h08, '0, 32'hFFF8_FEC0 | 32'h0007_0000, "SCHED");
  for (int offset = 'h0C; offset <= 'h2C; offset += 4) begin
    logic [31:0] mask;
    mask = (offset == 'h10 || offset == 'h2C) ? 32'hFFFF_0000 : (offset == 'h1C) ? 32'hFFFF_FFF0 : '0;
    pub_word_expect(pub, offset, '0, mask, $sformatf("word %02x", offset));
  end
  foreach (committed[index]) begin
    pub_word_expect(pub, 'h40 + 4 * index, committed[index], '1, $sformatf(
                    "configuration word %02x", 'h40 + 4 * index));
  end

  // a word other than ST_NUM of another publication takes its own snapshot
  pub_word_expect((pub + 1) % 64, 'h40, '0, 32'hFFFF_FFFC, "configuration word 40");
  pub_word_expect(pub, 'h64, committed[9], '1, "configuration word 64");

  // global registers
  axil_read(PUB_BASE + 20'h000, value);
  check(value == 32'd58, $sformatf("LEAD reads %0d", value));
  axil_write(PUB_BASE + 20'h000, 32'd1, AXI_RESP_SLVERR);
  axil_read(PUB_BASE + 20'h200, value);
  check(value == '0, "a read of COMMIT returned data");
  axil_write(PUB_BASE + 20'h00C, 32'h1234_56A5);
  axil_read(PUB_BASE + 20'h00C, value);
  check(value == 32'h0000_00A5, $sformatf("QUALITY reads %08x", value));
  axil_write(PUB_BASE + 20'h00C, 32'h0);
  for (int offset = 'h20; offset <= 'h2C; offset += 4) begin
    axil_read(PUB_BASE + 20'(offset), value);
    check(value == '0, $sformatf("register %03x reads %08x with nothing enabled", offset, value));
  end
endtask
