// =============================================================================
// tbr_prp_tb_cov_tests.svh : tests that close coverage holes
// =============================================================================

task automatic run_cov_test(string name);
  case (name)
    "cov_axil_errors": test_cov_axil_errors();
    default:           $fatal(1, "no test named %s", name);
  endcase
endtask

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
