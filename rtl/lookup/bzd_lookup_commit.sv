// S5 commit

module bzd_lookup_commit
  import bzd_pkg::*;
  import bzd_lookup_pkg::*;
(
    input logic [RLOG_W-1:0] rlog,
    input logic hash,
    input logic [HOME_W-1:0] home_id,
    // Stage records are passed whole and each stage reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input bzd_lkp_s5_t s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ALLOC_SLOTS-1:0][TRK_W-1:0] alloc_tid,
    input logic [ALLOC_SLOTS-1:0][GEN_W-1:0] alloc_gen,
    input bzd_trk_alloc_t evict_alloc,
    input logic evict_snp_valid,
    input bzd_msg_t evict_snp,
    output logic wr_valid,
    output logic [SET_W-1:0] wr_set,
    output logic [NUM_WAYS-1:0] wr_mask,
    output bzd_entry_t [NUM_WAYS-1:0] wr_entry,
    output logic plru_wr_valid,
    output logic [SET_W-1:0] plru_wr_set,
    output logic [PLRU_W-1:0] plru_wr_bits,
    output bzd_entry_t victim_entry,
    output logic victim_commit,
    output logic victim_recover,
    output logic [BADDR_W-1:0] victim_addr,
    output logic [GROUP_BLOCKS-1:0] recover_mask,
    output logic [ALLOC_SLOTS-1:0] alloc_valid,
    output bzd_trk_alloc_t [ALLOC_SLOTS-1:0] alloc_data,
    output logic park_valid,
    output bzd_req_t park_req,
    output bzd_wait_t park_wait,
    output logic park_rq_valid,
    output logic [RQ_W-1:0] park_rq_id,
    output logic done_valid,
    output logic [RQ_W-1:0] done_rq_id,
    output logic [SNP_SLOTS_PER_LOOKUP-1:0] snp_valid,
    output bzd_msg_t [SNP_SLOTS_PER_LOOKUP-1:0] snp_msg,
    output logic rsp_valid,
    output bzd_msg_t rsp_msg,
    output logic llc_valid,
    output bzd_llc_cmd_t llc_cmd,
    output logic drop_valid,
    output logic [BUF_W-1:0] drop_buf,
    output bzd_events_t events,
    output logic log_valid,
    output bzd_elog_t log,
    output bzd_trace_t trace,
    output bzd_lkp_bcast_t bcast,
    output logic [NUM_WAYS-1:0] bcast_locks
);

  logic [NUM_WAYS-1:0] sel_new;
  logic [NUM_WAYS-1:0] sel_mod;
  logic [NUM_WAYS-1:0] sel_ext;
  logic [NUM_WAYS-1:0] sel_fold;
  logic [NUM_WAYS-1:0] sel_clear;
  logic alloc_req;
  logic alloc_evict;
  logic alloc_recover;
  logic flush_step;
  logic [PENDING_W-1:0] pending_count;
  logic [NUM_CORES-1:0] requester_bit;
  logic victim_region;
  logic victim_owned;
  logic [GROUP_BLOCKS-1:0] victim_tracked;
  logic [TAG_W-1:0] upper_mask;
  logic [3:0] offset_mask;
  logic [GROUP_BLOCKS-1:0] tracked_presence;

  // Ways this decision writes
  assign sel_new  = s5.decided ? s5.new_way : '0;
  assign sel_mod  = s5.decided ? s5.mod_way : '0;
  assign sel_ext  = s5.decided ? s5.ext_way : '0;
  assign sel_fold = s5.decided ? s5.fold_target : '0;
  assign sel_clear = s5.valid ? s5.clear_way : '0;

  // Compose the write record, corrected ways included
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      wr_entry[way] = s5.view[way];
      if (sel_fold[way]) begin
        wr_entry[way].body = bzd_region_body(bzd_owner(s5.view[way].body),
                                             bzd_presence(s5.view[way].body) | s5.fold_bit);
      end
      if (sel_ext[way]) wr_entry[way] = s5.ext_entry;
      if (sel_mod[way]) wr_entry[way] = s5.mod_entry;
      if (sel_new[way]) wr_entry[way] = s5.new_entry;
      if (sel_clear[way]) wr_entry[way] = '0;
    end
  end

  assign wr_mask = s5.valid ? (sel_new | sel_mod | sel_ext | sel_fold | sel_clear | s5.corr) : '0;
  assign wr_valid = wr_mask != '0;
  assign wr_set = s5.key.set;

  assign plru_wr_valid = s5.decided && s5.touch;
  assign plru_wr_set = s5.key.set;
  assign plru_wr_bits = bzd_plru_touch(s5.plru, s5.touch_way);

  // Victim entry
  always_comb begin
    victim_entry = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (s5.victim_way[way]) victim_entry = victim_entry | s5.view[way];
    end
  end

  assign victim_region = victim_entry.key.fmt == FMT_REGION;
  assign victim_owned = victim_region || victim_entry.body.state == BST_EM;
  // Name a region victim by its first block
  assign victim_addr = lkp_entry_addr(
      victim_entry.key.fmt, victim_entry.key.tag, s5.key.set, home_id, rlog, hash
  );

  // A recovered region leaves out the blocks that another entry of the set tracks. Tracking is
  // exclusive, so the lost owner cannot hold them, and a BackInv would strip a recorded sharer.
  // Ways with a lost key or body of their own are not trusted and leave nothing out.
  assign upper_mask = lkp_upper_mask(rlog);
  assign offset_mask = 4'((5'd1 << rlog) - 5'd1);

  always_comb begin
    tracked_presence = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (!s5.victim_way[way] && !s5.lost[way] && s5.view[way].key.valid &&
          ((s5.view[way].key.tag ^ victim_entry.key.tag) & upper_mask) == '0) begin
        if (s5.view[way].key.fmt == FMT_REGION)
          tracked_presence = tracked_presence | bzd_presence(s5.view[way].body);
        else
          tracked_presence = tracked_presence | lkp_block_bit(s5.view[way].key.tag[3:0] & offset_mask);
      end
    end
  end

  assign victim_tracked = (s5.recover && victim_region) ? (tracked_presence << victim_addr[3:0]) : '0;
  assign recover_mask = victim_region ? bzd_region_mask(victim_addr, rlog) & ~victim_tracked
                                      : lkp_block_bit(victim_addr[3:0]);

  // Region victims and recoveries go to the pacer
  assign alloc_recover = s5.valid && s5.recover;
  assign victim_commit = (s5.decided && s5.evict && victim_region) || alloc_recover;
  assign victim_recover = alloc_recover;

  // Tracker allocations, request then eviction
  assign alloc_req = s5.decided && s5.dec.need_tracker;
  assign alloc_evict = s5.decided && s5.evict;
  assign flush_step = s5.key.flush;

  always_comb begin
    pending_count = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      pending_count = pending_count + PENDING_W'(s5.dec.snoop_targets[core]);
    end
  end

  always_comb begin
    alloc_valid = {alloc_evict, alloc_req};
    alloc_data = '0;
    alloc_data[0].kind = TRK_REQ;
    alloc_data[0].addr = s5.key.req.addr;
    alloc_data[0].rlog = rlog;
    alloc_data[0].set = s5.key.set;
    alloc_data[0].way_mask = s5.lock_ways;
    alloc_data[0].requester = s5.key.req.src;
    alloc_data[0].txn = s5.key.req.txn;
    alloc_data[0].grant = (s5.dec.follow != FOLLOW_NONE) ? s5.dec.follow_grant : s5.dec.grant;
    alloc_data[0].follow = s5.dec.follow;
    alloc_data[0].expect_compack = s5.dec.expect_compack;
    alloc_data[0].pending_cores = s5.dec.snoop_targets;
    alloc_data[0].count = pending_count;
    alloc_data[1] = evict_alloc;

    // A flush step and a recovery have no request tracker, so theirs takes the first slot
    if (flush_step || alloc_recover) begin
      alloc_valid = {1'b0, alloc_evict || alloc_recover};
      alloc_data[0] = evict_alloc;
      alloc_data[1] = '0;
    end
  end

  // Park, or release the retry entry of a retried lookup
  assign park_valid = s5.park;
  assign park_req = s5.key.req;
  assign park_wait = s5.park_cond;
  assign park_rq_valid = s5.park && s5.key.retried;
  assign park_rq_id = s5.key.rq_id;
  assign done_valid = s5.decided && s5.key.retried;
  assign done_rq_id = s5.key.rq_id;

  // Outbound messages
  assign requester_bit = lkp_core_bit(s5.key.req.src);

  always_comb begin
    snp_valid = '0;
    snp_msg = '0;
    snp_valid[0] = s5.decided && s5.dec.snoop_op != OP_NONE;
    snp_msg[0].opcode = s5.dec.snoop_op;
    snp_msg[0].targets = s5.dec.snoop_targets;
    snp_msg[0].tracker = alloc_tid[0];
    snp_msg[0].gen = alloc_gen[0];
    snp_msg[0].addr = s5.key.req.addr;
    if (s5.dec.snoop_op != OP_INV) begin
      snp_msg[0].requester = s5.key.req.src;
      snp_msg[0].txn = s5.key.req.txn;
    end
    snp_valid[1] = alloc_evict && evict_snp_valid;
    snp_msg[1]   = evict_snp;
  end

  always_comb begin
    rsp_valid = s5.decided && s5.dec.rsp_op != OP_NONE;
    rsp_msg = '0;
    rsp_msg.opcode = s5.dec.rsp_op;
    rsp_msg.targets = requester_bit;
    rsp_msg.txn = s5.key.req.txn;
    rsp_msg.addr = s5.key.req.addr;
    if (s5.dec.rsp_op == OP_GRANTM) begin
      rsp_msg.tracker = alloc_tid[0];
      rsp_msg.gen = alloc_gen[0];
      rsp_msg.grant = s5.dec.grant;
    end
  end

  always_comb begin
    llc_valid = s5.decided && s5.dec.llc_op != LLC_NONE;
    llc_cmd = '0;
    llc_cmd.op = s5.dec.llc_op;
    llc_cmd.addr = s5.key.req.addr;
    if (s5.dec.llc_op == LLC_READSEND) begin
      llc_cmd.core = s5.key.req.src;
      llc_cmd.txn = s5.key.req.txn;
      llc_cmd.grant = s5.dec.grant;
      llc_cmd.tracker = alloc_tid[0];
      llc_cmd.gen = alloc_gen[0];
    end else begin
      llc_cmd.buf_id = s5.key.req.buf_id;
    end
  end

  assign drop_valid = s5.decided && s5.dec.drop_data;
  assign drop_buf   = s5.key.req.buf_id;

  // Events and the stale log
  always_comb begin
    events = '0;
    events.lookup = 2'(s5.decided && !flush_step);
    events.region_hit = 2'(s5.decided && s5.dec.region_hit);
    events.demotion = 2'(s5.decided && s5.dec.demotion);
    events.merge = 2'(s5.decided && s5.fold);
    events.stale = 2'(s5.decided && s5.dec.stale);
  end

  assign log_valid = s5.decided && s5.dec.stale;

  always_comb begin
    log = '0;
    log.etype = s5.dec.stale_type;
    log.source = NODE_W'(s5.key.req.src);
    log.addr = s5.key.req.addr;
  end

  // Decision trace
  always_comb begin
    trace = '0;
    trace.valid = s5.valid;
    trace.parked = s5.park;
    trace.retried = s5.key.retried;
    trace.req = s5.key.req;
    trace.set = s5.key.set;
    trace.hit = s5.hit;
    trace.stale = s5.decided && s5.dec.stale;
    trace.demotion = s5.decided && s5.dec.demotion;
    trace.evict = s5.decided && s5.evict;
    trace.fold = s5.decided && s5.fold;
    trace.recover = alloc_recover;
    trace.uncontained = s5.valid && s5.uncontained;
    if (trace.evict || trace.fold) begin
      trace.victim_region = victim_region;
      trace.victim_addr = victim_addr;
      trace.victim_owner = victim_owned ? lkp_owner(victim_entry) : '0;
      trace.victim_mask = victim_region ? (bzd_presence(victim_entry.body) << victim_addr[3:0]) :
          '0;
    end
    if (trace.recover) begin
      trace.victim_region = victim_region;
      trace.victim_addr = victim_addr;
      trace.victim_mask = recover_mask;
    end
  end

  // Broadcast to the lookups in S2 and S3
  always_comb begin
    bcast_locks = '0;
    if (alloc_req) bcast_locks = bcast_locks | s5.lock_ways;
    if (alloc_evict) bcast_locks = bcast_locks | s5.victim_way;
  end

  always_comb begin
    bcast = '0;
    bcast.alloc_req = alloc_req;
    bcast.alloc_evict = alloc_evict || alloc_recover;
    bcast.park = s5.park;
    bcast.park_cond = s5.park_cond;
    bcast.set = s5.key.set;
    bcast.tag = s5.key.tag;
    bcast.victim_tag = victim_entry.key.tag;
    bcast.victim_region = victim_region;
    bcast.req_tid = alloc_tid[0];
    bcast.req_gen = alloc_gen[0];
    bcast.evict_tid = (flush_step || alloc_recover) ? alloc_tid[0] : alloc_tid[1];
    bcast.evict_gen = (flush_step || alloc_recover) ? alloc_gen[0] : alloc_gen[1];
  end

endmodule
