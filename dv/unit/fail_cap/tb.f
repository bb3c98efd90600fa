+incdir+rtl/include
rtl/sm_ram_2p.v
rtl/sm_sync.v
rtl/sm_reset_sync.v
rtl/sm_reset_ctrl.v
rtl/sm_fail_cap.v
dv/checkers/sm_fail_cap_chk.sv
dv/checkers/sm_reset_ctrl_chk.sv
dv/tb/sm_tb_clock.sv
dv/unit/fail_cap/fail_cap_bench.sv
dv/unit/fail_cap/reset_ctrl_bench.sv
dv/unit/fail_cap/tb.sv
