# ============================================================================
# M006.eqy : APB read error flag reset value
# ============================================================================
# apb_rd_err_q only reaches pslverr through apb_rd_done_q, and both are
# loaded by the same read response, so the reset value is never seen at a
# port. Both flags are left unmatched so that one partition holds them, and
# the induction starts from any state.

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/sm_apb.v
prep -top sm_apb

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/sm_apb.v
prep -top sm_apb

[match sm_apb]
gold-nomatch apb_rd_err_q
gold-nomatch apb_rd_done_q

[strategy induction]
use sat
depth 4
