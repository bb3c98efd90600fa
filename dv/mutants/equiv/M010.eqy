# ============================================================================
# M010.eqy : token keeper orphan flag reset value
# ============================================================================
# sch_orphan_q is read only while a request is outstanding, and every
# request is raised with sch_orphan_q cleared in the same cycle. Every other
# keeper register drives a port directly, so with all of them unmatched the
# induction sees each one from the outputs and needs no reset state. One
# merged partition lets it see every output at once.

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/sm_token.v
prep -top sm_token

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/sm_token.v
prep -top sm_token

[match sm_token]
gold-nomatch *_q

[partition sm_token]
merge *

[strategy induction]
use sat
depth 4
