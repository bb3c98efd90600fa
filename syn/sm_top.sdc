# ============================================================================
# sm_top.sdc : timing constraints for Stewartia-MBIST
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clk_period 15.625
set tck_period 62.5

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# The TAP crossing holds its address, data and answer buses while a two-flop
# synchronizer carries the request or the acknowledgement, so each bus must
# settle within one period of the clock that captures it. Hold between the
# two clocks has no meaning and is not checked.
set_max_delay $clk_period -from [get_clocks tck] -to [get_clocks clk]
set_max_delay $tck_period -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]

set_clock_uncertainty 0.25 [get_clocks clk]
set_clock_uncertainty 0.50 [get_clocks tck]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# por_n, rst_n and trst_n get no input delay, and every path from them is
# cut, recovery and removal included. por_n and rst_n assert asynchronously
# and are released through reset synchronizers inside the block, and rst_n is
# only ever sampled by a two-flop synchronizer. The releases of those
# synchronized resets are timed against their own clocks. The three nets
# stay unbuffered until the reset trees are built at placement.
#
# trst_n has no synchronizer. It clears the TAP controller, its instruction
# and shift registers, its output flops and its live flag directly. Its
# release comes with tms high, so near any tck edge the controller stays in
# Test-Logic-Reset and the registers keep their reset values. The live flag
# can be caught changing, and it reaches the por_n flops of the TAP through a
# two-flop synchronizer on tck. Paths from the flops that trst_n clears to
# those por_n flops are ordinary tck paths, the half-period ones between the
# two edges included, and are timed.
set_false_path -from [get_ports {por_n rst_n trst_n}]

# ----------------------------------------------------------------------------
# Core-domain control ports
# ----------------------------------------------------------------------------
# APB, quiesce, power tokens and fuses are launched and captured by flops on
# both sides, so each side gets 30 % of the period.
set ctl_in_max  [expr {0.30 * $clk_period}]
set ctl_out_max [expr {0.30 * $clk_period}]
set ctl_in_min  0.30
set ctl_out_min 0.30

set ctl_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*
                           quiesce_ack* rom_quiesce_ack* pwr_grant fuse_rd_data*
                           fuse_rd_valid fuse_pgm_done}]
set ctl_outputs [get_ports {prdata* pready pslverr quiesce_req* quiesce_mode*
                            rom_quiesce_req* rom_quiesce_mode*
                            pwr_req pwr_req_count* pwr_rel pwr_rel_count*
                            fuse_rd_req fuse_rd_addr* fuse_pgm_req
                            fuse_pgm_addr* fuse_pgm_data* irq run_done run_pass
                            infield_alarm}]

set_input_delay  -max $ctl_in_max  -clock clk $ctl_inputs
set_input_delay  -min $ctl_in_min  -clock clk $ctl_inputs
set_output_delay -max $ctl_out_max -clock clk $ctl_outputs
set_output_delay -min $ctl_out_min -clock clk $ctl_outputs

# ----------------------------------------------------------------------------
# Functional ports and macro pins
# ----------------------------------------------------------------------------
# A mission access passes through the collar without a register, from the
# owner's flops to the macro pins, and read data passes back the same way,
# except on an ECC slot, which registers its decoded read data.
# The ROM ports take the budgets of the RAM ports.
#
# Request path: the owner gets 40 % of the period for its clock-to-output,
# logic and wire (func_* inputs). The macro needs its pin setup, up to 0.9 ns
# at the slow corner, plus 0.6 ns of wire, so mem_* outputs are due 1.5 ns
# before the edge. That leaves the block about 7.6 ns for the port mux,
# repair steering and mask expansion.
#
# Read path: the slow-corner access time of the SG13G2 macros is close to
# 9 ns, so mem_rdata arrives 9.4 ns after the edge with its wire. The owner
# captures func_rdata with 2.5 ns for wire and setup, which leaves the block
# about 3.5 ns for the column gather and the spare-word mux.
set func_in_max  [expr {0.40 * $clk_period}]
set func_out_max 2.50
set mem_out_max  1.50
set mem_in_max   9.40
set func_in_min  0.30
set func_out_min 0.30
set mem_out_min  0.20
set mem_in_min   1.00

set func_inputs [get_ports {func_req* func_we* func_addr* func_wdata* func_be*
                            func_b_req* func_b_we* func_b_addr* func_b_wdata*
                            func_b_be* rom_req* rom_addr*}]
set func_outputs [get_ports {func_ready* func_rvalid* func_rdata*
                             func_b_ready* func_b_rvalid* func_b_rdata*
                             func_corr* func_uncorr* func_b_corr* func_b_uncorr*
                             rom_ready* rom_rvalid* rom_rdata*}]
set mem_outputs [get_ports {mem_en* mem_we* mem_addr* mem_wdata* mem_wmask*
                            mem_b_en* mem_b_we* mem_b_addr* mem_b_wdata*
                            mem_b_wmask* rom_mem_en* rom_mem_addr*}]
set mem_inputs [get_ports {mem_rdata* mem_b_rdata* rom_mem_rdata*}]

set_input_delay  -max $func_in_max  -clock clk $func_inputs
set_input_delay  -min $func_in_min  -clock clk $func_inputs
set_output_delay -max $func_out_max -clock clk $func_outputs
set_output_delay -min $func_out_min -clock clk $func_outputs
set_output_delay -max $mem_out_max  -clock clk $mem_outputs
set_output_delay -min $mem_out_min  -clock clk $mem_outputs
set_input_delay  -max $mem_in_max   -clock clk $mem_inputs
set_input_delay  -min $mem_in_min   -clock clk $mem_inputs

# ----------------------------------------------------------------------------
# TAP-domain ports
# ----------------------------------------------------------------------------
# tdo is launched on the falling tck edge and captured by the tester on the
# next rising edge, so its output delay holds against the rising edge.
set tck_in_max  [expr {0.25 * $tck_period}]
set tck_out_max [expr {0.25 * $tck_period}]

set_input_delay  -max $tck_in_max  -clock tck [get_ports {tms tdi}]
set_input_delay  -min 1.0          -clock tck [get_ports {tms tdi}]
set_output_delay -max $tck_out_max -clock tck [get_ports {tdo tdo_en}]
set_output_delay -min 1.0          -clock tck [get_ports {tdo tdo_en}]

# ----------------------------------------------------------------------------
# Electrical
# ----------------------------------------------------------------------------
set_load 0.02 [all_outputs]
set_max_fanout 24 [current_design]
