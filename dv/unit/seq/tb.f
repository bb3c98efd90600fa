+incdir+rtl/include
rtl/sm_ram_2p.v
rtl/sm_data_gen.v
rtl/sm_addr_gen.v
rtl/sm_rom.v
rtl/sm_seq_rom.v
rtl/sm_seq.v
dv/checkers/sm_seq_chk.sv
dv/tb/sm_tb_clock.sv
dv/unit/seq/tb_sm_seq.sv
