# M044: the zero extension of the ACL node read word is widened, and the
# assignment cuts it back to the register's width, so the mutant is
# equivalent. Proved at the default build's sizes.
[gold]
read_verilog -I rtl rtl/rp_lkp_upd.v
prep -top rp_lkp_upd

[gate]
read_verilog -I rtl build/equiv/M044/mutant/rtl/rp_lkp_upd.v
prep -top rp_lkp_upd

[strategy sat]
use sat
depth 5
