# ============================================================================
# pnr_check.tcl : laypnr timing and wiring check of a routed unit
# ============================================================================
# Run as: laypnr -exit tools/pnr_check.tcl with RESULTS_DIR, CLOCKS and the
# corner libraries in the environment. Each figure is printed as one line
# starting with "@@", which pnr.sh reads.

set results $::env(RESULTS_DIR)
set corners {slow fast}

# ----------------------------------------------------------------------------
# Design and parasitics
# ----------------------------------------------------------------------------
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# ----------------------------------------------------------------------------
# Worst slack per clock, corner and check
# ----------------------------------------------------------------------------
foreach corner $corners {
  foreach clock $::env(CLOCKS) {
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_delay $delay -corner $corner \
                   -to [get_clocks $clock] -group_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} {
        puts "@@ slack $corner $clock $check none"
        continue
      }
      set path [lindex $paths 0]
      set slack [get_property $path slack]
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      puts "@@ slack $corner $clock $check $slack $start $end"
    }
  }
}

# A port with no timed path is listed. An input that drives no cell is
# listed apart, as it has nothing to time.
# The asynchronous reset pins of PNR_ASYNC_PORTS are false paths in the SDC
# and are listed apart.
set async_ports {}
if {[info exists ::env(PNR_ASYNC_PORTS)]} {
  set async_ports $::env(PNR_ASYNC_PORTS)
}
foreach port [all_inputs -no_clocks] {
  set paths [find_timing_paths -from $port -path_delay min_max -group_path_count 1]
  if {[lsearch -exact $async_ports [get_full_name $port]] >= 0} {
    puts "@@ asynchronous input [get_full_name $port]"
  } elseif {[llength $paths] == 0} {
    set loads [get_pins -quiet -of_objects [get_nets -quiet -of_objects $port]]
    if {[llength $loads] == 0} {
      puts "@@ unused input [get_full_name $port]"
    } else {
      puts "@@ untimed input [get_full_name $port]"
    }
  }
}
# An output driven by a tie cell is listed apart too.
foreach port [all_outputs] {
  set paths [find_timing_paths -to $port -path_delay min_max -group_path_count 1]
  if {[llength $paths] == 0} {
    set tied 0
    foreach pin [get_pins -quiet -of_objects [get_nets -quiet -of_objects $port]] {
      set cell [get_cells -of_objects $pin]
      if {[get_property $pin direction] eq "output"
          && [string match "sg13g2_tie*" [get_property $cell ref_name]]} {
        set tied 1
      }
    }
    if {$tied} {
      puts "@@ constant output [get_full_name $port]"
    } else {
      puts "@@ untimed output [get_full_name $port]"
    }
  }
}

# ----------------------------------------------------------------------------
# Wiring
# ----------------------------------------------------------------------------
set faults [check_wiring]
puts "@@ wiring $faults"
puts "@@ end"
