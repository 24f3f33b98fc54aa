# M013: the zero extension of an increment is widened, and the sum is cut to
# the same width, so the mutant is equivalent.
[gold]
read_verilog -lib syn/fakeram7_2048x39.v
read_verilog -I rtl rtl/rp_ram_sp.v rtl/rp_free_cache.v rtl/rp_bufmgr_freelist.v
prep -top rp_bufmgr_freelist
memory_map

[gate]
read_verilog -lib syn/fakeram7_2048x39.v
read_verilog -I rtl rtl/rp_ram_sp.v rtl/rp_free_cache.v build/equiv/M013/mutant/rtl/rp_bufmgr_freelist.v
prep -top rp_bufmgr_freelist
memory_map

[strategy sat]
use sat
depth 5
