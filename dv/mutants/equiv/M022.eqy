# Proved at the formal build's sizes, where the flattened unit is small enough
# for the partition step; the mutated line does not depend on the sizes.
[gold]
read_verilog -I rtl rtl/rp_admit_rel.v rtl/rp_admit_fwd.v rtl/rp_admit_grp.v rtl/rp_admit_queue.v rtl/rp_admit_copy.v rtl/rp_admit_xoff.v rtl/rp_admit.v
chparam -set NUM_PORTS 4 -set QUEUES_PER_PORT 2 -set CLASS_GROUPS 1 -set NUM_CELLS 32 -set COPY_ENTRIES 8 rp_admit
prep -top rp_admit

[gate]
read_verilog -I rtl rtl/rp_admit_rel.v rtl/rp_admit_fwd.v rtl/rp_admit_grp.v rtl/rp_admit_queue.v rtl/rp_admit_copy.v rtl/rp_admit_xoff.v build/equiv/M022/mutant/rtl/rp_admit.v
chparam -set NUM_PORTS 4 -set QUEUES_PER_PORT 2 -set CLASS_GROUPS 1 -set NUM_CELLS 32 -set COPY_ENTRIES 8 rp_admit
prep -top rp_admit

[strategy sat]
use sat
depth 5
