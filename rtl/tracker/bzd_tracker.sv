// Trackers and retry queue

module bzd_tracker
  import bzd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          bzd_ctl_if.tracker    ctl,
          bzd_search_if.tracker srch,
          bzd_ack_if.tracker    ack,
          bzd_follow_if.tracker fol,
          bzd_sent_if.tracker   sent,
          bzd_recover_if.tracker rcv,
          bzd_event_if.source   ev
);

  // Tracker state
  logic           [NUM_TRACKERS-1:0] active;
  logic           [       GEN_W-1:0] gen                [NUM_TRACKERS];
  bzd_trk_alloc_t                    trk                [NUM_TRACKERS];
  logic           [       SET_W-1:0] trk_set            [NUM_TRACKERS];
  logic           [NUM_TRACKERS-1:0] compack_due;
  logic           [NUM_TRACKERS-1:0] follow_pend;
  logic           [NUM_TRACKERS-1:0] follow_take;
  logic           [NUM_TRACKERS-1:0] follow_busy;
  logic           [   TRK_CNT_W-1:0] free_count;

  // Allocation
  logic                              alloc_valid        [           2];
  bzd_trk_alloc_t                    alloc_data         [           2];
  logic           [       TRK_W-1:0] alloc_tid          [           2];
  logic           [       GEN_W-1:0] alloc_gen          [           2];

  // Retirement broadcast
  logic                              ret_valid;
  logic           [       TRK_W-1:0] ret_tid;
  logic           [       GEN_W-1:0] ret_gen;
  logic           [       SET_W-1:0] ret_set;

  // Acknowledgement update
  logic                              ack_valid;
  bzd_ack_t                          ack_event;
  logic                              ack_early;
  logic                              ack_ready;
  logic                              ack_accept;
  logic                              update_valid;
  logic           [       TRK_W-1:0] update_tid;
  logic                              update_core_clear;
  logic           [      CORE_W-1:0] update_core;
  logic                              update_block_clear;
  logic           [GROUP_BLOCKS-1:0] update_block_mask;
  logic                              update_count;
  logic                              update_compack;
  logic                              update_fwdack;
  logic                              update_data_sent;

  // Follow-ups
  logic                              rsp_valid;
  logic                              rsp_ready;
  bzd_msg_t                          rsp_msg;
  logic                              llc_valid;
  logic                              llc_ready;
  bzd_llc_cmd_t                      llc_cmd;

  // Search and retry queue
  logic                              key_valid;
  logic           [     BADDR_W-1:0] key_addr;
  logic                              key_rq_valid;
  logic           [        RQ_W-1:0] key_rq_id;
  logic                              rq_match;
  bzd_wait_t                         rq_match_wait;
  logic                              park_valid;
  logic                              park_rq_valid;
  logic                              done_valid;
  logic                              rq_valid;
  logic                              rq_ready;
  logic           [        RQ_W-1:0] rq_id;
  logic           [    RQ_CNT_W-1:0] rq_free;
  logic                              rq_empty;

  // Interface nets
  assign alloc_valid = srch.alloc_valid;
  assign alloc_data = srch.alloc_data;
  assign srch.alloc_tid = alloc_tid;
  assign srch.alloc_gen = alloc_gen;
  assign srch.free_count = free_count;
  assign ack_valid = ack.valid;
  assign ack_event = ack.ack;
  assign ack_early = ack.early;
  assign ack.ready = ack_ready;
  assign ack.accept = ack_accept;
  assign fol.rsp_valid = rsp_valid;
  assign fol.rsp_msg = rsp_msg;
  assign rsp_ready = fol.rsp_ready;
  assign fol.llc_valid = llc_valid;
  assign fol.llc_cmd = llc_cmd;
  assign llc_ready = fol.llc_ready;
  assign park_valid = srch.park_valid;
  assign park_rq_valid = srch.park_rq_valid;
  assign done_valid = srch.done_valid;
  assign srch.rq_valid = rq_valid;
  assign rq_ready = srch.rq_ready;
  assign srch.rq_id = rq_id;
  assign srch.rq_free = rq_free;

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_set
    assign trk_set[i] = trk[i].set;
  end

  bzd_tracker_pool u_pool (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_data        (alloc_data),
      .alloc_tid         (alloc_tid),
      .alloc_gen         (alloc_gen),
      .free_count        (free_count),
      .retiring          (srch.retiring),
      .update_valid      (update_valid),
      .update_tid        (update_tid),
      .update_core_clear (update_core_clear),
      .update_core       (update_core),
      .update_block_clear(update_block_clear),
      .update_block_mask (update_block_mask),
      .update_count      (update_count),
      .update_compack    (update_compack),
      .update_fwdack     (update_fwdack),
      .update_data_sent  (update_data_sent),
      .follow_take       (follow_take),
      .follow_busy       (follow_busy),
      .active            (active),
      .gen               (gen),
      .trk               (trk),
      .compack_due       (compack_due),
      .follow_pend       (follow_pend),
      .ret_valid         (ret_valid),
      .ret_tid           (ret_tid),
      .ret_gen           (ret_gen),
      .ret_set           (ret_set)
  );

  bzd_tracker_screen u_screen (
      .clk               (clk),
      .rst_n             (rst_n),
      .ack_valid         (ack_valid),
      .ack               (ack_event),
      .ack_early         (ack_early),
      .ack_ready         (ack_ready),
      .ack_accept        (ack_accept),
      .active            (active),
      .gen               (gen),
      .trk               (trk),
      .compack_due       (compack_due),
      .alloc_valid       (alloc_valid),
      .alloc_tid         (alloc_tid),
      .sent_valid        (sent.valid),
      .sent_tracker      (sent.tid),
      .sent_gen          (sent.gen),
      .sent_core         (sent.core),
      .sent_mask         (sent.mask),
      .update_valid      (update_valid),
      .update_tid        (update_tid),
      .update_core_clear (update_core_clear),
      .update_core       (update_core),
      .update_block_clear(update_block_clear),
      .update_block_mask (update_block_mask),
      .update_count      (update_count),
      .update_compack    (update_compack),
      .update_fwdack     (update_fwdack),
      .update_data_sent  (update_data_sent),
      .ev                (ev.ev),
      .log_valid         (ev.log_valid),
      .log               (ev.log)
  );

  bzd_tracker_follow u_follow (
      .clk        (clk),
      .rst_n      (rst_n),
      .follow_pend(follow_pend),
      .gen        (gen),
      .trk        (trk),
      .follow_take(follow_take),
      .follow_busy(follow_busy),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp_msg    (rsp_msg),
      .llc_valid  (llc_valid),
      .llc_ready  (llc_ready),
      .llc_cmd    (llc_cmd)
  );

  bzd_tracker_search u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .srch_valid   (srch.srch_valid),
      .srch_addr    (srch.srch_addr),
      .srch_set     (srch.srch_set),
      .srch_rq_valid(srch.srch_rq_valid),
      .srch_rq_id   (srch.srch_rq_id),
      .active       (active),
      .gen          (gen),
      .trk          (trk),
      .key_valid    (key_valid),
      .key_addr     (key_addr),
      .key_rq_valid (key_rq_valid),
      .key_rq_id    (key_rq_id),
      .rq_match     (rq_match),
      .rq_match_wait(rq_match_wait),
      .blk_hit      (srch.blk_hit),
      .blk_wait     (srch.blk_wait),
      .reg_hit      (srch.reg_hit),
      .reg_wait     (srch.reg_wait),
      .rq_hit       (srch.rq_hit),
      .rq_wait      (srch.rq_wait),
      .way_lock     (srch.way_lock)
  );

  bzd_retry_queue u_retry_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .rlog         (ctl.rlog),
      .park_valid   (park_valid),
      .park_req     (srch.park_req),
      .park_wait    (srch.park_wait),
      .park_rq_valid(park_rq_valid),
      .park_rq_id   (srch.park_rq_id),
      .done_valid   (done_valid),
      .done_rq_id   (srch.done_rq_id),
      .rq_valid     (rq_valid),
      .rq_ready     (rq_ready),
      .rq_id        (rq_id),
      .rq_req       (srch.rq_req),
      .rq_free      (rq_free),
      .rq_hold_new  (srch.rq_hold_new),
      .rq_pair      (srch.rq_pair),
      .rq_empty     (rq_empty),
      .active       (active),
      .gen          (gen),
      .trk_set      (trk_set),
      .free_count   (free_count),
      .alloc_valid  (alloc_valid),
      .alloc_tid    (alloc_tid),
      .alloc_gen    (alloc_gen),
      .ret_valid    (ret_valid),
      .ret_tid      (ret_tid),
      .ret_gen      (ret_gen),
      .ret_set      (ret_set),
      .key_valid    (key_valid),
      .key_addr     (key_addr),
      .key_rq_valid (key_rq_valid),
      .key_rq_id    (key_rq_id),
      .match_hit    (rq_match),
      .match_wait   (rq_match_wait)
  );

  // Hold each recovery behind the older locks on its blocks
  bzd_tracker_hold u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .recover_valid (alloc_valid[0] && (alloc_data[0].kind == TRK_RECOVER)),
      .recover_tid   (alloc_tid[0]),
      .recover_addr  (alloc_data[0].addr),
      .recover_region(alloc_data[0].region_lock),
      .recover_rlog  (alloc_data[0].rlog),
      .active        (active),
      .trk           (trk),
      .hold          (rcv.hold)
  );

  // Log one error per record
  assign ev.log_second = 1'b0;

  // Report idle for the drain
  assign ctl.idle = (free_count == TRK_CNT_W'(NUM_TRACKERS)) && rq_empty;

endmodule
