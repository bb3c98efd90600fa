-f rtl/sm_top.f
+incdir+dv/tb
+define+SM_TB_NO_TAP_DRIVER
dv/tb/sm_fault_pkg.sv
dv/tb/sm_tb_pkg.sv
dv/tb/sm_ref_ecc_pkg.sv
dv/tb/sm_ref_pkg.sv
dv/tb/sm_ref_rom_pkg.sv
dv/tb/sm_tb_mem.sv
dv/tb/sm_tb_rom.sv
dv/tb/sm_tb_apb.sv
dv/tb/sm_tb_owner.sv
dv/tb/sm_tb_pwr.sv
dv/tb/sm_tb_fuse.sv
dv/tb/sm_tb_rom_owner.sv
dv/tb/sm_sys_node.sv
dv/tb/sm_tb_jtag.sv
dv/tb/sm_tb_cov.sv
dv/tb/sm_tb_sb.sv
dv/system/dual/tb.sv
