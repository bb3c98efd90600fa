+incdir+rtl/include
+incdir+dv/unit/tengine
rtl/sm_collar_cmp.v
rtl/sm_reg_target.v
rtl/sm_te_share.v
rtl/sm_te_word.v
rtl/sm_te_rom.v
rtl/sm_tengine.v
rtl/sm_sched_slot.v
rtl/sm_token.v
dv/checkers/sm_tengine_chk.sv
dv/tb/sm_tb_clock.sv
dv/tb/sm_ref_rom_pkg.sv
dv/unit/tengine/te_collar_model.sv
dv/unit/tengine/te_rom_model.sv
dv/unit/tengine/tb.sv
