+incdir+rtl/include
rtl/sm_rom_sig.v
rtl/sm_rom_collar.v
