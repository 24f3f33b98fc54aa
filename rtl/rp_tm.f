+incdir+.
rp_ram_sp.v
rp_fifo.v
rp_reg_slice.v
rp_free_cache.v
rp_bank_read.v
rp_wbuf.v
rp_admit_rel.v
rp_admit_fwd.v
rp_admit_grp.v
rp_admit_queue.v
rp_admit_copy.v
rp_admit_xoff.v
rp_admit.v
rp_bufmgr_grant.v
rp_bufmgr_freelist.v
rp_bufmgr_link.v
rp_bufmgr_walker.v
rp_bufmgr_desc.v
rp_bufmgr.v
rp_mcast_free.v
rp_mcast_link.v
rp_mcast.v
rp_qmgr_queue.v
rp_qmgr_prefetch.v
rp_qmgr_flush.v
rp_qmgr.v
rp_deq_arb.v
rp_deq_ctx.v
rp_deq_port.v
rp_deq.v
rp_sched_rr.v
rp_sched_step.v
rp_sched_cal.v
rp_sched_drr.v
rp_sched.v
rp_pfcwd.v
rp_csr_counter.v
rp_csr_queue.v
rp_csr_ram.v
rp_csr_count.v
rp_csr_config.v
rp_csr_events.v
rp_csr.v
rp_tm.v
