+incdir+rtl/include
dv/tb/sm_fault_pkg.sv
dv/tb/sm_ref_ecc_pkg.sv
dv/tb/sm_ref_pkg.sv
dv/tb/sm_ref_te_pkg.sv
dv/unit/ref_model/tb.sv
