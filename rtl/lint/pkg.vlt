`verilator_config
// Package constants serve the whole block; a unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/tbr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/tbr_pkg.sv"
// The status field abort is a C++ keyword only for the lint tool's own model.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/tbr_pkg.sv" -match "*'abort'*"
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/tbr_hsr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/tbr_hsr_pkg.sv"
