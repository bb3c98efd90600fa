# ============================================================================
# M043.eqy : in-field register read default value
# ============================================================================
# te_rd_val keeps its default only for an offset that no register decodes,
# and then te_hit is low, so the read data register loads zero either way.
# te_rd_val and te_hit, and the ports of the register target they reach, are
# left unmatched so that the decode joins the partition of reg_rdata. The te_ signals share one partition, which avoids
# thousands of single-bit runs.

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/sm_collar_cmp.v gold/rtl/sm_reg_target.v gold/rtl/sm_te_share.v gold/rtl/sm_te_word.v gold/rtl/sm_te_rom.v gold/rtl/sm_tengine.v
prep -top sm_tengine
flatten

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/sm_collar_cmp.v gate/rtl/sm_reg_target.v gate/rtl/sm_te_share.v gate/rtl/sm_te_word.v gate/rtl/sm_te_rom.v gate/rtl/sm_tengine.v
prep -top sm_tengine
flatten

[match sm_tengine]
gold-nomatch te_rd_val
gold-nomatch te_hit
gold-nomatch u_target.rd_val
gold-nomatch u_target.hit

[partition sm_tengine]
merge te_*

[strategy sat]
use sat
depth 2
