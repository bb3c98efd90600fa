+incdir+rtl/include
+incdir+dv/unit/rom_collar
-f rtl/sm_rom_collar.f
dv/checkers/sm_rom_collar_chk.sv
dv/tb/sm_tb_clock.sv
dv/tb/sm_tb_pkg.sv
dv/tb/sm_ref_rom_pkg.sv
dv/tb/sm_tb_rom.sv
dv/unit/rom_collar/tb.sv
