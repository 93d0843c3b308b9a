+incdir+rtl
rtl/atc_ram_1r1w.v
rtl/atc_secded_enc.v
rtl/atc_secded_dec.v
rtl/atc_quota_terms.v
rtl/atc_fe_quota.v
rtl/atc_fe_hold.v
rtl/atc_hn_intake.v
rtl/atc_hn_issue.v
rtl/atc_hn_resv.v
rtl/atc_hn_tracker.v
rtl/atc_hn_decide.v
rtl/atc_hn_pipe.v
rtl/atc_hn_bib.v
rtl/atc_hn_snoop.v
rtl/atc_hn_memif.v
rtl/atc_hn_cmp.v
rtl/atc_hn_dbuf.v
rtl/atc_regs_quota.v
rtl/atc_hn_regs_counters.v
rtl/atc_hn_regs.v
rtl/atc_hn.v
