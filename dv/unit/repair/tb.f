+incdir+rtl/include
rtl/sm_reg_target.v
rtl/sm_repair_entry.v
rtl/sm_repair_fuse.v
rtl/sm_repair.v
dv/checkers/sm_repair_chk.sv
dv/tb/sm_tb_clock.sv
dv/unit/repair/tb.sv
