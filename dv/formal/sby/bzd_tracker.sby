[tasks]
locks locks_props queue_cut retire_cut bounded
hold hold_props queue_cut search_cut retire_cut bounded
count count_props queue_cut search_cut bounded
ack ack_props queue_cut search_cut unbounded
retry retry_props pool_cut bounded
progress progress_props retire_cut bounded
ack_bmc ack_props queue_cut search_cut bounded
locks_ind locks_props queue_cut retire_cut unbounded
count_ind count_props queue_cut search_cut unbounded
life life_props queue_cut search_cut

[options]
bounded: mode bmc
unbounded: mode prove
vcd off
locks: depth 13
hold: depth 10
count: depth 12
ack: depth 2
retry: depth 17
progress: depth 20
ack_bmc: depth 8
locks_ind: depth 2
count_ind: depth 2
life: mode cover
life: depth 24

[engines]
smtbmc bitwuzla

[script]
locks_props: read_slang --top bzd_tracker_fv -f bzd_tracker_fv.f bzd_tracker_fv_locks.sv
count_props: read_slang --top bzd_tracker_fv -f bzd_tracker_fv.f bzd_tracker_fv_count.sv
ack_props: read_slang --top bzd_tracker_fv -f bzd_tracker_fv.f bzd_tracker_fv_ack.sv
retry_props: read_slang --top bzd_tracker_fv -f bzd_tracker_fv.f bzd_tracker_fv_retry.sv
progress_props: read_slang --top bzd_tracker_fv -f bzd_tracker_fv.f bzd_tracker_fv_progress.sv
hold_props: read_slang --top bzd_tracker_fv -f bzd_tracker_fv.f bzd_tracker_fv_hold.sv
life_props: read_slang --top bzd_tracker_fv -f bzd_tracker_fv.f bzd_tracker_fv_count.sv bzd_tracker_fv_life.sv
prep -top bzd_tracker_fv
queue_cut: select -assert-count 5 w:u_dut.u_retry_queue.rq_valid w:u_dut.u_retry_queue.rq_id w:u_dut.u_retry_queue.rq_req w:u_dut.u_retry_queue.rq_free w:u_dut.u_retry_queue.rq_empty
search_cut: select -assert-count 2 w:u_dut.u_search.blk_hit w:u_dut.u_search.reg_hit
pool_cut: select -assert-count 8 w:u_dut.u_pool.active w:u_dut.u_pool.gen w:u_dut.u_pool.trk w:u_dut.u_pool.free_count w:u_dut.u_pool.ret_valid w:u_dut.u_pool.ret_tid w:u_dut.u_pool.ret_gen w:u_dut.u_pool.ret_set
queue_cut: cutpoint w:u_dut.u_retry_queue.rq_valid w:u_dut.u_retry_queue.rq_id w:u_dut.u_retry_queue.rq_req w:u_dut.u_retry_queue.rq_free w:u_dut.u_retry_queue.rq_empty
search_cut: cutpoint w:u_dut.u_search.blk_hit w:u_dut.u_search.reg_hit
retire_cut: cutpoint w:u_dut.u_pool.retire_candidates
pool_cut: cutpoint w:u_dut.u_pool.active w:u_dut.u_pool.gen w:u_dut.u_pool.trk w:u_dut.u_pool.free_count
pool_cut: cutpoint w:u_dut.u_pool.ret_valid w:u_dut.u_pool.ret_tid w:u_dut.u_pool.ret_gen w:u_dut.u_pool.ret_set
pool_cut: cutpoint w:u_dut.u_search.blk_hit w:u_dut.u_search.reg_hit
opt_clean

[file bzd_tracker_fv.f]
-f bzd_size.f
bzd_secded_pkg.sv
bzd_pkg.sv
bzd_tracker_pkg.sv
bzd_ctl_if.sv
bzd_search_if.sv
bzd_ack_if.sv
bzd_follow_if.sv
bzd_event_if.sv
bzd_sent_if.sv
bzd_recover_if.sv
bzd_arb_rr.sv
bzd_tracker_pool.sv
bzd_tracker_screen.sv
bzd_tracker_follow.sv
bzd_tracker_hold.sv
bzd_tracker_search.sv
bzd_retry_queue.sv
bzd_tracker.sv
bzd_tracker_fv_pkg.sv
bzd_tracker_fv.sv

[files]
bzd_size.f ${BZD_FV_SIZE}
rtl/lib/bzd_secded_pkg.sv
rtl/pkg/bzd_pkg.sv
rtl/if/bzd_ctl_if.sv
rtl/if/bzd_search_if.sv
rtl/if/bzd_ack_if.sv
rtl/if/bzd_follow_if.sv
rtl/if/bzd_event_if.sv
rtl/if/bzd_sent_if.sv
rtl/if/bzd_recover_if.sv
rtl/lib/bzd_arb_rr.sv
${BZD_FV_RTL}/bzd_tracker_pkg.sv
${BZD_FV_RTL}/bzd_tracker_pool.sv
${BZD_FV_RTL}/bzd_tracker_screen.sv
${BZD_FV_RTL}/bzd_tracker_follow.sv
${BZD_FV_RTL}/bzd_tracker_hold.sv
${BZD_FV_RTL}/bzd_tracker_search.sv
${BZD_FV_RTL}/bzd_retry_queue.sv
${BZD_FV_RTL}/bzd_tracker.sv
dv/formal/sby/bzd_tracker_fv_pkg.sv
dv/formal/sby/bzd_tracker_fv.sv
locks_props: dv/formal/sby/bzd_tracker_fv_locks.sv
count_props: dv/formal/sby/bzd_tracker_fv_count.sv
ack_props: dv/formal/sby/bzd_tracker_fv_ack.sv
retry_props: dv/formal/sby/bzd_tracker_fv_retry.sv
progress_props: dv/formal/sby/bzd_tracker_fv_progress.sv
hold_props: dv/formal/sby/bzd_tracker_fv_hold.sv
life_props: dv/formal/sby/bzd_tracker_fv_count.sv
life_props: dv/formal/sby/bzd_tracker_fv_life.sv
