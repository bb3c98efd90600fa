+incdir+rtl/include
rtl/sm_ram_2p.v
rtl/sm_addr_map.v
rtl/sm_data_expand.v
rtl/sm_collar_cmp.v
rtl/sm_fail_queue.v
rtl/sm_col_gather.v
rtl/sm_col_steer.v
rtl/sm_collar_spare.v
rtl/sm_ecc_enc.v
rtl/sm_ecc_dec.v
rtl/sm_collar_ecc.v
rtl/sm_collar_test.v
rtl/sm_collar_flight.v
rtl/sm_collar.v
dv/checkers/sm_collar_chk.sv
dv/tb/sm_tb_clock.sv
dv/tb/sm_tb_pkg.sv
dv/unit/collar/collar_ref_pkg.sv
dv/unit/collar/collar_macro.sv
dv/unit/collar/collar_slot_env.sv
dv/unit/collar/tb_collar.sv
