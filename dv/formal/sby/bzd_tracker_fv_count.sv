// Acknowledgement count and follow-up properties

module bzd_tracker_fv_count
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
  import bzd_tracker_fv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic           [       TRK_W-1:0] tracker_x,
    input logic                              do_alloc,
    input logic                              do_evict,
    input bzd_trk_alloc_t                    alloc_req,
    input bzd_trk_alloc_t                    alloc_evict,
    input logic           [       TRK_W-1:0] alloc_tid  [           2],
    input logic           [TRK_CNT_W-1:0]    free_count,
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [NUM_TRACKERS-1:0] compack_due,
    input logic           [NUM_TRACKERS-1:0] follow_pend,
    input logic           [NUM_TRACKERS-1:0] follow_busy,
    input logic           [NUM_TRACKERS-1:0] data_sent,
    input logic           [       GEN_W-1:0] gen        [NUM_TRACKERS],
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS],
    input bzd_ack_t                          ack_msg,
    input logic                              ack_accept,
    input logic                              rsp_valid,
    input logic                              rsp_ready,
    input bzd_msg_t                          rsp_msg,
    input logic                              llc_valid,
    input logic                              llc_ready,
    input bzd_llc_cmd_t                      llc_cmd
);

  bzd_trk_alloc_t                 entry;
  logic                           live;
  logic                           taken;
  bzd_trk_alloc_t                 taken_entry;
  logic                           acked;
  logic                           decrement;
  logic                           llc_sent;
  logic                           rsp_sent;
  logic                           owed;
  logic                           llc_held;
  logic                           rsp_held;

  // Ghost state of the current allocation of the tracker, with targets as wide as the wider of
  // the core and block bitmaps
  logic           [PENDING_MAX-1:0] awaited;
  logic           [PENDING_MAX-1:0] awaited_now;
  logic                           zero_seen;
  logic                           fwd_data_sent;
  logic                           compack_seen;
  logic           [          1:0] follow_sent;
  logic                           running_last;
  logic                           active_last;
  logic           [PENDING_W-1:0] count_last;
  logic                           decrement_last;
  logic                           owed_last;
  logic                           compack_owed_last;

  // Give every allocation a count equal to its pending targets
  always_comb begin
    assume (alloc_req.count == PENDING_W'($countones(alloc_req.pending_cores)));
    assume (alloc_evict.count == bzd_fv_pending(alloc_evict));
  end

  // Keep snooped cores among the first eight, because every core bit is handled alike and a count
  // over 128 bits is out of the solver's reach beyond a few cycles. A build of eight cores or
  // fewer needs no such limit.
  if (NUM_CORES > 8) begin : gen_core_limit
    always_comb begin
      assume (alloc_req.pending_cores[NUM_CORES-1:8] == '0);
      assume (alloc_evict.pending_cores[NUM_CORES-1:8] == '0);
    end
  end

  // Follow one tracker, any of them
  assign entry = trk[tracker_x];
  assign live = active[tracker_x];
  assign taken = (do_alloc && alloc_tid[0] == tracker_x) || (do_evict && alloc_tid[1] == tracker_x);
  assign taken_entry = (do_evict && alloc_tid[1] == tracker_x) ? alloc_evict : alloc_req;
  assign acked = ack_accept && ack_msg.tracker == tracker_x;
  assign decrement = acked && (ack_msg.opcode == OP_INVACK || ack_msg.opcode == OP_FWDACK);
  assign llc_held = llc_valid && llc_cmd.tracker == tracker_x;
  assign rsp_held = rsp_valid && rsp_msg.tracker == tracker_x;
  assign llc_sent = llc_held && llc_ready;
  assign rsp_sent = rsp_held && rsp_ready;
  assign owed = (entry.follow == FOLLOW_READSEND) || (entry.follow == FOLLOW_GRANTM) ||
      ((entry.follow == FOLLOW_FWD) && !fwd_data_sent);

  // Keep the targets still awaited: cores, or blocks of a region victim
  assign awaited_now = (entry.kind == TRK_EVICT_REGION) ? PENDING_MAX'(entry.pending_blocks) :
      PENDING_MAX'(entry.pending_cores);

  always_ff @(posedge clk) begin
    if (taken) begin
      awaited <= (taken_entry.kind == TRK_EVICT_REGION) ?
          PENDING_MAX'(taken_entry.pending_blocks) : PENDING_MAX'(taken_entry.pending_cores);
    end else if (decrement) begin
      if (entry.kind == TRK_EVICT_REGION) awaited <= awaited & ~PENDING_MAX'(ack_msg.mask);
      else awaited <= awaited & ~(PENDING_MAX'(1) << ack_msg.src);
    end
  end

  // Track the allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_seen     <= 1'b0;
      fwd_data_sent <= 1'b0;
      compack_seen  <= 1'b0;
      follow_sent   <= '0;
    end else if (taken) begin
      zero_seen     <= 1'b0;
      fwd_data_sent <= 1'b0;
      compack_seen  <= 1'b0;
      follow_sent   <= '0;
    end else begin
      if (live && entry.count == '0) zero_seen <= 1'b1;
      if (acked && ack_msg.opcode == OP_FWDACK) fwd_data_sent <= ack_msg.data_sent;
      if (acked && ack_msg.opcode == OP_COMPACK) compack_seen <= 1'b1;
      if ((llc_sent || rsp_sent) && follow_sent != 2'd3) follow_sent <= follow_sent + 2'd1;
    end
  end

  // Keep last cycle's values
  always_ff @(posedge clk) begin
    running_last      <= rst_n;
    active_last       <= live;
    count_last        <= entry.count;
    decrement_last    <= decrement;
    owed_last         <= owed;
    compack_owed_last <= entry.expect_compack;
  end

  always_comb begin
    if (rst_n) begin
      // Never decrement a zero count
      if (decrement) assert (entry.count != '0);

      // Count down by exactly the accepted acknowledgements
      if (running_last && active_last && live)
        assert (entry.count == count_last - PENDING_W'(decrement_last));

      // Reach zero once and stay there until retirement
      if (live && zero_seen) assert (entry.count == '0);

      // Retire only at zero, after the follow-up if owed and the CompAck if expected
      if (running_last && active_last && !live) begin
        assert (count_last == '0);
        assert (follow_sent == 2'(owed_last));
        if (compack_owed_last) assert (compack_seen);
      end

      // Send the follow-up once, after the last acknowledgement, on its channel and with its fields
      if (llc_sent || rsp_sent) begin
        assert (live && entry.count == '0 && follow_sent == '0);
        assert (owed);
      end
      if (llc_sent) begin
        assert (entry.follow != FOLLOW_GRANTM);
        assert (llc_cmd.op == LLC_READSEND && llc_cmd.gen == gen[tracker_x]);
        assert (llc_cmd.addr == entry.addr && llc_cmd.core == entry.requester);
        assert (llc_cmd.txn == entry.txn && llc_cmd.grant == entry.grant);
      end
      if (rsp_sent) begin
        assert (entry.follow == FOLLOW_GRANTM);
        assert (rsp_msg.opcode == OP_GRANTM && rsp_msg.gen == gen[tracker_x]);
        assert (rsp_msg.addr == entry.addr);
        assert (rsp_msg.targets == (NUM_CORES'(1) << entry.requester));
        assert (rsp_msg.txn == entry.txn);
      end
    end
  end

  // Clear each target as the screening table says
  always_comb begin
    if (rst_n && live) assert (awaited_now == awaited);
  end

  // Lemmas for k-induction on the unit's own state: the free count, the count against the
  // pending targets, the CompAck and FwdAck flags, and where the tracker's follow-up stands
  always_comb begin
    if (rst_n) begin
      assert (free_count == TRK_CNT_W'($countones(~active)));
      if (live) begin
        assert (entry.count == bzd_fv_pending(entry));
        assert (compack_due[tracker_x] == (entry.expect_compack && !compack_seen));
        assert (data_sent[tracker_x] == fwd_data_sent);
        if (entry.count != '0) assert (follow_sent == '0 && !follow_pend[tracker_x]);
        if (!follow_pend[tracker_x] && !follow_busy[tracker_x] && entry.count == '0)
          assert (follow_sent == 2'(owed));
      end
      if (follow_pend[tracker_x] || follow_busy[tracker_x]) begin
        assert (live && entry.count == '0 && follow_sent == '0 && owed);
        assert (!(follow_pend[tracker_x] && follow_busy[tracker_x]));
      end
      if (llc_held) begin
        assert (live && !rsp_held);
        assert (entry.follow != FOLLOW_GRANTM);
        assert (llc_cmd.op == LLC_READSEND && llc_cmd.gen == gen[tracker_x]);
        assert (llc_cmd.addr == entry.addr && llc_cmd.core == entry.requester);
        assert (llc_cmd.txn == entry.txn && llc_cmd.grant == entry.grant);
      end
      if (rsp_held) begin
        assert (live && entry.follow == FOLLOW_GRANTM);
        assert (rsp_msg.opcode == OP_GRANTM && rsp_msg.gen == gen[tracker_x]);
        assert (rsp_msg.addr == entry.addr);
        assert (rsp_msg.targets == (NUM_CORES'(1) << entry.requester));
        assert (rsp_msg.txn == entry.txn);
      end
    end
  end

endmodule

bind bzd_tracker_fv bzd_tracker_fv_count u_count (.*);
