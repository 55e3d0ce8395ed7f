`verilator_config
// The window 0 offsets are generated for every register; the counters of
// port B are decoded by index from the first counter of their block.
lint_off -rule UNUSEDPARAM -file "*/rtl/hsr_regs/tbr_hsr_regs_map_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/hsr_regs/tbr_hsr_regs_map_pkg.sv"
// Only the stamp type of the transmit package is imported.
lint_off -rule UNUSEDPARAM -file "*/rtl/tx/tbr_tx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/tx/tbr_tx_pkg.sv"
