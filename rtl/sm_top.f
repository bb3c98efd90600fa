+incdir+rtl/include
rtl/sm_sync.v
rtl/sm_reset_sync.v
rtl/sm_ram_2p.v
rtl/sm_reset_ctrl.v
rtl/sm_apb.v
rtl/sm_access.v
rtl/sm_tap.v
rtl/sm_tap_cdc.v
rtl/sm_reg_decode.v
rtl/sm_reg_target.v
rtl/sm_rom.v
rtl/sm_rf_prog.v
rtl/sm_rf_testmode.v
rtl/sm_rf_geom.v
rtl/sm_regfile.v
rtl/sm_ecc_regs.v
rtl/sm_rom_regs.v
rtl/sm_token.v
rtl/sm_sched_form.v
rtl/sm_sched_slot.v
rtl/sm_sched_sum.v
rtl/sm_sched.v
rtl/sm_addr_gen.v
rtl/sm_data_gen.v
rtl/sm_seq_rom.v
rtl/sm_seq.v
rtl/sm_addr_map.v
rtl/sm_data_expand.v
rtl/sm_collar_cmp.v
rtl/sm_fail_queue.v
rtl/sm_collar_test.v
rtl/sm_collar_flight.v
rtl/sm_col_gather.v
rtl/sm_col_steer.v
rtl/sm_collar_spare.v
rtl/sm_ecc_enc.v
rtl/sm_ecc_dec.v
rtl/sm_collar_ecc.v
rtl/sm_collar.v
rtl/sm_fail_cap.v
rtl/sm_te_share.v
rtl/sm_te_word.v
rtl/sm_te_rom.v
rtl/sm_tengine.v
rtl/sm_bira.v
rtl/sm_repair_entry.v
rtl/sm_repair_fuse.v
rtl/sm_repair.v
rtl/sm_rom_sig.v
rtl/sm_rom_collar.v
rtl/sm_rom_slots.v
rtl/sm_top.v
