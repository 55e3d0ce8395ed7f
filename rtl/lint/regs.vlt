`verilator_config
// The shared receive status names a field 'abort', which is also a C library
// name; the field name is fixed by the shared package.
lint_off -rule SYMRSVDWORD -file "*/rtl/pkg/tbr_pkg.sv" -match "*abort*"
lint_off -rule SYMRSVDWORD -file "rtl/pkg/tbr_pkg.sv" -match "*abort*"
// The package holds the register offsets and ring constants of the whole unit;
// each module of the unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/regs/tbr_regs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/regs/tbr_regs_pkg.sv"
// The window 0 offsets are generated for every register; the receive counters
// are decoded by index from the first counter of each block.
lint_off -rule UNUSEDPARAM -file "*/rtl/regs/tbr_regs_map_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/regs/tbr_regs_map_pkg.sv"
