// Tracker checker

module bzd_tracker_chk
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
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
    input logic           [NUM_TRACKERS-1:0] data_sent,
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
    input bzd_ack_t         ack,
    input logic             ack_early,
    input logic             update_valid,
    input logic [TRK_W-1:0] update_tid,
    input logic             update_count,

    // Snoops sent on snoop out
    input logic                    sent_valid,
    input logic [       TRK_W-1:0] sent_tracker,
    input logic [       GEN_W-1:0] sent_gen,
    input logic [      CORE_W-1:0] sent_core,
    input logic [GROUP_BLOCKS-1:0] sent_mask,

    // Recovery hold
    input logic [NUM_TRACKERS-1:0] hold,

    // Follow-ups
    input logic         rsp_valid,
    input logic         rsp_ready,
    input bzd_msg_t     rsp_msg,
    input logic         llc_valid,
    input logic         llc_ready,
    input bzd_llc_cmd_t llc_cmd,

    // Retry queue
    input logic                         rq_valid,
    input logic                         rq_ready,
    input bzd_rq_state_e                rq_state  [RETRY_DEPTH],
    input bzd_wait_t                    rq_wait   [RETRY_DEPTH]
);

  logic                    block_clash;
  logic                    region_clash;
  logic [NUM_TRACKERS-1:0] older         [NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] blocked;
  logic [NUM_TRACKERS-1:0] zero_seen;
  logic [NUM_TRACKERS-1:0] alloc_hit;
  logic [   TRK_CNT_W-1:0] alloc_count;
  logic [GROUP_BLOCKS-1:0] reported      [NUM_TRACKERS];
  logic [   NUM_CORES-1:0] reported_cores[NUM_TRACKERS];
  logic                    region_wbdata;
  logic                    core_data;
  logic                    ack_live;
  logic                    ack_awaited;
  logic [NUM_TRACKERS-1:0] follow_fire;
  logic [ RETRY_DEPTH-1:0] rq_waiting;
  logic [ RETRY_DEPTH-1:0] rq_met;

  // Two locks share a block when they agree above the larger one's size
  function automatic logic locks_overlap(
      input logic [BADDR_W-1:0] first_addr, input logic first_region,
      input logic [RLOG_W-1:0] first_rlog, input logic [BADDR_W-1:0] second_addr,
      input logic second_region, input logic [RLOG_W-1:0] second_rlog);
    logic [RLOG_W-1:0] first_size;
    logic [RLOG_W-1:0] second_size;
    logic [RLOG_W-1:0] larger;
    first_size = first_region ? first_rlog : '0;
    second_size = second_region ? second_rlog : '0;
    larger = (first_size > second_size) ? first_size : second_size;
    return (first_addr >> larger) == (second_addr >> larger);
  endfunction

  // Order the current uses by age. A new use is younger than every active one, and slot 1
  // is younger than slot 0.
  for (genvar j = 0; j < NUM_TRACKERS; j++) begin : gen_age
    logic [NUM_TRACKERS-1:0] slot0_bit;
    assign slot0_bit = (alloc_valid[0] && alloc_valid[1] && alloc_tid[1] == TRK_W'(j)) ?
        (NUM_TRACKERS'(1) << alloc_tid[0]) : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) older[j] <= '0;
      else if (alloc_hit[j]) older[j] <= active | slot0_bit;
      else older[j] <= older[j] & ~alloc_hit;
    end
  end

  // Find two locks of one grain on one block, other than those that share blocks by design:
  // region victims of different owners, a recovery over older locks, and a region victim of
  // another owner beside a recovery. Find recoveries whose hold is clear while an older
  // tracker still locks one of their blocks.
  always_comb begin
    block_clash  = 1'b0;
    region_clash = 1'b0;
    blocked      = '0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      for (int j = i + 1; j < NUM_TRACKERS; j++) begin
        if (active[i] && active[j] && locks_overlap(
                trk[i].addr, trk[i].region_lock, trk[i].rlog, trk[j].addr, trk[j].region_lock,
                trk[j].rlog
            )) begin
          if (older[j][i]) blocked[j] = 1'b1;
          if (older[i][j]) blocked[i] = 1'b1;
          if ((trk[i].region_lock == trk[j].region_lock) &&
              !(trk[i].kind == TRK_EVICT_REGION && trk[j].kind == TRK_EVICT_REGION &&
                trk[i].requester != trk[j].requester) &&
              !(trk[j].kind == TRK_RECOVER && older[j][i]) &&
              !(trk[i].kind == TRK_RECOVER && older[i][j]) &&
              !(trk[i].kind == TRK_RECOVER && trk[j].kind == TRK_EVICT_REGION) &&
              !(trk[j].kind == TRK_RECOVER && trk[i].kind == TRK_EVICT_REGION)) begin
            if (trk[i].region_lock) region_clash = 1'b1;
            else block_clash = 1'b1;
          end
        end
      end
    end
  end

  a_block_locks_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !block_clash);
  a_region_locks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !region_clash);

  // A recovery is allocated alone, in slot 0
  a_recover_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[0] && alloc_data[0].kind == TRK_RECOVER |-> !alloc_valid[1]);
  a_recover_not_slot1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[1] |-> alloc_data[1].kind != TRK_RECOVER);

  // Hold a recovery while an older lock on its blocks is active, and release it in the cycle
  // after the last such lock retires
  for (genvar j = 0; j < NUM_TRACKERS; j++) begin : gen_hold
    logic blocked_last;
    logic alloc_last;

    always_ff @(posedge clk) begin
      blocked_last <= blocked[j];
      alloc_last   <= alloc_hit[j];
    end

    a_hold_blocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[j] && trk[j].kind == TRK_RECOVER && blocked[j] |-> hold[j]);
    a_hold_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[j] && trk[j].kind == TRK_RECOVER && hold[j] |-> alloc_last || blocked_last);
  end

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
    logic [   NUM_CORES-1:0] pending_cores_last;
    logic [   NUM_CORES-1:0] reported_cores_last;
    logic                    gated_last;
    logic                    follow_done;
    logic                    fwd_data_sent;
    logic                    owed;
    logic                    owed_last;
    logic                    compack_seen;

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
      pending_cores_last  <= trk[i].pending_cores;
      reported_cores_last <= reported_cores[i];
      gated_last          <= (trk[i].kind != TRK_EVICT_REGION);
      owed_last           <= owed;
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

    // Remember the snoops reported for this allocation, by block and by core
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reported[i] <= '0;
        reported_cores[i] <= '0;
      end else if (alloc_hit[i]) begin
        reported[i] <= '0;
        reported_cores[i] <= '0;
      end else if (sent_valid && sent_tracker == TRK_W'(i) && active[i] && gen[i] == sent_gen) begin
        reported[i] <= reported[i] | sent_mask;
        reported_cores[i][sent_core] <= 1'b1;
      end
    end

    // Remember the follow-up sent and the FwdAck's data_sent for this allocation
    assign follow_fire[i] = (llc_valid && llc_ready && llc_cmd.tracker == TRK_W'(i)) ||
        (rsp_valid && rsp_ready && rsp_msg.tracker == TRK_W'(i));
    assign owed = bzd_follow_due(bzd_follow_e'(trk[i].follow), fwd_data_sent);

    always_ff @(posedge clk) begin
      if (!rst_n || alloc_hit[i]) begin
        follow_done   <= 1'b0;
        fwd_data_sent <= 1'b0;
        compack_seen  <= 1'b0;
      end else begin
        if (follow_fire[i]) follow_done <= 1'b1;
        if (ack_accept && ack.opcode == OP_FWDACK && ack.tracker == TRK_W'(i))
          fwd_data_sent <= ack.data_sent;
        if (ack_accept && ack.opcode == OP_COMPACK && ack.tracker == TRK_W'(i))
          compack_seen <= 1'b1;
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

    // Release a core only after that core's snoop has left
    a_core_release_after_snoop :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_last && active[i] && gated_last |->
        (pending_cores_last & ~trk[i].pending_cores & ~reported_cores_last) == '0);

    a_follow_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        follow_pend[i] |-> active[i] && trk[i].count == '0 && trk[i].follow != FOLLOW_NONE);

    // Send an owed follow-up once per use, at zero, and before retirement
    a_follow_once :
    assert property (@(posedge clk) disable iff (!rst_n) follow_fire[i] |-> !follow_done);
    a_follow_at_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        follow_fire[i] |-> active[i] && trk[i].count == '0 && owed);
    a_follow_sent_at_retire :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_last && !active[i] |-> follow_done == owed_last);

    // Keep the flags and the follow-up in step with the messages of this use
    a_rlog_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[i] |-> trk[i].rlog <= RLOG_W'(MAX_RLOG));
    a_compack_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[i] |-> compack_due[i] == (trk[i].expect_compack && !compack_seen));
    a_data_sent_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[i] |-> data_sent[i] == fwd_data_sent);
    a_follow_not_before_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[i] && count != '0 |-> !follow_pend[i] && !follow_busy[i] && !follow_done);
    a_follow_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        follow_pend[i] || follow_busy[i] |->
        active[i] && count == '0 && !follow_done && owed && !(follow_pend[i] && follow_busy[i]));
    a_follow_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[i] && count == '0 && !follow_pend[i] && !follow_busy[i] |-> follow_done == owed);
  end

  // Take data only after the snoop that asked for it has left
  assign region_wbdata = ack_accept && (ack.opcode == OP_WBDATA) &&
      (trk[ack.tracker].kind == TRK_EVICT_REGION);
  assign core_data = ack_accept && ((ack.opcode == OP_FWDDATA) || ((ack.opcode == OP_WBDATA) &&
      (trk[ack.tracker].kind inside {TRK_EVICT_BLOCK, TRK_RECOVER})));

  a_region_wbdata_after_backinv :
  assert property (@(posedge clk) disable iff (!rst_n)
      region_wbdata |-> reported[ack.tracker][ack.addr[3:0]]);
  a_core_data_after_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_data |-> reported_cores[ack.tracker][ack.src]);

  // Decide from the screening table whether the addressed tracker awaits the message
  // verilator lint_off UNUSEDSIGNAL
  // The table reads only the fields that screening compares.
  function automatic logic awaited(input bzd_ack_t a, input bzd_trk_alloc_t entry,
                                   input logic due, input logic [GROUP_BLOCKS-1:0] blocks_sent,
                                   input logic [NUM_CORES-1:0] cores_sent);
    logic [GROUP_BLOCKS-1:0] own_block;
    logic [GROUP_BLOCKS-1:0] lock_blocks;
    logic [GROUP_BLOCKS-1:0] open_blocks;
    logic pending_core;
    logic snooped_core;
    logic from_owner;
    logic same_block;
    logic same_group;
    logic one_open_block;
    logic result;

    for (int b = 0; b < GROUP_BLOCKS; b++) begin
      own_block[b]   = (b == int'(entry.addr[3:0]));
      lock_blocks[b] = ((b >> entry.rlog) == (int'(entry.addr[3:0]) >> entry.rlog));
    end
    open_blocks = entry.pending_blocks & blocks_sent;
    pending_core = entry.pending_cores[a.src];
    snooped_core = pending_core && cores_sent[a.src];
    from_owner = (a.src == entry.requester);
    same_block = (a.addr == entry.addr);
    same_group = ((a.addr >> 4) == (entry.addr >> 4));
    one_open_block = ($countones(a.mask) == 1) && ((a.mask & ~open_blocks) == '0);

    result = 1'b0;
    case (a.opcode)
      OP_INVACK: begin
        case (entry.kind)
          TRK_REQ:
          result = (entry.follow != FOLLOW_FWD) && snooped_core && same_block && (a.mask == '0);
          TRK_EVICT_BLOCK: result = snooped_core && same_block && (a.mask == blocks_sent);
          TRK_RECOVER:
          result = snooped_core && same_block && (entry.region_lock ?
              (a.mask == entry.pending_blocks && a.mask != '0 && (a.mask & ~lock_blocks) == '0) :
              (a.mask == own_block));
          TRK_EVICT_REGION: result = from_owner && same_block && one_open_block;
          default: result = 1'b0;
        endcase
      end
      OP_FWDACK, OP_FWDDATA: begin
        result = (entry.kind == TRK_REQ) && (entry.follow == FOLLOW_FWD) && snooped_core &&
            same_block;
      end
      OP_WBDATA: begin
        case (entry.kind)
          TRK_EVICT_BLOCK: result = snooped_core && same_block;
          TRK_RECOVER:
          result = snooped_core && (entry.region_lock ?
              (same_group && entry.pending_blocks[a.addr[3:0]]) : same_block);
          TRK_EVICT_REGION: result = from_owner && same_group && open_blocks[a.addr[3:0]];
          default: result = 1'b0;
        endcase
      end
      OP_COMPACK: result = due && from_owner && same_block;
      default: result = 1'b0;
    endcase
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Accept a message exactly when its tracker is live and awaits it, and it was not taken
  // ahead of its snoop
  assign ack_live = active[ack.tracker] && (gen[ack.tracker] == ack.gen);
  assign ack_awaited = awaited(ack, trk[ack.tracker], compack_due[ack.tracker],
                               reported[ack.tracker], reported_cores[ack.tracker]);

  a_ack_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid && ack_ready |-> ack_accept == (ack_live && !ack_early && ack_awaited));

  // Leave a retry wait within a cycle of its condition being met
  always_comb begin
    for (int e = 0; e < RETRY_DEPTH; e++) begin
      rq_waiting[e] = (rq_state[e] == RQ_WAIT);
      case (rq_wait[e].kind)
        WAIT_TRACKER: rq_met[e] = !(active[rq_wait[e].tid] && gen[rq_wait[e].tid] == rq_wait[e].gen);
        WAIT_SET: begin
          rq_met[e] = 1'b1;
          for (int i = 0; i < NUM_TRACKERS; i++) begin
            if (active[i] && trk[i].set == rq_wait[e].set) rq_met[e] = 1'b0;
          end
        end
        WAIT_FREE: rq_met[e] = (free_count >= TRK_CNT_W'(2));
        default: rq_met[e] = 1'b1;
      endcase
    end
  end

  for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_wake
    a_wake_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_waiting[e] && rq_met[e] |=> !rq_waiting[e]);
  end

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

  // Follow-ups carry their tracker's fields on the channel of its follow-up kind
  a_llc_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_valid |-> llc_cmd.op == LLC_READSEND && trk[llc_cmd.tracker].follow != FOLLOW_GRANTM &&
      llc_cmd.addr == trk[llc_cmd.tracker].addr && llc_cmd.core == trk[llc_cmd.tracker].requester &&
      llc_cmd.txn == trk[llc_cmd.tracker].txn && llc_cmd.grant == trk[llc_cmd.tracker].grant);
  a_rsp_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp_msg.opcode == OP_GRANTM && trk[rsp_msg.tracker].follow == FOLLOW_GRANTM &&
      rsp_msg.addr == trk[rsp_msg.tracker].addr && rsp_msg.txn == trk[rsp_msg.tracker].txn &&
      rsp_msg.targets == (NUM_CORES'(1) << trk[rsp_msg.tracker].requester));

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
    .data_sent     (u_pool.data_sent),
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
    .ack           (ack_event),
    .ack_early     (ack_early),
    .update_valid  (update_valid),
    .update_tid    (update_tid),
    .update_count  (update_count),
    .sent_valid    (sent.valid),
    .sent_tracker  (sent.tid),
    .sent_gen      (sent.gen),
    .sent_core     (sent.core),
    .sent_mask     (sent.mask),
    .hold          (rcv.hold),
    .rsp_valid     (rsp_valid),
    .rsp_ready     (rsp_ready),
    .rsp_msg       (rsp_msg),
    .llc_valid     (llc_valid),
    .llc_ready     (llc_ready),
    .llc_cmd       (llc_cmd),
    .rq_valid      (rq_valid),
    .rq_ready      (rq_ready),
    .rq_state      (u_retry_queue.state),
    .rq_wait       (u_retry_queue.entry_wait)
);
