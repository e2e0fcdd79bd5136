// Eviction checker

module bzd_evict_chk
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lazy,
    input logic [RLOG_W-1:0] rlog,
    input logic [PACE_W-1:0] interval,

    // S3 fold candidates
    input bzd_entry_t pre_entry[NUM_WAYS],
    input logic [NUM_WAYS-1:0] pre_ue,
    input logic [NUM_WAYS-1:0] pre_fold_ok,
    input logic [WAY_W-1:0] pre_fold_way[NUM_WAYS],

    // S4 way choice
    input logic ch_need,
    input logic [NUM_WAYS-1:0] ch_valid,
    input logic [NUM_WAYS-1:0] ch_locked,
    input logic [NUM_WAYS-1:0] ch_touched,
    input logic [NUM_WAYS-1:0] ch_fold_ok,
    input logic [WAY_W-1:0] ch_fold_way[NUM_WAYS],
    input logic [PLRU_W-1:0] ch_plru,
    input logic ch_found,
    input logic [WAY_W-1:0] ch_way,
    input logic ch_evict,
    input logic ch_fold,
    input logic [WAY_W-1:0] ch_fold_way_out,

    // S5 build
    // verilator lint_off UNUSEDSIGNAL
    // The victim's format selects the checks, and of the tracker and snoop records only the
    // fields that the eviction sets are checked.
    input bzd_entry_t bl_victim,
    input logic [SET_W-1:0] bl_set,
    input logic [TRK_W-1:0] bl_tid,
    input logic [GEN_W-1:0] bl_gen,
    input logic bl_commit,
    input logic bl_recover,
    input logic [BADDR_W-1:0] bl_addr,
    input logic [GROUP_BLOCKS-1:0] bl_recover_mask,
    input bzd_trk_alloc_t bl_alloc,
    input logic bl_snp_valid,
    input bzd_msg_t bl_snp,
    // verilator lint_on UNUSEDSIGNAL

    // Recovery hold
    input logic [NUM_TRACKERS-1:0] hold,

    // Paced BackInvs
    input logic pace_valid,
    input logic pace_ready,
    input bzd_msg_t pace_msg
);

  localparam int unsigned SINCE_W = PACE_W + 1;
  localparam int unsigned AGE_W = 10;
  localparam int unsigned RECOVER_DELAY = 512;

  logic [NUM_WAYS-1:0] eligible;
  logic [NUM_WAYS-1:0] below_way;
  logic [WAY_W-1:0] fold_target;
  logic plru_path_ok;
  logic [NUM_WAYS-1:0] candidate_ok;
  logic region_commit;
  logic block_commit;
  logic recover_commit;
  logic recover_alloc_ok;
  logic [GROUP_BLOCKS-1:0] recover_bound;
  logic pace_recover;
  int pending_block_count;
  int pending_core_count;
  logic [NUM_CORES-1:0] requester_bit;
  logic region_alloc_ok;
  logic block_alloc_ok;
  logic pace_transfer;
  logic [TRK_W-1:0] pace_tid;
  logic pace_mask_ok;
  logic [NUM_CORES-1:0] pace_owner_bit;
  logic pace_fields_ok;
  logic pace_waited;
  bzd_msg_t pace_msg_q;
  logic pace_kept;

  // Shadow of the pacer, per tracker
  logic [GROUP_BLOCKS-1:0] captured[NUM_TRACKERS];
  logic [GROUP_BLOCKS-1:0] sent[NUM_TRACKERS];
  logic [GEN_W-1:0] captured_gen[NUM_TRACKERS];
  logic [CORE_W-1:0] captured_owner[NUM_TRACKERS];
  logic [BADDR_W-1:0] captured_addr[NUM_TRACKERS];
  logic [SINCE_W-1:0] since[NUM_TRACKERS];
  logic [AGE_W-1:0] recover_age[NUM_TRACKERS];
  logic [SINCE_W-1:0] required[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] recovering;
  logic [NUM_TRACKERS-1:0] hold_last;
  logic [NUM_CORES-1:0] cores_sent[NUM_TRACKERS];
  logic [GROUP_BLOCKS-1:0] recover_masks[NUM_TRACKERS];

  function automatic logic [NUM_CORES-1:0] core_bit(input logic [CORE_W-1:0] core);
    return NUM_CORES'(1) << core;
  endfunction

  // A turn against a pseudo-LRU bit needs a preferred side without eligible ways
  function automatic logic plru_follows(input logic [PLRU_W-1:0] bits,
                                        input logic [NUM_WAYS-1:0] ok_ways,
                                        input logic [WAY_W-1:0] way);
    int unsigned node;
    int unsigned span;
    int unsigned base;
    int unsigned preferred;
    logic result;
    node   = 0;
    span   = NUM_WAYS;
    base   = 0;
    result = 1'b1;
    for (int level = WAY_W - 1; level >= 0; level--) begin
      span = span / 2;
      if (way[level] != bits[node]) begin
        preferred = bits[node] ? base + span : base;
        for (int unsigned w = 0; w < span; w++) begin
          if (ok_ways[preferred+w]) result = 1'b0;
        end
      end
      if (way[level]) base = base + span;
      node = 2 * node + 1 + int'(way[level]);
    end
    return result;
  endfunction

  // Fold candidates are region entries of the same owner and region. A way that failed its
  // check is left out, because S4 never folds it and its raw vector need not name one core.
  always_comb begin
    for (int v = 0; v < NUM_WAYS; v++) begin
      bzd_entry_t block;
      bzd_entry_t region;
      block = pre_entry[v];
      region = pre_entry[pre_fold_way[v]];
      candidate_ok[v] = lazy && (rlog != '0) && block.key.valid && (block.key.fmt == FMT_BLOCK) &&
          (block.body.state == BST_EM) && region.key.valid && (region.key.fmt == FMT_REGION) &&
          (core_bit(bzd_owner(region.body)) == bzd_sharers(block.body)) &&
          ((block.key.tag >> rlog) == (region.key.tag >> rlog));
    end
  end

  a_fold_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_fold_ok & ~pre_ue & ~candidate_ok) == '0);

  // One way is chosen, an invalid one before any victim
  assign eligible = ch_valid & ~ch_locked & ~ch_touched;
  assign below_way = (NUM_WAYS'(1) << ch_way) - 1'b1;
  assign fold_target = ch_fold_way[ch_way];
  assign plru_path_ok = plru_follows(ch_plru, eligible, ch_way);

  a_found_needed :
  assert property (@(posedge clk) disable iff (!rst_n) (ch_found || ch_evict) |-> ch_need);
  a_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_found && !ch_evict |-> !ch_valid[ch_way] && (ch_valid & below_way) == below_way);
  a_victim_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_evict |-> ch_found && ch_valid == '1 && eligible[ch_way] && plru_path_ok);
  a_none_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_need && !ch_found |-> ch_valid == '1 && eligible == '0);

  // Fold only into an unlocked, untouched target, and whenever that is possible
  a_fold_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_fold |-> ch_evict && ch_fold_ok[ch_way] && ch_fold_way_out == fold_target &&
      fold_target != ch_way && !ch_locked[fold_target] && !ch_touched[fold_target]);
  a_fold_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_evict && ch_fold_ok[ch_way] && !ch_locked[fold_target] && !ch_touched[fold_target]
      |-> ch_fold);

  // Eviction and recovery trackers
  assign region_commit = bl_commit && !bl_recover && bl_victim.key.valid &&
      (bl_victim.key.fmt == FMT_REGION);
  assign block_commit = bl_commit && !bl_recover && bl_victim.key.valid &&
      (bl_victim.key.fmt == FMT_BLOCK);
  assign recover_commit = bl_commit && bl_recover;

  assign pending_block_count = $countones(bl_alloc.pending_blocks);
  assign pending_core_count = $countones(bl_alloc.pending_cores);
  assign requester_bit = core_bit(bl_alloc.requester);

  assign region_alloc_ok = (bl_alloc.kind == TRK_EVICT_REGION) && bl_alloc.region_lock &&
      (pending_block_count != 0) && (int'(bl_alloc.count) == pending_block_count) &&
      (bl_alloc.pending_cores == requester_bit) && !bl_snp_valid;

  assign block_alloc_ok = (bl_alloc.kind == TRK_EVICT_BLOCK) && !bl_alloc.region_lock &&
      (pending_core_count != 0) && (int'(bl_alloc.count) == pending_core_count) && bl_snp_valid &&
      (bl_snp.targets == bl_alloc.pending_cores) && (bl_snp.tracker == bl_tid) &&
      (bl_snp.gen == bl_gen) && bl_snp.dir_inv;

  // A recovery locks the block, or the region from its first block under the applied size,
  // and awaits one InvAck from every core. A region's BackInvs leave out the blocks that other
  // entries of the set track, so its mask may be any nonempty part of the region. The lookup
  // checker rebuilds the exact mask.
  assign recover_bound = (bl_victim.key.fmt == FMT_REGION) ?
      bzd_region_mask(bl_addr, rlog) : (GROUP_BLOCKS'(1) << bl_addr[3:0]);
  assign recover_alloc_ok = bl_victim.key.valid && (bl_alloc.kind == TRK_RECOVER) &&
      (bl_alloc.addr == bl_addr) && (bl_alloc.region_lock == (bl_victim.key.fmt == FMT_REGION)) &&
      (bl_alloc.rlog == rlog) && (bl_alloc.set == bl_set) && (bl_alloc.way_mask == '0) &&
      (bl_alloc.requester == '0) && (bl_alloc.follow == FOLLOW_NONE) && !bl_alloc.expect_compack &&
      (bl_alloc.pending_cores == '1) && (bl_alloc.pending_blocks == bl_recover_mask) &&
      (bl_recover_mask != '0) && ((bl_recover_mask & ~recover_bound) == '0) &&
      ((bl_victim.key.fmt == FMT_REGION) || (bl_recover_mask == recover_bound)) &&
      (int'(bl_alloc.count) == NUM_CORES) && !bl_snp_valid &&
      ((bl_victim.key.fmt == FMT_BLOCK) || ((bl_addr[3:0] & 4'((5'd1 << rlog) - 5'd1)) == '0));

  a_recover_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) recover_commit |-> recover_alloc_ok);
  a_recover_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      bl_commit |-> !recovering[bl_tid] && (captured[bl_tid] & ~sent[bl_tid]) == '0);

  a_region_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) region_commit |-> region_alloc_ok);
  a_block_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) block_commit |-> block_alloc_ok);
  a_region_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      region_commit |-> (captured[bl_tid] & ~sent[bl_tid]) == '0);

  // Follow every region victim through the pacer
  assign pace_transfer = pace_valid && pace_ready;
  assign pace_tid = pace_msg.tracker;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        captured[t] <= '0;
        sent[t] <= '0;
        since[t] <= '1;
        required[t] <= '0;
      end
      pace_waited <= 1'b0;
      recovering <= '0;
      hold_last <= '0;
      for (int t = 0; t < NUM_TRACKERS; t++) cores_sent[t] <= '0;
    end else begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (since[t] != '1) since[t] <= since[t] + 1'b1;
      end
      if (pace_transfer && pace_recover) begin
        cores_sent[pace_tid] <= cores_sent[pace_tid] | pace_msg.targets;
        if ((cores_sent[pace_tid] | pace_msg.targets) == '1) recovering[pace_tid] <= 1'b0;
      end else if (pace_transfer) begin
        sent[pace_tid] <= sent[pace_tid] | pace_msg.mask;
        since[pace_tid] <= SINCE_W'(1);
        required[pace_tid] <= (interval == '0) ? SINCE_W'(1) : SINCE_W'(interval);
      end
      if (recover_commit) begin
        recovering[bl_tid] <= 1'b1;
        cores_sent[bl_tid] <= '0;
        captured[bl_tid] <= '0;
        sent[bl_tid] <= '0;
      end
      if (region_commit) begin
        captured[bl_tid] <= bl_alloc.pending_blocks;
        sent[bl_tid] <= '0;
        since[bl_tid] <= '1;
        required[bl_tid] <= '0;
      end
      pace_waited <= pace_valid && !pace_ready;
      hold_last <= hold;
    end
  end

  // Age of each recovery from its decision, saturating
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (recover_commit && bl_tid == TRK_W'(t)) recover_age[t] <= '0;
      else if (recover_age[t] != '1) recover_age[t] <= recover_age[t] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (region_commit || recover_commit) begin
      captured_gen[bl_tid]   <= bl_gen;
      captured_owner[bl_tid] <= bl_alloc.requester;
      captured_addr[bl_tid]  <= bl_alloc.addr;
    end
    if (recover_commit) recover_masks[bl_tid] <= bl_recover_mask;
    pace_msg_q <= pace_msg;
  end

  assign pace_kept = pace_valid && (pace_msg == pace_msg_q);
  assign pace_recover = recovering[pace_tid];
  assign pace_mask_ok = pace_recover ? (pace_msg.mask == recover_masks[pace_tid]) :
      $onehot(pace_msg.mask);
  assign pace_owner_bit = core_bit(captured_owner[pace_tid]);
  assign pace_fields_ok = (pace_msg.opcode == OP_BACKINV) && pace_msg.dir_inv && pace_mask_ok &&
      (pace_msg.gen == captured_gen[pace_tid]) && (pace_msg.addr == captured_addr[pace_tid]) &&
      (pace_recover ? $onehot(pace_msg.targets) : (pace_msg.targets == pace_owner_bit));

  a_pace_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pace_waited |-> pace_kept);
  a_pace_message :
  assert property (@(posedge clk) disable iff (!rst_n) pace_valid |-> pace_fields_ok);
  a_pace_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      pace_transfer && !pace_recover |-> (pace_msg.mask & ~captured[pace_tid]) == '0);
  a_pace_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pace_transfer && !pace_recover |-> (pace_msg.mask & sent[pace_tid]) == '0);
  a_pace_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      pace_transfer && !pace_recover |-> since[pace_tid] >= required[pace_tid]);

  // A recovery sends to each core once, and only while its hold is clear
  a_recover_core_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pace_transfer && pace_recover |-> (pace_msg.targets & cores_sent[pace_tid]) == '0);
  a_recover_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      pace_valid && pace_recover |-> recover_age[pace_tid] >= AGE_W'(RECOVER_DELAY - 1));
  a_recover_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pace_valid && pace_recover && !pace_waited |-> !hold_last[pace_tid]);

endmodule

bind bzd_evict bzd_evict_chk u_bzd_evict_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lazy(ctl.lazy),
    .rlog(ctl.rlog),
    .interval(ctl.pace),
    .pre_entry(vic.pre_entry),
    .pre_ue(vic.pre_ue),
    .pre_fold_ok(vic.pre_fold_ok),
    .pre_fold_way(vic.pre_fold_way),
    .ch_need(vic.ch_need),
    .ch_valid(vic.ch_valid),
    .ch_locked(vic.ch_locked),
    .ch_touched(vic.ch_touched),
    .ch_fold_ok(vic.ch_fold_ok),
    .ch_fold_way(vic.ch_fold_way),
    .ch_plru(vic.ch_plru),
    .ch_found(vic.ch_found),
    .ch_way(vic.ch_way),
    .ch_evict(vic.ch_evict),
    .ch_fold(vic.ch_fold),
    .ch_fold_way_out(vic.ch_fold_way_out),
    .bl_victim(vic.bl_victim),
    .bl_set(vic.bl_set),
    .bl_tid(vic.bl_tid),
    .bl_gen(vic.bl_gen),
    .bl_commit(vic.bl_commit),
    .bl_recover(vic.bl_recover),
    .bl_addr(vic.bl_addr),
    .bl_recover_mask(vic.bl_recover_mask),
    .bl_alloc(vic.bl_alloc),
    .bl_snp_valid(vic.bl_snp_valid),
    .bl_snp(vic.bl_snp),
    .hold(rcv.hold),
    .pace_valid(pace.valid),
    .pace_ready(pace.ready),
    .pace_msg(pace.msg)
);
