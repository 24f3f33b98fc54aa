# M030: prior_total is all ones instead of zero while the commit stage holds no
# packet. It reaches only the decision variant that includes the commit stage's
# charges, and that variant is picked only with commit_pass, which implies
# commit_live. The wires of that variant and of the pick are left unmatched, so
# the partition that holds the pick also holds the values it masks. Proved at
# the formal build's sizes, like M022.
[gold]
read_verilog -I rtl rtl/rp_admit_rel.v rtl/rp_admit_fwd.v rtl/rp_admit_grp.v rtl/rp_admit_queue.v rtl/rp_admit_copy.v rtl/rp_admit_xoff.v rtl/rp_admit.v
chparam -set NUM_PORTS 4 -set QUEUES_PER_PORT 2 -set CLASS_GROUPS 1 -set NUM_CELLS 32 -set COPY_ENTRIES 8 rp_admit
prep -top rp_admit

[gate]
read_verilog -I rtl rtl/rp_admit_rel.v rtl/rp_admit_fwd.v rtl/rp_admit_grp.v rtl/rp_admit_queue.v rtl/rp_admit_copy.v rtl/rp_admit_xoff.v build/equiv/M030/mutant/rtl/rp_admit.v
chparam -set NUM_PORTS 4 -set QUEUES_PER_PORT 2 -set CLASS_GROUPS 1 -set NUM_CELLS 32 -set COPY_ENTRIES 8 rp_admit
prep -top rp_admit

[match rp_admit]
gold-nomatch prior_total
gold-nomatch /g_var\[1\]\..*/
gold-nomatch /variant_.*/
gold-nomatch commit_pass
gold-nomatch dec_pick
gold-nomatch /picked_.*/

[strategy sat]
use sat
depth 5
