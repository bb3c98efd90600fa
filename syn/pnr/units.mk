# ============================================================================
# units.mk : units laid out one at a time, and the whole block
# ============================================================================
# Each unit is one module of sm_top, synthesized and laid out as its own
# top. A row holds the unit name, its top module, the parameters of a slot
# geometry, its clocks, its core utilization in percent, the block's
# asynchronous reset pins that it takes straight from the pins and the
# macros defined for the read, separated by colons. A dash stands for none,
# and a plus joins two words. A unit without a utilization gets the fixed
# die of config.mk. The access manager has 1,569 ports, which need a die
# perimeter of about 1,500 um at every second track, so its utilization is
# low. Pins on every track touch one another.
#
# The ROM collar is laid out at ROM 0 of the delivered table (16,384 words
# of 72 bits, read latency 2), the widest of its read pipelines.
#
# The rows top4 and top16 are sm_top whole, top4 built with the four-slot
# table of rtl/include/sm_config_reduced.vh and top16 at full size. They take
# the block's own constraints, syn/sm_top.sdc, where every other row takes
# units.sdc. The full-size block has 13,242 ports, so its utilization of
# 25 % is set by the die perimeter that they need (3.8 mm on a side).

PNR_TABLE := \
  collar0:sm_collar:SLOT=0:clk:45:- \
  collar3:sm_collar:SLOT=3:clk:45:- \
  collar2:sm_collar:SLOT=2:clk:45:- \
  collar6:sm_collar:SLOT=6:clk:45:- \
  collar7:sm_collar:SLOT=7:clk:45:- \
  collar13:sm_collar:SLOT=13:clk:45:- \
  rom0:sm_rom_collar:ROM=0:clk:45:- \
  bira0:sm_bira:SLOT=0:clk:45:- \
  bira3:sm_bira:SLOT=3:clk:45:- \
  seq:sm_seq:-:clk:45:- \
  sched:sm_sched:-:clk:45:- \
  regfile:sm_regfile:-:clk:45:- \
  repair:sm_repair:-:clk:45:- \
  fail_cap:sm_fail_cap:-:clk:45:- \
  tengine:sm_tengine:-:clk:45:- \
  access:sm_access:-:clk:15:- \
  apb:sm_apb:-:clk:-:- \
  tap:sm_tap:-:tck:-:trst_n \
  tap_cdc:sm_tap_cdc:-:clk+tck:-:- \
  reset_ctrl:sm_reset_ctrl:-:clk:-:por_n+rst_n \
  top4:sm_top:-:clk+tck:45:por_n+rst_n+trst_n:SM_CONFIG_REDUCED \
  top16:sm_top:-:clk+tck:25:por_n+rst_n+trst_n:-

# The full-size block is left out of the default list, because its
# equivalence check gives no answer (README, section 5). It runs when named.
PNR_OPTIONAL := top16
PNR_UNITS    ?= $(filter-out $(PNR_OPTIONAL),$(foreach row,$(PNR_TABLE),$(firstword $(subst :, ,$(row)))))

# ----------------------------------------------------------------------------
# Field lookup
# ----------------------------------------------------------------------------
# The flow expands every variable once without arguments, so an empty field
# number must still be a valid word index.
pnr_field  = $(filter-out -,$(subst +, ,$(word $(or $(2),1),$(subst :, ,$(filter $(1):%,$(PNR_TABLE))))))
pnr_top    = $(call pnr_field,$(1),2)
pnr_params = $(call pnr_field,$(1),3)
pnr_clocks = $(call pnr_field,$(1),4)
pnr_util   = $(call pnr_field,$(1),5)
pnr_async  = $(call pnr_field,$(1),6)
pnr_define = $(call pnr_field,$(1),7)
pnr_sdc    = $(if $(filter sm_top,$(call pnr_top,$(1))),syn/sm_top.sdc,syn/pnr/units.sdc)
