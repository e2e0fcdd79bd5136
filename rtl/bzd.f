rtl/lib/bzd_secded_pkg.sv
rtl/pkg/bzd_pkg.sv
rtl/dirarray/bzd_dirarray_pkg.sv
rtl/lookup/bzd_lookup_pkg.sv
rtl/tracker/bzd_tracker_pkg.sv
rtl/if/bzd_ack_if.sv
rtl/if/bzd_apb_if.sv
rtl/if/bzd_array_if.sv
rtl/if/bzd_buf_if.sv
rtl/if/bzd_ctl_if.sv
rtl/if/bzd_decide_if.sv
rtl/if/bzd_drain_if.sv
rtl/if/bzd_egress_if.sv
rtl/if/bzd_event_if.sv
rtl/if/bzd_follow_if.sv
rtl/if/bzd_msg_if.sv
rtl/if/bzd_recover_if.sv
rtl/if/bzd_req_if.sv
rtl/if/bzd_search_if.sv
rtl/if/bzd_sent_if.sv
rtl/if/bzd_victim_if.sv
rtl/lib/bzd_arb_rr.sv
rtl/lib/bzd_fifo.sv
rtl/lib/bzd_ram_1r1w.sv
rtl/lib/bzd_ram_sp.sv
rtl/lib/bzd_secded_enc.sv
rtl/lib/bzd_secded_fix.sv
rtl/lib/bzd_secded_syn.sv
rtl/ingress/bzd_ingress.sv
rtl/ingress/bzd_ingress_bufs.sv
rtl/ingress/bzd_ingress_framer.sv
rtl/ingress/bzd_ingress_req.sv
rtl/ingress/bzd_ingress_rsp.sv
rtl/dirarray/bzd_dirarray.sv
rtl/dirarray/bzd_dirarray_compare.sv
rtl/dirarray/bzd_dirarray_ecc.sv
rtl/dirarray/bzd_dirarray_plru.sv
rtl/dirarray/bzd_dirarray_walk.sv
rtl/dirarray/bzd_dirarray_way.sv
rtl/dirarray/bzd_dirarray_wbuf.sv
rtl/lookup/bzd_lookup.sv
rtl/lookup/bzd_lookup_bypass.sv
rtl/lookup/bzd_lookup_commit.sv
rtl/lookup/bzd_lookup_decide.sv
rtl/lookup/bzd_lookup_flush.sv
rtl/lookup/bzd_lookup_issue.sv
rtl/lookup/bzd_lookup_s3.sv
rtl/tracker/bzd_retry_queue.sv
rtl/tracker/bzd_tracker.sv
rtl/tracker/bzd_tracker_follow.sv
rtl/tracker/bzd_tracker_hold.sv
rtl/tracker/bzd_tracker_pool.sv
rtl/tracker/bzd_tracker_screen.sv
rtl/tracker/bzd_tracker_search.sv
rtl/protocol/bzd_egress_flit.sv
rtl/protocol/bzd_egress_llc.sv
rtl/protocol/bzd_proto_decide.sv
rtl/protocol/bzd_protocol.sv
rtl/protocol/bzd_snoop_queue.sv
rtl/evict/bzd_evict.sv
rtl/evict/bzd_evict_flush.sv
rtl/evict/bzd_evict_pacer.sv
rtl/csr/bzd_csr.sv
rtl/csr/bzd_csr_count.sv
rtl/csr/bzd_csr_errlog.sv
rtl/csr/bzd_csr_mode.sv
rtl/top/bzd_top.sv
