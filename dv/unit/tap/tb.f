+incdir+rtl/include
rtl/sm_sync.v
rtl/sm_reset_sync.v
rtl/sm_reset_ctrl.v
rtl/sm_tap.v
rtl/sm_tap_cdc.v
dv/checkers/sm_reset_ctrl_chk.sv
dv/checkers/sm_tap_chk.sv
dv/checkers/sm_tap_ctrl_chk.sv
dv/tb/sm_tb_pkg.sv
dv/tb/sm_tb_jtag.sv
dv/tb/sm_tb_clock.sv
dv/unit/tap/tb_tap.sv
