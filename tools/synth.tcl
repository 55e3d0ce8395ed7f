# =============================================================================
# synth.tcl : gatesyn script for one unit or the whole top
# =============================================================================

# gatesyn tools/synth.tcl TOP OUT_DIR SDC KEEP_MODULES SOURCE..
#   KEEP_MODULES: modules kept as hierarchy for area by unit ("" for none)
#   SOURCE: a file list (.f) or one source file
# Environment: SYNTH_LIB_DIR (the ASAP7 NLDM folder), SYNTH_THREADS,
# SYNTH_EFFORT (medium or high), SYNTH_TRIES (builds from as many seeds,
# the best by the estimate kept), for trial runs SYNTH_BLACKBOX (modules
# read for their ports only), and for reduced sizes SYNTH_DEFINES and
# SYNTH_PARAMETERS.

lassign $argv top out_dir sdc_file keep_modules
set file_lists [lrange $argv 4 end]

set lib_dir $::env(SYNTH_LIB_DIR)
set threads 4
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set effort medium
if {[info exists ::env(SYNTH_EFFORT)] && $::env(SYNTH_EFFORT) ne ""} {
  set effort $::env(SYNTH_EFFORT)
}
set tries 1
if {[info exists ::env(SYNTH_TRIES)] && $::env(SYNTH_TRIES) ne ""} {
  set tries $::env(SYNTH_TRIES)
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# Slow corner, RVT. The first file sets the time unit (ps); the macros, whose
# files are in ns, come last.
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

# Every macro the RAM wrappers can pick. Their Liberty cells stand for the
# macro instances, so the simulation models are never read.
set macro_libs [list \
  $lib_dir/fakeram7_2048x39.lib \
  $lib_dir/fakeram_256x64.lib \
  $lib_dir/fakeram7_256x256.lib \
  $lib_dir/fakeram7_128x64.lib \
  $lib_dir/fakeram7_64x256.lib \
  $lib_dir/fakeregfile_128x64.lib]

# As the platform's DONT_USE_CELLS: no sub-x1 drive cells, no scan flops, no
# clock gates.
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_liberty -dont_use $dont_use {*}$cell_libs
read_liberty {*}$macro_libs

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# File lists hold one path a line, relative to the repository root, and may
# name further lists with -f.
proc list_files {list_file} {
  set files {}
  set channel [open $list_file r]
  while {[gets $channel line] >= 0} {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[list_files [string trim [string range $line 2 end]]]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

set sources {}
foreach source $file_lists {
  if {[string match "*.f" $source]} {
    lappend sources {*}[list_files $source]
  } else {
    lappend sources $source
  }
}

# Reduced sizes: SYNTH_DEFINES holds macros (NAME or NAME=VALUE) and
# SYNTH_PARAMETERS parameters of the top (NAME=VALUE).
set size_options {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend size_options -define $define
  }
}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend size_options -parameter $parameter
  }
}

read_rtl -top $top {*}$size_options {*}$sources
if {[info exists ::env(SYNTH_BLACKBOX)]} {
  foreach module $::env(SYNTH_BLACKBOX) {
    read_rtl -blackbox $module
  }
}

# Paths between registers are built 5% longer than the libraries say, as
# margin for what placement and the clock tree lose. Signals read by four or
# more register or macro data pins get their buffer trees in the netlist, so
# that report_checks does not time them as one unbuffered net. The build aims
# at 96% of each period: gatesyn spends all time that its layout estimate
# leaves on area, and that estimate came out up to 45 ps kinder than the
# ideal-clock timing that make synth judges, on carry chains and wide selects
# of the whole tops. The clocks of the constraints stay as they are.
set_layout_estimate -figures {derate 0.05 pin_trees 4 aim 0.96}

set_design_rules -same_polarity
set_thread_count $threads
if {$keep_modules ne ""} {
  set_keep_hierarchy {*}$keep_modules
}

read_sdc $sdc_file

# Limits of fan-out 16 and slew 100 ps on the whole design, the latter a third
# of the libraries' own, so that a signal read by many gates gets its buffer
# tree and drivers in the netlist instead of one small driver, which the
# ideal-clock timing that judges a run counts at its full load and slew. Both
# limits steer buffering and sizing and do not bound them: check_types.rpt
# lists the nets left above each.
set_max_fanout 16 [current_design]
set_max_transition 100 [current_design]

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

# SYNTH_STAGES=1 writes the inner stages to OUT_DIR/stages, as hints for
# eqcheck; the netlist is the same either way.
set stage_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) eq "1"} {
  set stage_options [list -stages $out_dir/stages]
}

set start [clock seconds]
synthesize -effort $effort -tries $tries {*}$stage_options
set elapsed [expr {[clock seconds] - $start}]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/check_types.rpt

# worst paths captured by each clock, then each crossing on its own
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
set channel [open $out_dir/clocks.txt w]
puts $channel $clock_names
close $channel

foreach clock $clock_names {
  report_checks -to [get_clocks $clock] -path_count 5 -digits 1 > $out_dir/paths_$clock.rpt
  report_worst_slack -digits 1 > $out_dir/slack_total.rpt
}
# every endpoint with negative slack at ideal clocks, one line each
report_checks -slack_max 0 -path_count 100000 -format end -digits 1 > $out_dir/negative.rpt

foreach from $clock_names {
  foreach to $clock_names {
    if {$from ne $to} {
      report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count 500 -format end \
        -digits 1 > $out_dir/cross_${from}_${to}.rpt
    }
  }
}

set channel [open $out_dir/runtime.txt w]
puts $channel "synthesize_seconds $elapsed"
puts $channel "effort $effort"
puts $channel "tries $tries"
close $channel

write_netlist $out_dir/netlist.v
