+incdir+rtl/include
dv/tb/sm_tb_pkg.sv
dv/tb/sm_ref_repair_pkg.sv
dv/unit/bira/bira_lane.sv
dv/unit/bira/tb.sv
