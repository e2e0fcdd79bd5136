rtl/csr/bzd_csr_chk.sv
rtl/csr/bzd_csr_mode_chk.sv
rtl/dirarray/bzd_dirarray_chk.sv
rtl/dirarray/bzd_dirarray_wbuf_chk.sv
rtl/evict/bzd_evict_chk.sv
rtl/evict/bzd_evict_flush_chk.sv
rtl/ingress/bzd_ingress_chk.sv
rtl/lib/bzd_arb_rr_chk.sv
rtl/lib/bzd_fifo_chk.sv
rtl/lookup/bzd_lookup_chk.sv
rtl/lookup/bzd_lookup_commit_chk.sv
rtl/protocol/bzd_protocol_chk.sv
rtl/tracker/bzd_retry_queue_chk.sv
rtl/tracker/bzd_tracker_chk.sv
