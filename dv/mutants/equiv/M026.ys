# M026: a malformed request loads ones into dec_mark_reg instead of zeros.
# Every malformed decision is also dropped, and the drop clears the marks on
# m_dec and in the mark events, so the mutant is equivalent. The masking takes
# effect one stage after the register, where a partitioned check sees the two
# registers as unrelated. This script writes a miter of the gold and mutant
# units that starts from one all-zero state, and prove_equiv.py runs signal
# correspondence and PDR on it. Proved at the formal build's sizes.

# Gold
read_verilog -I rtl rtl/rp_admit_rel.v rtl/rp_admit_fwd.v rtl/rp_admit_grp.v rtl/rp_admit_queue.v rtl/rp_admit_copy.v rtl/rp_admit_xoff.v rtl/rp_admit.v
chparam -set NUM_PORTS 4 -set QUEUES_PER_PORT 2 -set CLASS_GROUPS 1 -set NUM_CELLS 32 -set COPY_ENTRIES 8 rp_admit
hierarchy -top rp_admit
proc
flatten
rename rp_admit gold
design -stash gold

# Mutant
read_verilog -I rtl rtl/rp_admit_rel.v rtl/rp_admit_fwd.v rtl/rp_admit_grp.v rtl/rp_admit_queue.v rtl/rp_admit_copy.v rtl/rp_admit_xoff.v build/equiv/M026/mutant/rtl/rp_admit.v
chparam -set NUM_PORTS 4 -set QUEUES_PER_PORT 2 -set CLASS_GROUPS 1 -set NUM_CELLS 32 -set COPY_ENTRIES 8 rp_admit
hierarchy -top rp_admit
proc
flatten
rename rp_admit gate
design -stash gate

# Miter from a common zero state
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt_clean
techmap
opt -fast
setundef -zero -init
setundef -zero
dffunmap
aigmap
write_aiger -zinit build/equiv/M026/miter.aig
