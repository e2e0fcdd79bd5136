// Tracker checker

module bzd_tracker_chk
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker state
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [       GEN_W-1:0] gen        [NUM_TRACKERS],
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS],
    input logic           [NUM_TRACKERS-1:0] compack_due,
    input logic           [NUM_TRACKERS-1:0] follow_pend,
    input logic           [NUM_TRACKERS-1:0] follow_busy,
    input logic           [   TRK_CNT_W-1:0] free_count,
    input logic                              retiring,

    // Allocation and retirement
    input logic                       alloc_valid[2],
    input bzd_trk_alloc_t             alloc_data [2],
    input logic           [TRK_W-1:0] alloc_tid  [2],
    input logic                       ret_valid,
    input logic           [TRK_W-1:0] ret_tid,
    input logic           [GEN_W-1:0] ret_gen,

    // Acknowledgements
    input logic             ack_valid,
    input logic             ack_ready,
    input logic             ack_accept,
    input logic [      4:0] ack_opcode,
    input logic [TRK_W-1:0] ack_tracker,
    input logic [      3:0] ack_block,
    input logic             update_valid,
    input logic [TRK_W-1:0] update_tid,
    input logic             update_count,

    // BackInvs sent on snoop out
    input logic                    sent_valid,
    input logic [       TRK_W-1:0] sent_tracker,
    input logic [       GEN_W-1:0] sent_gen,
    input logic [GROUP_BLOCKS-1:0] sent_mask,

    // Follow-ups
    input logic         rsp_valid,
    input logic         rsp_ready,
    input bzd_msg_t     rsp_msg,
    input logic         llc_valid,
    input logic         llc_ready,
    input bzd_llc_cmd_t llc_cmd,

    // Retry queue handshake
    input logic rq_valid,
    input logic rq_ready
);

  logic                    block_clash;
  logic                    region_clash;
  logic [NUM_TRACKERS-1:0] zero_seen;
  logic [NUM_TRACKERS-1:0] alloc_hit;
  logic [   TRK_CNT_W-1:0] alloc_count;
  logic [GROUP_BLOCKS-1:0] reported      [NUM_TRACKERS];
  logic                    region_wbdata;

  // Two aligned regions overlap when they agree above the larger one's size
  function automatic logic regions_overlap(
      input logic [BADDR_W-1:0] first_addr, input logic [RLOG_W-1:0] first_rlog,
      input logic [BADDR_W-1:0] second_addr, input logic [RLOG_W-1:0] second_rlog);
    logic [RLOG_W-1:0] larger;
    larger = (first_rlog > second_rlog) ? first_rlog : second_rlog;
    return (first_addr >> larger) == (second_addr >> larger);
  endfunction

  // Find two block locks on one block, or overlapping region locks other than the
  // evictions of one region's entries of different owners
  always_comb begin
    block_clash  = 1'b0;
    region_clash = 1'b0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      for (int j = i + 1; j < NUM_TRACKERS; j++) begin
        if (active[i] && active[j]) begin
          if (!trk[i].region_lock && !trk[j].region_lock && trk[i].addr == trk[j].addr) begin
            block_clash = 1'b1;
          end
          if (trk[i].region_lock && trk[j].region_lock &&
              !(trk[i].kind == TRK_EVICT_REGION && trk[j].kind == TRK_EVICT_REGION &&
                trk[i].requester != trk[j].requester) &&
              regions_overlap(
                  trk[i].addr, trk[i].rlog, trk[j].addr, trk[j].rlog
              )) begin
            region_clash = 1'b1;
          end
        end
      end
    end
  end

  a_block_locks_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !block_clash);
  a_region_locks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !region_clash);

  // Allocation only of free ids, slot 1 only with slot 0
  assign alloc_count = TRK_CNT_W'(alloc_valid[0]) + TRK_CNT_W'(alloc_valid[1]);

  a_alloc_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[1] |-> alloc_valid[0]);
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_count <= free_count);
  a_alloc0_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[0] |-> !active[alloc_tid[0]]);
  a_alloc1_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[1] |-> !active[alloc_tid[1]]);
  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[1] |-> alloc_tid[0] != alloc_tid[1]);
  for (genvar k = 0; k < 2; k++) begin : gen_slot
    logic [PENDING_W-1:0] alloc_pending;
    assign alloc_pending = (alloc_data[k].kind == TRK_EVICT_REGION) ? PENDING_W'($countones(
        alloc_data[k].pending_blocks
    )) : PENDING_W'($countones(
        alloc_data[k].pending_cores
    ));

    a_alloc_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[k] |-> alloc_data[k].count == alloc_pending);
    a_alloc_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[k] |-> alloc_data[k].kind <= 3'(TRK_RECOVER));
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == TRK_CNT_W'($countones(
      ~active
  )));

  // Retirement broadcast names a tracker that has left
  a_retired_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> !active[ret_tid]);
  a_retired_gen :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> gen[ret_tid] == ret_gen);

  // Per-tracker counting
  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_trk
    logic [   PENDING_W-1:0] pending_total;
    logic [   PENDING_W-1:0] count;
    logic                    decrement;
    logic                    finished;
    logic [   PENDING_W-1:0] count_last;
    logic                    decrement_last;
    logic                    active_last;
    logic                    finished_last;
    logic [GROUP_BLOCKS-1:0] pending_blocks_last;
    logic [GROUP_BLOCKS-1:0] reported_last;
    logic                    region_last;

    assign alloc_hit[i] = (alloc_valid[0] && alloc_tid[0] == TRK_W'(i)) ||
        (alloc_valid[1] && alloc_tid[1] == TRK_W'(i));
    assign count = trk[i].count;
    // Only state of earlier cycles counts, since the retirement is credited at S1 early in
    // its own cycle
    assign finished = (count == '0) && !compack_due[i] && !follow_pend[i] && !follow_busy[i];
    assign decrement = update_valid && update_count && update_tid == TRK_W'(i);
    assign pending_total = (trk[i].kind == TRK_EVICT_REGION) ? PENDING_W'($countones(
        trk[i].pending_blocks
    )) : PENDING_W'($countones(
        trk[i].pending_cores
    ));

    // Keep last cycle's values. Explicit flops stand in for $past, which one simulator
    // shares between generate iterations.
    always_ff @(posedge clk) begin
      pending_blocks_last <= trk[i].pending_blocks;
      reported_last       <= reported[i];
      region_last         <= (trk[i].kind == TRK_EVICT_REGION);
      count_last          <= count;
      decrement_last      <= decrement;
      finished_last       <= finished;
    end

    // Clear the active history in reset, since reset ends every tracker unfinished
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_last <= 1'b0;
      end else begin
        active_last <= active[i];
      end
    end

    // Remember the BackInvs reported for this allocation
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reported[i] <= '0;
      end else if (alloc_hit[i]) begin
        reported[i] <= '0;
      end else if (sent_valid && sent_tracker == TRK_W'(i) && active[i] && gen[i] == sent_gen) begin
        reported[i] <= reported[i] | sent_mask;
      end
    end

    // Remember whether this allocation has reached zero
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        zero_seen[i] <= 1'b0;
      end else if (alloc_hit[i]) begin
        zero_seen[i] <= 1'b0;
      end else if (active[i] && trk[i].count == '0) begin
        zero_seen[i] <= 1'b1;
      end
    end

    a_count_pending :
    assert property (@(posedge clk) disable iff (!rst_n) active[i] |-> trk[i].count == pending_total);
    a_count_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) decrement |-> trk[i].count != '0);
    a_count_steps_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_last && active[i] |-> count == count_last - PENDING_W'(decrement_last));
    a_zero_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[i] && zero_seen[i] |-> trk[i].count == '0);
    a_retire_finished :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_last && !active[i] |-> finished_last);

    // A region victim releases a block only after its BackInv has left the slice
    a_region_release_after_backinv :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_last && active[i] && region_last |->
        (pending_blocks_last & ~trk[i].pending_blocks & ~reported_last) == '0);

    a_follow_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        follow_pend[i] |-> active[i] && trk[i].count == '0 && trk[i].follow != FOLLOW_NONE);
  end

  // Region victim data is taken only for a block whose BackInv has left
  assign region_wbdata = ack_accept && (ack_opcode == OP_WBDATA) &&
      (trk[ack_tracker].kind == TRK_EVICT_REGION);

  a_region_wbdata_after_backinv :
  assert property (@(posedge clk) disable iff (!rst_n)
      region_wbdata |-> reported[ack_tracker][ack_block]);

  // Handshakes
  a_accept_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ack_accept |-> ack_valid && ack_ready);
  a_llc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_valid && !llc_ready |=> llc_valid && $stable(
      llc_cmd
  ));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_msg
  ));
  a_llc_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_valid |-> active[llc_cmd.tracker] && gen[llc_cmd.tracker] == llc_cmd.gen);
  a_rsp_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> active[rsp_msg.tracker] && gen[rsp_msg.tracker] == rsp_msg.gen);
  // The retirement credited at S1 frees exactly one id in the next cycle
  logic [TRK_CNT_W-1:0] free_count_last;
  logic [TRK_CNT_W-1:0] alloc_count_last;
  logic                 retiring_last;
  logic                 counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted <= 1'b0;
    end else begin
      counted <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    free_count_last  <= free_count;
    alloc_count_last <= alloc_count;
    retiring_last    <= retiring;
  end

  a_retiring :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted |-> free_count == free_count_last - alloc_count_last + TRK_CNT_W'(retiring_last));

  a_rq_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ready |-> rq_valid);

endmodule

bind bzd_tracker bzd_tracker_chk u_bzd_tracker_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .active        (active),
    .gen           (gen),
    .trk           (trk),
    .compack_due   (compack_due),
    .follow_pend   (follow_pend),
    .follow_busy   (follow_busy),
    .free_count    (free_count),
    .retiring      (srch.retiring),
    .alloc_valid   (alloc_valid),
    .alloc_data    (alloc_data),
    .alloc_tid     (alloc_tid),
    .ret_valid     (ret_valid),
    .ret_tid       (ret_tid),
    .ret_gen       (ret_gen),
    .ack_valid     (ack_valid),
    .ack_ready     (ack_ready),
    .ack_accept    (ack_accept),
    .ack_opcode    (ack_event.opcode),
    .ack_tracker   (ack_event.tracker),
    .ack_block     (ack_event.addr[3:0]),
    .update_valid  (update_valid),
    .update_tid    (update_tid),
    .update_count  (update_count),
    .sent_valid    (sent.valid),
    .sent_tracker  (sent.tid),
    .sent_gen      (sent.gen),
    .sent_mask     (sent.mask),
    .rsp_valid     (rsp_valid),
    .rsp_ready     (rsp_ready),
    .rsp_msg       (rsp_msg),
    .llc_valid     (llc_valid),
    .llc_ready     (llc_ready),
    .llc_cmd       (llc_cmd),
    .rq_valid      (rq_valid),
    .rq_ready      (rq_ready)
);
