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
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]

set_clock_uncertainty 0.25 [get_clocks clk]
set_clock_uncertainty 0.50 [get_clocks tck]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# por_n and trst_n assert asynchronously and are released through reset
# synchronizers; rst_n is only ever sampled by a two-flop synchronizer.
set_false_path -from [get_ports {por_n rst_n trst_n}]

# ----------------------------------------------------------------------------
# Core-domain inputs and outputs
# ----------------------------------------------------------------------------
# Budgets are 30 % of the period at the slow end. The functional port to
# macro path is combinational through the collar, so an input-to-output path
# gets the 40 % left between the two budgets.
set clk_in_max  [expr {0.30 * $clk_period}]
set clk_out_max [expr {0.30 * $clk_period}]
set clk_in_min  0.30
set clk_out_min 0.30

set clk_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*
                           func_* mem_rdata* mem_b_rdata* quiesce_ack* pwr_grant
                           fuse_rd_data* fuse_rd_valid fuse_pgm_done}]
set clk_outputs [get_ports {prdata* pready pslverr func_ready* func_rvalid*
                            func_rdata* func_b_ready* func_b_rvalid*
                            func_b_rdata* mem_* quiesce_req* quiesce_mode*
                            pwr_req pwr_req_count* pwr_rel pwr_rel_count*
                            fuse_rd_req fuse_rd_addr* fuse_pgm_req
                            fuse_pgm_addr* fuse_pgm_data* irq run_done run_pass
                            infield_alarm}]

set_input_delay  -max $clk_in_max  -clock clk $clk_inputs
set_input_delay  -min $clk_in_min  -clock clk $clk_inputs
set_output_delay -max $clk_out_max -clock clk $clk_outputs
set_output_delay -min $clk_out_min -clock clk $clk_outputs

# ----------------------------------------------------------------------------
# TAP-domain inputs and outputs
# ----------------------------------------------------------------------------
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
