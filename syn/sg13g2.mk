# ============================================================================
# sg13g2.mk : IHP SG13G2 libraries for synthesis and timing
# ============================================================================
SG13G2_CELLS  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

# Slow corner, 1.08 V and 125 C, at which the clocks are met
export SYN_LIBS     = $(SG13G2_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export SYN_TECH_LEF = $(SG13G2_CELLS)/lef/sg13g2_tech.lef
export SYN_CELL_LEF = $(SG13G2_CELLS)/lef/sg13g2_stdcell.lef

# The cells that the layout platform for SG13G2 bars are barred here too, so
# the netlist holds no cell that placement would refuse.
export SYN_DONT_USE = sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_sighold sg13g2_dfrbp_2
export SYN_TIE_HI   = sg13g2_tiehi L_HI
export SYN_TIE_LO   = sg13g2_tielo L_LO
export SYN_THREADS  = $(JOBS)
