+incdir+rtl/include
rtl/sm_rom.v
rtl/sm_rf_prog.v
rtl/sm_apb.v
rtl/sm_access.v
rtl/sm_reg_decode.v
rtl/sm_reg_target.v
rtl/sm_rf_testmode.v
rtl/sm_rf_geom.v
rtl/sm_regfile.v
rtl/sm_rom_regs.v
rtl/sm_ecc_regs.v
dv/checkers/sm_apb_chk.sv
dv/checkers/sm_access_chk.sv
dv/checkers/sm_regfile_chk.sv
dv/checkers/sm_ecc_regs_chk.sv
dv/checkers/sm_rom_regs_chk.sv
dv/tb/sm_tb_clock.sv
dv/unit/regs/regs_tb_pkg.sv
dv/unit/regs/regs_tb.sv
