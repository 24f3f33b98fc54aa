# M052: the upper bound of the ACL RAM numbers becomes inclusive. In the
# default build with eight ACL levels the bound is 32, which no 5-bit RAM
# number reaches, so the mutant is equivalent there. A build with fewer ACL
# levels would accept one more RAM number, which lkp_pslverr does not run.
[gold]
read_verilog -I rtl rtl/rp_lkp_csr.v
prep -top rp_lkp_csr

[gate]
read_verilog -I rtl build/equiv/M052/mutant/rtl/rp_lkp_csr.v
prep -top rp_lkp_csr

[strategy sat]
use sat
depth 5
