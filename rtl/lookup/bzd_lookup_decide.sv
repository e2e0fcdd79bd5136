// S4 decision, way choice and conflict check

module bzd_lookup_decide
  import bzd_pkg::*;
  import bzd_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RLOG_W-1:0] rlog,
    input logic lazy,
    // Stage records are passed whole and each stage reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input bzd_lkp_s4_t s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input bzd_entry_t [NUM_WAYS-1:0] view,
    input logic [NUM_WAYS-1:0] ue,
    input logic [NUM_WAYS-1:0] ue_key,
    input logic [NUM_WAYS-1:0] corr,
    input logic [PLRU_W-1:0] plru,
    input logic [NUM_WAYS-1:0] hit_way,
    input logic [NUM_WAYS-1:0] reg_own,
    input logic [NUM_WAYS-1:0] last_bit,
    input bzd_entry_t hit_entry,
    input bzd_entry_t own_entry,
    // Only the hit kind and owner of the classification are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input bzd_classify_t cls,
    /* verilator lint_on UNUSEDSIGNAL */
    input bzd_decision_t dec,
    output logic ch_need,
    output logic [NUM_WAYS-1:0] ch_valid,
    output logic [NUM_WAYS-1:0] ch_locked,
    output logic [NUM_WAYS-1:0] ch_touched,
    output logic [NUM_WAYS-1:0] ch_fold_ok,
    output logic [NUM_WAYS-1:0][WAY_W-1:0] ch_fold_way,
    output logic [PLRU_W-1:0] ch_plru,
    input logic ch_found,
    input logic [WAY_W-1:0] ch_way,
    input logic ch_evict,
    input logic ch_fold,
    input logic [WAY_W-1:0] ch_fold_way_out,
    input logic [TRK_CNT_W-1:0] free_count,
    input logic [RESERVED_W-1:0] reserved,
    input logic head_pair,
    input logic [ALLOC_SLOTS-1:0][TRK_W-1:0] alloc_tid,
    input logic [ALLOC_SLOTS-1:0][GEN_W-1:0] alloc_gen,
    input bzd_lkp_s5_t flush_s5,
    output bzd_lkp_s5_t s5
);

  logic [NUM_WAYS-1:0] pre_blk_hit;
  logic [NUM_WAYS-1:0] pre_reg_match;
  logic ahead_decided;
  logic hit_alloc_req;
  logic hit_alloc_evict;
  logic hit_park;
  logic hit_fold;
  logic hit_recover;
  logic [NUM_WAYS-1:0] ahead_locks;
  logic conflict;
  logic alloc_slot;
  bzd_wait_t conflict_cond;
  logic need_new;
  logic empties_hit;
  logic [NUM_WAYS-1:0] freed_way;
  logic [NUM_WAYS-1:0] valid_ways;
  logic [NUM_WAYS-1:0] invalid;
  logic [NUM_WAYS-1:0] first_invalid;
  logic [NUM_WAYS-1:0] locked;
  logic [NUM_WAYS-1:0] touched;
  logic [NUM_WAYS-1:0] cleared;
  logic [NUM_WAYS-1:0] replaced;
  logic [NUM_WAYS-1:0] fold_ok;
  logic use_victim;
  logic found_victim;
  logic [NUM_WAYS-1:0] victim_bit;
  logic [NUM_WAYS-1:0] new_way;
  logic [3:0] rbi_mask;
  logic [GROUP_BLOCKS-1:0] fold_bit;
  logic no_way;
  logic evicts;
  logic second_need;
  logic second_spare;
  logic short;
  logic [NUM_WAYS-1:0] ue_body;
  logic [NUM_WAYS-1:0] body_first;
  logic [NUM_WAYS-1:0] key_first;
  logic recover_need;
  logic recover_spare;
  logic recover_short;
  logic recovers;
  logic clears_key;
  logic in_recovery;
  logic park;
  bzd_wait_t park_cond;
  logic [NUM_CORES-1:0] requester_bit;
  logic [GROUP_BLOCKS-1:0] block_bit;
  bzd_entry_t private_entry;
  bzd_entry_t pair_entry;
  bzd_entry_t mod_entry;
  bzd_entry_t ext_entry;
  logic [NUM_CORES-1:0] sharers_left;
  logic [NUM_CORES-1:0] sharers_added;
  logic [GROUP_BLOCKS-1:0] blocks_left;
  logic keeps_block;
  logic [NUM_WAYS-1:0] mod_way;
  logic [NUM_WAYS-1:0] ext_way;
  logic [NUM_WAYS-1:0] touch_mask;
  bzd_lkp_s5_t s5_next;

  // Compare results before the bypass, which the broadcast checks use
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      pre_blk_hit[way]   = s4.cmp[way].blk_hit;
      pre_reg_match[way] = s4.cmp[way].reg_match;
    end
  end

  // Locks, parks and folds of the decision in S5
  assign ahead_decided = s5.decided && s4.ahead_same_set;
  assign hit_alloc_req = s5.decided && s5.dec.need_tracker && s4.ahead_same_block;
  assign hit_alloc_evict = ahead_decided && s5.evict
      && |(s5.victim_way & (pre_blk_hit | pre_reg_match));
  assign hit_park = s5.park && s4.ahead_same_region && !s4.key.retried;
  assign hit_fold = ahead_decided && s5.fold && |(s5.victim_way & pre_blk_hit);

  // The recovery lock covers the lost entry's block or region, which S3 matched on the key
  assign hit_recover = s5.valid && s5.recover && s4.ahead_same_set
      && |(s5.victim_way & s4.covers);

  always_comb begin
    ahead_locks = '0;
    if (ahead_decided && s5.dec.need_tracker) ahead_locks = ahead_locks | s5.lock_ways;
    if (ahead_decided && s5.evict) ahead_locks = ahead_locks | s5.victim_way;
  end

  assign conflict = s4.conflict.hit || hit_alloc_req || hit_alloc_evict || hit_recover || hit_park
      || hit_fold;

  // Pick the tracker of the decision in S5 that the request waits on. Only a WAIT_TRACKER wait
  // reads the tracker and generation, so the other waits carry the slot's values unread.
  assign alloc_slot = !hit_alloc_req && hit_alloc_evict;

  always_comb begin
    conflict_cond.kind = WAIT_NONE;
    conflict_cond.tid  = alloc_tid[alloc_slot];
    conflict_cond.gen  = alloc_gen[alloc_slot];
    conflict_cond.set  = s4.key.set;
    if (s4.conflict.hit) begin
      conflict_cond = s4.conflict.cond;
    end else if (hit_alloc_req || hit_alloc_evict || hit_recover) begin
      conflict_cond.kind = WAIT_TRACKER;
    end else if (hit_park) begin
      conflict_cond = s5.park_cond;
    end
  end

  // Prefer the hit entry this decision empties, then an invalid way
  assign need_new = dec.new_action == NACT_PRIVATE || dec.new_action == NACT_S_PAIR;
  assign empties_hit = cls.hit == HIT_REGION && dec.hit_action == HACT_CLEAR_BIT;
  assign freed_way = empties_hit ? (hit_way & last_bit) : '0;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      valid_ways[way] = view[way].key.valid;
    end
  end

  assign invalid = ~valid_ways & ~ue;
  assign first_invalid = bzd_lowest_way(invalid);

  // Victim choice inputs. Only the hit ways are touched, since the way choice and the
  // write record already see the patched entries of the decision in S5.
  assign locked = s4.way_lock | ahead_locks | ue;
  assign touched = hit_way;

  // Fold targets that the decision in S5 replaced with a new entry or emptied. A target that it
  // extended, folded into or cleared a bit of keeps its owner and region, so it still takes the
  // fold. S3 already judged the candidates on the entries of the decision before that one.
  assign cleared = (s5.valid && s4.ahead_same_set) ? s5.clear_way : '0;
  assign replaced = (ahead_decided ? (s5.new_way | (s5.mod_entry.key.valid ? '0 : s5.mod_way)) : '0)
      | cleared;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      fold_ok[way] = lazy && s4.fold_ok[way] && !ue[way] && !replaced[s4.fold_way[way]];
    end
  end

  assign use_victim = need_new && freed_way == '0 && invalid == '0;
  assign ch_need = s4.valid && use_victim;
  assign ch_valid = valid_ways | ue;
  assign ch_locked = locked;
  assign ch_touched = touched;
  assign ch_fold_ok = fold_ok;
  assign ch_fold_way = s4.fold_way;
  assign ch_plru = plru;

  assign victim_bit = lkp_way_bit(ch_way);
  assign found_victim = use_victim && ch_found;

  always_comb begin
    if (!need_new) begin
      new_way = '0;
    end else if (freed_way != '0) begin
      new_way = freed_way;
    end else if (invalid != '0) begin
      new_way = first_invalid;
    end else if (ch_found) begin
      new_way = victim_bit;
    end else begin
      new_way = '0;
    end
  end

  // Presence bit that a fold sets in its target
  assign rbi_mask = 4'((5'd1 << rlog) - 5'd1);

  always_comb begin
    fold_bit = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (victim_bit[way])
        fold_bit = fold_bit | lkp_block_bit(s4.entry[way].key.tag[3:0] & rbi_mask);
    end
  end

  // Take a credit for the eviction tracker unless S1 already gave two. The request tracker
  // was credited at S1.
  assign no_way = use_victim && !ch_found;
  assign evicts = found_victim && ch_evict && !ch_fold;
  assign second_need = evicts && s4.key.credits < CREDIT_W'(2);
  assign second_spare = lkp_credit_spare(free_count, reserved, head_pair);
  assign short = second_need && !second_spare;

  // Recover the lowest lost body and decide nothing else. The recovery tracker is handed over
  // from the lookup's credits or claimed like an eviction's second tracker.
  assign ue_body = ue & ~ue_key;
  assign body_first = bzd_lowest_way(ue_body);
  assign recover_need = s4.valid && ue_body != '0;
  assign recover_spare = s4.key.credits != '0 || second_spare;
  assign recover_short = recover_need && !recover_spare;
  assign recovers = recover_need && recover_spare;
  assign in_recovery = recovers && (body_first & s4.covers) != '0;

  // Invalidate the lowest lost key beside the recovery or the decision. A hard fault in both
  // key copies comes back after every write, so the request is decided with the way locked
  // instead of parked, and the corrected write-back is dropped to keep the record in four lanes.
  assign key_first = bzd_lowest_way(ue_key);
  assign clears_key = s4.valid && ue_key != '0 && !recover_short;

  assign park = s4.valid && (conflict || no_way || short || recover_need);

  always_comb begin
    park_cond.kind = WAIT_FREE;
    park_cond.tid  = alloc_tid[0];
    park_cond.gen  = alloc_gen[0];
    park_cond.set  = s4.key.set;
    if (conflict) begin
      park_cond = conflict_cond;
    end else if (in_recovery) begin
      park_cond.kind = WAIT_TRACKER;
    end else if (recover_need) begin
      park_cond.kind = WAIT_NONE;
    end else if (no_way) begin
      park_cond.kind = WAIT_SET;
    end

    // Short of a recovery tracker, wait for free trackers even beside a lock, so that the
    // retry brings two credits
    if (recover_short) park_cond.kind = WAIT_FREE;
  end

  // New entries
  assign requester_bit = lkp_core_bit(s4.key.req.src);
  assign block_bit = lkp_block_bit(s4.key.rbi);

  always_comb begin
    private_entry = '0;
    private_entry.key.valid = 1'b1;
    if (rlog == '0) begin
      private_entry.key.fmt = FMT_BLOCK;
      private_entry.key.tag = s4.key.tag;
      private_entry.body.state = BST_EM;
      private_entry.body.vec = bzd_sharer_vec(requester_bit);
    end else begin
      private_entry.key.fmt = FMT_REGION;
      private_entry.key.tag = s4.key.tag & lkp_upper_mask(rlog);
      private_entry.body = bzd_region_body(s4.key.req.src, block_bit);
    end
  end

  always_comb begin
    pair_entry = '0;
    pair_entry.key.valid = 1'b1;
    pair_entry.key.fmt = FMT_BLOCK;
    pair_entry.key.tag = s4.key.tag;
    pair_entry.body.state = BST_S;
    pair_entry.body.vec = bzd_sharer_vec(lkp_core_bit(cls.hit_owner) | requester_bit);
  end

  // Update of the hit entry
  assign sharers_left  = bzd_sharers(hit_entry.body) & ~requester_bit;
  assign sharers_added = bzd_sharers(hit_entry.body) | requester_bit;
  assign blocks_left   = bzd_presence(hit_entry.body) & ~block_bit;

  always_comb begin
    mod_entry = hit_entry;
    case (dec.hit_action)
      HACT_ADD_SHARER: mod_entry.body.vec = bzd_sharer_vec(sharers_added);
      HACT_REMOVE_SHARER: begin
        mod_entry.body.vec = bzd_sharer_vec(sharers_left);
        if (sharers_left == '0) mod_entry = '0;
      end
      HACT_TO_EM: begin
        mod_entry.body.state = BST_EM;
        mod_entry.body.vec   = bzd_sharer_vec(requester_bit);
      end
      HACT_TO_S_PAIR: begin
        mod_entry.body.state = BST_S;
        mod_entry.body.vec   = bzd_sharer_vec(sharers_added);
      end
      HACT_INVALIDATE: mod_entry = '0;
      HACT_CLEAR_BIT: begin
        mod_entry.body = bzd_region_body(bzd_owner(hit_entry.body), blocks_left);
        if (blocks_left == '0) mod_entry = '0;
      end
      HACT_REPLACE_PRIVATE: mod_entry = private_entry;
      default: mod_entry = hit_entry;
    endcase
  end

  assign mod_way = (dec.hit_action != HACT_KEEP) ? hit_way : '0;
  assign keeps_block = !(dec.hit_action inside {HACT_INVALIDATE, HACT_CLEAR_BIT,
                                                HACT_REMOVE_SHARER});

  // Same-owner extension
  assign ext_way = (dec.new_action == NACT_EXTEND) ? reg_own : '0;

  always_comb begin
    ext_entry = own_entry;
    ext_entry.body =
        bzd_region_body(bzd_owner(own_entry.body), bzd_presence(own_entry.body) | block_bit);
  end

  // Pseudo-LRU touch of the new, extended or hit way
  always_comb begin
    if (need_new) touch_mask = new_way;
    else if (dec.new_action == NACT_EXTEND) touch_mask = ext_way;
    else touch_mask = hit_way;
  end

  // Build the S5 record
  always_comb begin
    s5_next = '0;
    s5_next.valid = s4.valid;
    s5_next.decided = s4.valid && !park;
    s5_next.park = park;
    s5_next.park_cond = park_cond;
    s5_next.key = s4.key;
    s5_next.key.credits = s4.key.credits
        + CREDIT_W'((second_need && !park) || (recovers && s4.key.credits == '0));
    s5_next.dec = dec;
    s5_next.hit = cls.hit;
    s5_next.hit_way = hit_way;
    s5_next.new_way = new_way;
    s5_next.new_entry = (dec.new_action == NACT_S_PAIR) ? pair_entry : private_entry;
    s5_next.new_owner = s4.key.req.src;
    s5_next.mod_way = mod_way;
    s5_next.mod_entry = mod_entry;
    s5_next.mod_owner = cls.hit_owner;
    if (dec.hit_action inside {HACT_TO_EM, HACT_REPLACE_PRIVATE})
      s5_next.mod_owner = s4.key.req.src;
    s5_next.ext_way = ext_way;
    s5_next.ext_entry = ext_entry;
    s5_next.fold_target = (found_victim && ch_fold) ? lkp_way_bit(ch_fold_way_out) : '0;
    s5_next.fold_bit = fold_bit;
    s5_next.victim_way = found_victim ? victim_bit : '0;
    s5_next.evict = evicts;
    s5_next.fold = found_victim && ch_fold;
    s5_next.recover = recovers;
    s5_next.uncontained = clears_key;
    s5_next.clear_way = (recovers ? body_first : '0) | (clears_key ? key_first : '0);
    if (recovers) s5_next.victim_way = body_first;
    s5_next.corr = clears_key ? '0 : corr;
    s5_next.lost = ue;
    s5_next.lock_ways = new_way | ext_way | (keeps_block ? hit_way : '0);
    s5_next.view = view;
    s5_next.plru = plru;
    s5_next.touch = touch_mask != '0;
    s5_next.touch_way = bzd_way_index(touch_mask);
  end

  // S5 register, with only the control bits under reset. A flush step has its own record.
  always_ff @(posedge clk) begin
    s5 <= s4.key.flush ? flush_s5 : s5_next;
    if (!rst_n) begin
      s5.valid       <= 1'b0;
      s5.decided     <= 1'b0;
      s5.park        <= 1'b0;
      s5.recover     <= 1'b0;
      s5.uncontained <= 1'b0;
    end
  end

endmodule
