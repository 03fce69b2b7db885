+incdir+rtl
rtl/asap7/bsk_ram_1p.v
rtl/asap7/bsk_ram_1r1w.v
rtl/bsk_ssn_tracker.v
rtl/bsk_lq.v
rtl/bsk_sq.v
rtl/bsk_dsc.v
rtl/bsk_fwd_pred.v
rtl/bsk_load_pipe_agu.v
rtl/bsk_load_pipe_tag.v
rtl/bsk_load_pipe_fwd.v
rtl/bsk_load_pipe_out.v
rtl/bsk_load_pipe.v
rtl/bsk_store_pipe.v
rtl/bsk_ssbf.v
rtl/bsk_verify_order.v
rtl/bsk_verify_issue.v
rtl/bsk_verify_decide.v
rtl/bsk_verify_rx.v
rtl/bsk_verify_fetch.v
rtl/bsk_verify_wait.v
rtl/bsk_verify.v
rtl/bsk_atomics.v
rtl/bsk_sb.v
rtl/bsk_l1_atomic_alu.v
rtl/bsk_l1_atomic_resv.v
rtl/bsk_l1_atomic.v
rtl/bsk_l1d.v
rtl/bsk_l1_lanes.v
rtl/bsk_l1_lookup.v
rtl/bsk_l1_probe.v
rtl/bsk_l1_banks.v
rtl/bsk_l1_ctrl.v
rtl/bsk_l1_state.v
rtl/bsk_l1_marks.v
rtl/bsk_l1_fill.v
rtl/bsk_l1_victim.v
rtl/bsk_l1_data.v
rtl/bsk_l1_drain.v
rtl/bsk_l1_tags.v
rtl/bsk_mshr.v
rtl/bsk_mshr_alloc.v
rtl/bsk_mshr_keep.v
rtl/bsk_wbb.v
rtl/bsk_snoop.v
rtl/bsk_dtlb.v
rtl/bsk_dtlb_wait.v
rtl/bsk_pmp.v
rtl/bsk_pma.v
rtl/bsk_l1_flush.v
rtl/bsk_reconfig.v
rtl/bsk_counters.v
rtl/bsk_csr.v
rtl/bsk_lsu.v
