# M048: the default of the command range check is set to 1, but the loop
# below it assigns the check for every one of the 32 RAM numbers, so the
# default is never seen and the mutant is equivalent. Proved at the default
# build's sizes.
[gold]
read_verilog -I rtl rtl/rp_lkp_csr.v
prep -top rp_lkp_csr

[gate]
read_verilog -I rtl build/equiv/M048/mutant/rtl/rp_lkp_csr.v
prep -top rp_lkp_csr

[strategy sat]
use sat
depth 5
