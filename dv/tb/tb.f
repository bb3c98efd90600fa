-f rtl/sm_top.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/sm_fault_pkg.sv
dv/tb/sm_tb_pkg.sv
dv/tb/sm_ref_ecc_pkg.sv
dv/tb/sm_ref_pkg.sv
dv/tb/sm_ref_repair_pkg.sv
dv/tb/sm_ref_te_pkg.sv
dv/tb/sm_ref_rom_pkg.sv
dv/tb/sm_ref_te_rom_pkg.sv
dv/tb/sm_tb_mem.sv
dv/tb/sm_tb_apb.sv
dv/tb/sm_tb_jtag.sv
dv/tb/sm_tb_owner.sv
dv/tb/sm_tb_pwr.sv
dv/tb/sm_tb_fuse.sv
dv/tb/sm_tb_rom.sv
dv/tb/sm_tb_rom_owner.sv
dv/tb/sm_tb_cfg.sv
dv/tb/sm_sys_node.sv
dv/tb/sm_tb_cov.sv
dv/tb/sm_tb_sb.sv
dv/tb/tb_top.sv
dv/checkers/sm_access_chk.sv
dv/checkers/sm_apb_chk.sv
dv/checkers/sm_bira_chk.sv
dv/checkers/sm_collar_chk.sv
dv/checkers/sm_collar_spare_chk.sv
dv/checkers/sm_ecc_regs_chk.sv
dv/checkers/sm_fail_cap_chk.sv
dv/checkers/sm_regfile_chk.sv
dv/checkers/sm_repair_chk.sv
dv/checkers/sm_reset_ctrl_chk.sv
dv/checkers/sm_reset_start.sv
dv/checkers/sm_rom_collar_chk.sv
dv/checkers/sm_rom_regs_chk.sv
dv/checkers/sm_sched_chk.sv
dv/checkers/sm_seq_chk.sv
dv/checkers/sm_tap_chk.sv
dv/checkers/sm_tap_ctrl_chk.sv
dv/checkers/sm_tengine_chk.sv
dv/checkers/sm_top_chk.sv
