# ============================================================================
# units.sdc : timing constraints of the unit layouts
# ============================================================================
# PNR_UNIT names the unit, as in syn/pnr/units.mk.
set unit $::env(PNR_UNIT)

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clk_period 15.625
set tck_period 62.5

set unit_clocks {}
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
  set_clock_uncertainty 0.25 [get_clocks clk]
  lappend unit_clocks clk
}
if {[llength [get_ports -quiet tck]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck]
  set_clock_uncertainty 0.50 [get_clocks tck]
  lappend unit_clocks tck
}
# The TAP crossing holds its address, data and answer buses while a two-flop
# synchronizer carries the request or the acknowledgement, so each bus must
# settle within one period of the clock that captures it. Hold between the
# two clocks has no meaning and is not checked.
if {[llength $unit_clocks] == 2} {
  set_max_delay $clk_period -from [get_clocks tck] -to [get_clocks clk]
  set_max_delay $tck_period -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# A port between two units gets the share of the period that the block's own
# control ports get in sm_top.sdc. The shares of two units do not add up to a
# full path, so a path that crosses units is timed by the whole-block layout
# and the full-size synthesis instead.
set clk_in_max  [expr {0.30 * $clk_period}]
set clk_out_max [expr {0.30 * $clk_period}]
set tck_in_max  [expr {0.30 * $tck_period}]
set tck_out_max [expr {0.30 * $tck_period}]
set port_min    0.30

proc port_delays {clock inputs outputs in_max out_max in_min out_min} {
  if {[llength $inputs] > 0} {
    set_input_delay  -max $in_max  -clock $clock $inputs
    set_input_delay  -min $in_min  -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $out_max -clock $clock $outputs
    set_output_delay -min $out_min -clock $clock $outputs
  }
}

switch -- $unit {
  tap {
    port_delays tck [all_inputs -no_clocks] [all_outputs] \
      $tck_in_max $tck_out_max $port_min $port_min
  }
  tap_cdc {
    port_delays tck \
      [get_ports {tck_rst_n post post_write post_addr* post_wdata* status_capture}] \
      [get_ports {acc_done acc_status* acc_rdata* pending core_reset}] \
      $tck_in_max $tck_out_max $port_min $port_min
    port_delays clk \
      [get_ports {por_rst_n core_rst_n tap_rsp_valid tap_rsp_rdata* tap_rsp_err}] \
      [get_ports {tap_valid tap_write tap_addr* tap_wdata*}] \
      $clk_in_max $clk_out_max $port_min $port_min
  }
  default {
    port_delays clk [all_inputs -no_clocks] [all_outputs] \
      $clk_in_max $clk_out_max $port_min $port_min
  }
}

# ----------------------------------------------------------------------------
# Block pins inside a unit
# ----------------------------------------------------------------------------
# Where a unit's port is a pin of the block, it takes the figures of
# sm_top.sdc, which replace the unit budget above.
if {$unit eq "tap"} {
  set_input_delay  -max [expr {0.25 * $tck_period}] -clock tck [get_ports {tms tdi}]
  set_input_delay  -min 1.0                         -clock tck [get_ports {tms tdi}]
  set_output_delay -max [expr {0.25 * $tck_period}] -clock tck [get_ports {tdo tdo_en}]
  set_output_delay -min 1.0                         -clock tck [get_ports {tdo tdo_en}]
}

if {[string match "collar*" $unit]} {
  set func_inputs  [get_ports {func_req func_we func_addr* func_wdata* func_be*
                               func_b_req func_b_we func_b_addr* func_b_wdata*
                               func_b_be*}]
  set func_outputs [get_ports {func_ready func_rvalid func_rdata*
                               func_b_ready func_b_rvalid func_b_rdata*
                               func_corr func_uncorr func_b_corr func_b_uncorr}]
  set mem_outputs  [get_ports {mem_en mem_we mem_addr* mem_wdata* mem_wmask*
                               mem_b_en mem_b_we mem_b_addr* mem_b_wdata*
                               mem_b_wmask*}]
  set mem_inputs   [get_ports {mem_rdata* mem_b_rdata*}]

  port_delays clk $func_inputs $func_outputs [expr {0.40 * $clk_period}] 2.50 0.30 0.30
  port_delays clk $mem_inputs $mem_outputs 9.40 1.50 1.00 0.20
}

if {[string match "rom*" $unit]} {
  port_delays clk [get_ports {func_req func_addr*}] \
    [get_ports {func_ready func_rvalid func_rdata*}] [expr {0.40 * $clk_period}] 2.50 0.30 0.30
  port_delays clk [get_ports {mem_rdata*}] [get_ports {mem_en mem_addr*}] 9.40 1.50 1.00 0.20
}

# ----------------------------------------------------------------------------
# Asynchronous resets
# ----------------------------------------------------------------------------
# por_n, rst_n and trst_n are asserted asynchronously at the block's pins, and
# the units that take them straight from the pins (PNR_ASYNC_PORTS) do not
# time them. por_n and rst_n are released through synchronizers. trst_n is
# not, and reaches only the TAP, whose flops on it stay in Test-Logic-Reset
# at a release with tms high and whose por_n flops see it through a two-flop
# synchronizer. Every other unit gets its resets from the synchronizers, and
# they are timed above as data, as is the TAP's por_n.
if {[info exists ::env(PNR_ASYNC_PORTS)] && $::env(PNR_ASYNC_PORTS) ne ""} {
  set_false_path -from [get_ports $::env(PNR_ASYNC_PORTS)]
}

# ----------------------------------------------------------------------------
# Electrical
# ----------------------------------------------------------------------------
set_load 0.02 [all_outputs]
set_max_fanout 24 [current_design]
