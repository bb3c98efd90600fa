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

# ----------------------------------------------------------------------------
# Place and route, equivalence
# ----------------------------------------------------------------------------
PNR_BIN      := laypnr
EQUIV_BIN    := eqcheck
PNR          := $(TOOLS_DIR)/pnr.sh
PNR_SUMMARY  := $(TOOLS_DIR)/pnr_summary.sh

HOUSE_TOOLS  := $(SIM_BIN) $(SYN_BIN) $(PNR_BIN) $(EQUIV_BIN)
