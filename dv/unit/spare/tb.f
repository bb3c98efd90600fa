+incdir+rtl/include
rtl/sm_col_gather.v
rtl/sm_col_steer.v
rtl/sm_collar_spare.v
dv/checkers/sm_collar_spare_chk.sv
dv/tb/sm_tb_clock.sv
dv/unit/spare/tb.sv
