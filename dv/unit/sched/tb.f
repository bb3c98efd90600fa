+incdir+rtl/include
rtl/sm_token.v
rtl/sm_sched_form.v
rtl/sm_sched_slot.v
rtl/sm_sched_sum.v
rtl/sm_sched.v
dv/checkers/sm_sched_chk.sv
dv/tb/sm_tb_clock.sv
dv/unit/sched/sched_ref_pkg.sv
dv/unit/sched/tb_sched.sv
