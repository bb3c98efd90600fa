# ============================================================================
# tools.mk : simulator and synthesis commands
# ============================================================================
TOOLS_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
SIM_BIN      := poppy
SIM_COMPILE  := $(TOOLS_DIR)/sim.sh compile
SIM_RUN      := $(TOOLS_DIR)/sim.sh run
GL_SIM       := $(TOOLS_DIR)/gl_sim.sh

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
SYN_BIN      := gatesyn
ELAB_CHECK   := $(TOOLS_DIR)/elab.sh
SYNTH        := $(TOOLS_DIR)/synth.sh

# The block builds of make synth and make synth-reduced aim at 98 % of the
# period at high effort, which keeps both timings above zero on the ECC read
# paths. Layout rows synthesize at the defaults.
SYNTH_BLOCK  := SYN_AIM=0.98 SYN_EFFORT=high $(SYNTH)

# ----------------------------------------------------------------------------
# Place and route, equivalence
# ----------------------------------------------------------------------------
PNR_BIN      := laypnr
EQUIV_BIN    := eqcheck
PNR          := $(TOOLS_DIR)/pnr.sh
PNR_SUMMARY  := $(TOOLS_DIR)/pnr_summary.sh

HOUSE_TOOLS  := $(SIM_BIN) $(SYN_BIN) $(PNR_BIN) $(EQUIV_BIN)
