// Tracker unit proof harness

module bzd_tracker_fv
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
  import bzd_tracker_fv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Mode
    input logic [RLOG_W-1:0] mode_rlog,
    input logic              mode_hash,

    // Lookup choices at S1
    input logic                 issue_new,
    input logic                 issue_retry,
    input bzd_req_t             new_req,
    input logic     [SET_W-1:0] issue_set,

    // Lookup choices at S5
    input logic           choose_park,
    input logic           choose_alloc,
    input logic           choose_evict,
    input logic           choose_recover,
    input bzd_wait_t      park_cond,
    input bzd_trk_alloc_t req_fields,
    input bzd_trk_alloc_t evict_fields,
    input bzd_trk_alloc_t recover_fields,

    // Response in and the follow-up sinks
    input logic     ack_valid,
    input bzd_ack_t ack_msg,
    input logic     ack_early,
    input logic     rsp_ready,
    input logic     llc_ready,

    // Inv and BackInv reports from snoop out
    input logic                    sent_valid,
    input logic [       TRK_W-1:0] sent_tid,
    input logic [       GEN_W-1:0] sent_gen,
    input logic [      CORE_W-1:0] sent_core,
    input logic [GROUP_BLOCKS-1:0] sent_mask,

    // Choices of the properties: a tracker, a block and a core fixed for the trace, and a
    // per-cycle pick
    input logic [  TRK_W-1:0] pick_tracker,
    input logic [BADDR_W-1:0] pick_block,
    input logic [ CORE_W-1:0] pick_core,
    input logic               pick_now
);

  bzd_ctl_if ctl ();
  bzd_search_if srch ();
  bzd_ack_if ack ();
  bzd_follow_if fol ();
  bzd_event_if ev ();
  bzd_sent_if sent ();
  bzd_recover_if rcv ();

  // Harness state
  logic                              first = 1'b1;
  logic           [      RLOG_W-1:0] rlog_q;
  logic           [       TRK_W-1:0] tracker_x;
  logic           [     BADDR_W-1:0] block_x;
  logic           [      CORE_W-1:0] core_x;
  bzd_fv_stage_t                     s1;
  bzd_fv_stage_t                     s2;
  bzd_fv_stage_t                     s3;
  bzd_fv_stage_t                     s4;
  bzd_fv_stage_t                     s5;
  logic           [             2:0] new_in_flight;
  logic                              new_room;
  logic                              take_retry;
  logic                              take_new;
  logic                              pipe_busy;
  logic           [             1:0] need;
  logic                              do_request;
  logic                              do_recover;
  logic                              do_alloc;
  logic                              do_evict;
  logic                              do_park;
  logic                              do_decide;
  bzd_trk_alloc_t                    alloc_req;
  bzd_trk_alloc_t                    alloc_request;
  bzd_trk_alloc_t                    alloc_recover;
  bzd_trk_alloc_t                    alloc_evict;
  logic           [NUM_TRACKERS-1:0] younger_x;
  logic           [NUM_TRACKERS-1:0] alloc_hits;
  logic           [             3:0] mode_care;

  // Unit state and outputs read by the properties
  logic           [NUM_TRACKERS-1:0] active;
  logic           [       GEN_W-1:0] gen           [NUM_TRACKERS];
  bzd_trk_alloc_t                    trk           [NUM_TRACKERS];
  logic           [NUM_TRACKERS-1:0] compack_due;
  logic           [NUM_TRACKERS-1:0] follow_pend;
  logic           [NUM_TRACKERS-1:0] follow_busy;
  logic           [NUM_TRACKERS-1:0] data_sent;
  logic           [NUM_TRACKERS-1:0] hold;
  logic           [GROUP_BLOCKS-1:0] sent_blocks   [NUM_TRACKERS];
  logic           [   NUM_CORES-1:0] sent_cores    [NUM_TRACKERS];
  logic           [NUM_TRACKERS-1:0] retirable;
  logic           [   TRK_CNT_W-1:0] free_count;
  logic           [       TRK_W-1:0] alloc_tid     [           2];
  logic                              key_valid;
  logic           [     BADDR_W-1:0] key_addr;
  logic                              blk_hit;
  logic                              reg_hit;
  logic                              ack_ready;
  logic                              ack_accept;
  logic                              rsp_valid;
  bzd_msg_t                          rsp_msg;
  logic                              llc_valid;
  bzd_llc_cmd_t                      llc_cmd;
  bzd_rq_state_e                     rq_state      [ RETRY_DEPTH];
  bzd_req_t                          rq_entry      [ RETRY_DEPTH];
  bzd_wait_t                         rq_wait       [ RETRY_DEPTH];
  logic                              rq_valid;
  logic           [        RQ_W-1:0] rq_id;
  bzd_req_t                          rq_req;
  logic           [    RQ_CNT_W-1:0] rq_free;
  logic                              park_valid;
  logic                              park_rq_valid;
  logic           [        RQ_W-1:0] park_rq_id;
  logic                              done_valid;
  logic           [        RQ_W-1:0] done_rq_id;

  bzd_tracker u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .srch (srch),
      .ack  (ack),
      .fol  (fol),
      .sent (sent),
      .rcv  (rcv),
      .ev   (ev)
  );

  // Read the unit
  assign active = u_dut.active;
  assign gen = u_dut.gen;
  assign trk = u_dut.trk;
  assign compack_due = u_dut.compack_due;
  assign follow_pend = u_dut.follow_pend;
  assign follow_busy = u_dut.follow_busy;
  assign data_sent = u_dut.u_pool.data_sent;
  assign hold = rcv.hold;
  assign sent_blocks = u_dut.u_screen.sent_blocks;
  assign sent_cores = u_dut.u_screen.sent_cores;
  assign retirable = u_dut.u_pool.retire_candidates;
  assign free_count = srch.free_count;
  assign alloc_tid = srch.alloc_tid;
  assign key_valid = u_dut.u_search.key_valid;
  assign key_addr = u_dut.u_search.key_addr;
  assign blk_hit = srch.blk_hit;
  assign reg_hit = srch.reg_hit;
  assign ack_ready = ack.ready;
  assign ack_accept = ack.accept;
  assign rsp_valid = fol.rsp_valid;
  assign rsp_msg = fol.rsp_msg;
  assign llc_valid = fol.llc_valid;
  assign llc_cmd = fol.llc_cmd;
  assign rq_state = u_dut.u_retry_queue.state;
  assign rq_entry = u_dut.u_retry_queue.entry_req;
  assign rq_wait = u_dut.u_retry_queue.entry_wait;
  assign rq_valid = srch.rq_valid;
  assign rq_id = srch.rq_id;
  assign rq_req = srch.rq_req;
  assign rq_free = srch.rq_free;

  // Reset in the first cycle only
  always_ff @(posedge clk) first <= 1'b0;

  always_comb assume (rst_n == !first);

  // Hold the property choices from the first cycle on
  always_ff @(posedge clk) begin
    tracker_x <= pick_tracker;
    block_x   <= pick_block;
    core_x    <= pick_core;
  end

  always_comb begin
    if (!first) begin
      assume (pick_tracker == tracker_x);
      assume (pick_block == block_x);
      assume (pick_core == core_x);
    end
  end

  // Change the region size only while the unit is idle and no lookup is in flight
  always_ff @(posedge clk) rlog_q <= mode_rlog;

  assign pipe_busy = s2.valid || s3.valid || s4.valid || s5.valid;

  always_comb begin
    assume (mode_rlog <= RLOG_W'(MAX_RLOG));
    if (!first && (pipe_busy || !ctl.idle)) assume (mode_rlog == rlog_q);
  end

  assign ctl.rlog = mode_rlog;
  assign ctl.hash = mode_hash;
  assign mode_care = bzd_region_care(mode_rlog);

  // Issue a retried lookup first, and a new one only when its park will find an entry
  assign new_in_flight = 3'(s2.valid && !s2.retried) + 3'(s3.valid && !s3.retried) +
      3'(s4.valid && !s4.retried) + 3'(s5.valid && !s5.retried);
  assign new_room = rq_free > RQ_CNT_W'(new_in_flight);
  assign take_retry = issue_retry && rq_valid;
  assign take_new = !take_retry && issue_new && new_room;

  always_comb begin
    s1.valid = take_retry || take_new;
    s1.retried = take_retry;
    s1.rq_id = rq_id;
    s1.req = take_retry ? rq_req : new_req;
    s1.set = issue_set;
    s1.conflict = 1'b0;
  end

  assign srch.rq_ready = take_retry;
  assign srch.srch_valid = s1.valid;
  assign srch.srch_addr = s1.req.addr;
  assign srch.srch_set = s1.set;
  assign srch.srch_rq_valid = s1.retried;
  assign srch.srch_rq_id = s1.rq_id;

  // Decide at S5. A conflict parks, and so does an allocation without enough free trackers.
  // A lookup that finds an uncorrectable entry starts its recovery in slot 0 whatever the
  // locks, and parks its request.
  assign need = 2'd1 + 2'(choose_evict);
  assign do_recover = s5.valid && choose_recover && (free_count >= TRK_CNT_W'(1));
  assign do_request = s5.valid && !choose_recover && !s5.conflict && !choose_park && choose_alloc &&
      (free_count >= TRK_CNT_W'(need));
  assign do_alloc = do_request || do_recover;
  assign do_evict = do_request && choose_evict;
  assign do_park = s5.valid && !do_request &&
      (s5.conflict || choose_park || choose_alloc || choose_recover);
  assign do_decide = s5.valid && !do_park;

  always_comb begin
    alloc_request = req_fields;
    alloc_request.kind = TRK_REQ;
    alloc_request.addr = s5.req.addr;
    alloc_request.region_lock = 1'b0;
    alloc_request.rlog = mode_rlog;
    alloc_request.set = s5.set;
    alloc_request.requester = s5.req.src;
    alloc_request.txn = s5.req.txn;
    alloc_recover = recover_fields;
    alloc_recover.kind = TRK_RECOVER;
    alloc_recover.rlog = mode_rlog;
    alloc_recover.set = s5.set;
    alloc_req = do_recover ? alloc_recover : alloc_request;
    alloc_evict = evict_fields;
    alloc_evict.rlog = mode_rlog;
  end

  assign park_valid = do_park;
  assign park_rq_valid = do_park && s5.retried;
  assign park_rq_id = s5.rq_id;
  assign done_valid = do_decide && s5.retried;
  assign done_rq_id = s5.rq_id;

  assign srch.alloc_valid[0] = do_alloc;
  assign srch.alloc_valid[1] = do_evict;
  assign srch.alloc_data[0] = alloc_req;
  assign srch.alloc_data[1] = alloc_evict;
  assign srch.park_valid = park_valid;
  assign srch.park_req = s5.req;
  assign srch.park_wait = park_cond;
  assign srch.park_rq_valid = park_rq_valid;
  assign srch.park_rq_id = park_rq_id;
  assign srch.done_valid = done_valid;
  assign srch.done_rq_id = done_rq_id;

  // Use only eviction kinds in the eviction slot, with the lock grain of the kind, and give
  // evictions and recoveries no follow-up and no CompAck
  always_comb begin
    assume (evict_fields.kind inside {TRK_EVICT_BLOCK, TRK_EVICT_REGION});
    assume (evict_fields.follow == FOLLOW_NONE && !evict_fields.expect_compack);
    assume (recover_fields.follow == FOLLOW_NONE && !recover_fields.expect_compack);
    if (evict_fields.kind == TRK_EVICT_BLOCK) assume (!evict_fields.region_lock);
    if (evict_fields.kind == TRK_EVICT_REGION) assume (evict_fields.region_lock);
  end

  // Mark younger lookups that a new lock covers, as the S5 broadcast does
  function automatic logic covered(input bzd_fv_stage_t lookup);
    logic hit;
    if (alloc_req.region_lock) begin
      hit = do_alloc && bzd_region_hit(lookup.req.addr, alloc_req.addr, mode_care);
    end else begin
      hit = do_alloc && (lookup.req.addr == alloc_req.addr);
    end
    if (do_evict) begin
      if (alloc_evict.region_lock) begin
        hit = hit || bzd_region_hit(lookup.req.addr, alloc_evict.addr, mode_care);
      end else begin
        hit = hit || (lookup.req.addr == alloc_evict.addr);
      end
    end
    return lookup.valid && hit;
  endfunction

  // Order the current uses against the chosen tracker's: slot 0 is older than slot 1, and
  // any later allocation is younger
  always_comb begin
    alloc_hits = '0;
    if (do_alloc) alloc_hits[alloc_tid[0]] = 1'b1;
    if (do_evict) alloc_hits[alloc_tid[1]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) younger_x <= '0;
    else if (do_alloc && alloc_tid[0] == tracker_x) younger_x <= do_evict ? (NUM_TRACKERS'(1) << alloc_tid[1]) : '0;
    else if (do_evict && alloc_tid[1] == tracker_x) younger_x <= '0;
    else younger_x <= younger_x | alloc_hits;
  end

  // Advance the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2 <= '0;
      s3 <= '0;
      s4 <= '0;
      s5 <= '0;
    end else begin
      s2 <= s1;
      s3 <= s2;
      s3.conflict <= s2.conflict || covered(s2);
      s4 <= s3;
      s4.conflict <= s3.conflict || blk_hit || reg_hit || covered(s3);
      s5 <= s4;
      s5.conflict <= s4.conflict || covered(s4);
    end
  end

  // Leave response in, the sinks and the Inv and BackInv reports unconstrained
  assign ack.valid = ack_valid;
  assign ack.ack = ack_msg;
  assign ack.early = ack_early;
  assign fol.rsp_ready = rsp_ready;
  assign fol.llc_ready = llc_ready;
  assign sent.valid = sent_valid;
  assign sent.tid = sent_tid;
  assign sent.gen = sent_gen;
  assign sent.core = sent_core;
  assign sent.mask = sent_mask;

endmodule
