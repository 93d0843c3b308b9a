+incdir+rtl
rtl/atc_ram_1r1w.v
rtl/atc_ram_1rw.v
rtl/atc_secded_enc.v
rtl/atc_secded_dec.v
rtl/atc_fe_order.v
rtl/atc_fe_classq.v
rtl/atc_fe_arb.v
rtl/atc_fe_hold.v
rtl/atc_quota_terms.v
rtl/atc_fe_quota.v
rtl/atc_frontend.v
rtl/atc_repl.v
rtl/atc_learn_sampler.v
rtl/atc_learn_hist.v
rtl/atc_learn.v
rtl/atc_tag_decide.v
rtl/atc_tagpipe.v
rtl/atc_mshr_entry.v
rtl/atc_mshr_queue.v
rtl/atc_mshr.v
rtl/atc_dwq.v
rtl/atc_data.v
rtl/atc_wbb.v
rtl/atc_memif.v
rtl/atc_resp.v
rtl/atc_regs_counters.v
rtl/atc_regs_quota.v
rtl/atc_regs.v
rtl/atc_maint.v
rtl/atc_replay.v
rtl/atc_slc.v
