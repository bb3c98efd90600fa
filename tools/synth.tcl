# ============================================================================
# synth.tcl : gatesyn run of the top at the slow corner
# ============================================================================
# Run from the repository root as: gatesyn tools/synth.tcl TOP FLIST SDC OUT
# The libraries, cell lists and thread count come from the environment, and
# so do the optional SYN_PARAMS (NAME=VALUE words for the top), SYN_CLOCKS
# (the clocks to report, clk and tck unless set), SYN_DEFINES (macro names
# for the read), SYN_REFERENCE (a file for the equivalence reference),
# SYN_STAGES (a folder for the stage hints), SYN_AIM (the share of the period
# to aim at) and SYN_EFFORT (the build effort).

lassign $argv top flist sdc out

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_lef -tech $::env(SYN_TECH_LEF)
read_lef -library $::env(SYN_CELL_LEF)
set_dont_use $::env(SYN_DONT_USE)
set_tie_cells -high $::env(SYN_TIE_HI) -low $::env(SYN_TIE_LO)
set_thread_count $::env(SYN_THREADS)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The file list holds +incdir+ lines and source files, paths from the root.
set include_dirs {}
set sources {}
set list_file [open $flist r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} { lappend include_dirs $dir }
    }
  } else {
    lappend sources $line
  }
}
close $list_file

# A register must keep the polarity of the RTL so that equivalence holds.
set_design_rules -same_polarity

set read_args [list -top $top]
foreach dir $include_dirs {
  lappend read_args -include $dir
}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach param $::env(SYN_PARAMS) {
    lappend read_args -parameter $param
  }
}
if {[info exists ::env(SYN_DEFINES)]} {
  foreach define $::env(SYN_DEFINES) {
    lappend read_args -define $define
  }
}
read_rtl {*}$read_args {*}$sources

# The reference is the RTL as read, so it must be written before linking.
if {[info exists ::env(SYN_REFERENCE)] && $::env(SYN_REFERENCE) ne ""} {
  write_reference -findings $::env(SYN_REFERENCE).found $::env(SYN_REFERENCE)
}

link_design $top
read_sdc $sdc

# ----------------------------------------------------------------------------
# Build and reports
# ----------------------------------------------------------------------------
# Each report opens with a marker line, by which synth.sh cuts the log.
set build_args {}
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  lappend build_args -stages $::env(SYN_STAGES)
}

# Margin of the block builds
# gatesyn trades every spare picosecond for area, so a build that just meets
# its own estimate misses the plain timing by up to 0.14 ns on the ECC read
# paths. The block builds aim at SYN_AIM of the period, at SYN_EFFORT.
if {[info exists ::env(SYN_AIM)] && $::env(SYN_AIM) ne ""} {
  set_layout_estimate -figures [list aim $::env(SYN_AIM)]
}
if {[info exists ::env(SYN_EFFORT)] && $::env(SYN_EFFORT) ne ""} {
  lappend build_args -effort $::env(SYN_EFFORT)
}
synthesize {*}$build_args
write_netlist $out/$top.v

puts "@@ section results"
report_results
puts "@@ section cells"
report_cell_usage
set clocks {clk tck}
if {[info exists ::env(SYN_CLOCKS)]} {
  set clocks $::env(SYN_CLOCKS)
}
foreach clock $clocks {
  puts "@@ section endpoints $clock"
  report_checks -to [get_clocks $clock] -path_count 10 -format end
  puts "@@ section path $clock"
  report_checks -to [get_clocks $clock] -path_count 1
}
puts "@@ section endpoints all"
report_checks -path_count 20 -format end

# The estimate with layout wires, clock tree and port buffers is that of the
# FLOW-040 note. It times only the clock that is tightest for its period.
puts "@@ section clocks"
foreach clock [all_clocks] {
  puts "clock [get_name $clock] [get_property $clock period]"
}
puts "@@ section estimate"
report_estimate -path_count 4
puts "@@ section end"
