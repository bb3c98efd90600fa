+define+SM_BIRA_DUT
+incdir+rtl/include
rtl/sm_bira.v
dv/checkers/sm_bira_chk.sv
dv/tb/sm_tb_pkg.sv
dv/tb/sm_ref_repair_pkg.sv
dv/tb/sm_tb_clock.sv
dv/unit/bira/bira_lane.sv
dv/unit/bira/tb.sv
