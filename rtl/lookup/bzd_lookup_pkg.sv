// Lookup pipeline types

package bzd_lookup_pkg;
  import bzd_pkg::*;

  localparam int unsigned IN_FLIGHT = PIPE_STAGES - 1;
  localparam int unsigned FLIGHT_CNT_W = 3;
  localparam int unsigned ALLOC_SLOTS = 2;
  localparam int unsigned CREDIT_W = 2;
  localparam int unsigned RESERVED_W = 4;

  // Key of one lookup, fixed at issue
  typedef struct packed {
    logic flush;
    logic retried;
    logic [CREDIT_W-1:0] credits;
    logic [RQ_W-1:0] rq_id;
    bzd_req_t req;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    logic [3:0] rbi;
  } bzd_lkp_key_t;

  // Compare results of one way against a key
  typedef struct packed {
    logic blk_hit;
    logic reg_match;
    logic reg_bit;
    logic reg_own;
  } bzd_lkp_cmp_t;

  typedef struct packed {
    logic hit;
    bzd_wait_t cond;
  } bzd_lkp_conflict_t;

  // Locks and parks of the decision in S5, seen by the younger lookups
  typedef struct packed {
    logic alloc_req;
    logic alloc_evict;
    logic park;
    bzd_wait_t park_cond;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    logic [TAG_W-1:0] victim_tag;
    logic victim_region;
    logic [TRK_W-1:0] req_tid;
    logic [GEN_W-1:0] req_gen;
    logic [TRK_W-1:0] evict_tid;
    logic [GEN_W-1:0] evict_gen;
  } bzd_lkp_bcast_t;

  // Set as read at S3, patched with the decision two ahead
  typedef struct packed {
    logic valid;
    bzd_lkp_key_t key;
    bzd_entry_t [NUM_WAYS-1:0] entry;
    logic [NUM_WAYS-1:0][CORE_W-1:0] owner;
    bzd_lkp_cmp_t [NUM_WAYS-1:0] cmp;
    logic [NUM_WAYS-1:0] ue;
    logic [NUM_WAYS-1:0] ue_key;
    logic [NUM_WAYS-1:0] covers;
    logic [NUM_WAYS-1:0] corr;
    logic [PLRU_W-1:0] plru;
    logic [NUM_WAYS-1:0] fold_ok;
    logic [NUM_WAYS-1:0][WAY_W-1:0] fold_way;
    logic [NUM_WAYS-1:0] way_lock;
    bzd_lkp_conflict_t conflict;
    logic ahead_same_set;
    logic ahead_same_block;
    logic ahead_same_region;
  } bzd_lkp_s4_t;

  // Decision record, with the changed ways as slots
  typedef struct packed {
    logic valid;
    logic decided;
    logic park;
    bzd_wait_t park_cond;
    bzd_lkp_key_t key;
    bzd_decision_t dec;
    logic [1:0] hit;
    logic [NUM_WAYS-1:0] hit_way;
    logic [NUM_WAYS-1:0] new_way;
    bzd_entry_t new_entry;
    logic [CORE_W-1:0] new_owner;
    logic [NUM_WAYS-1:0] mod_way;
    bzd_entry_t mod_entry;
    logic [CORE_W-1:0] mod_owner;
    logic [NUM_WAYS-1:0] ext_way;
    bzd_entry_t ext_entry;
    logic [NUM_WAYS-1:0] fold_target;
    logic [GROUP_BLOCKS-1:0] fold_bit;
    logic [NUM_WAYS-1:0] victim_way;
    logic evict;
    logic fold;
    logic recover;
    logic uncontained;
    logic [NUM_WAYS-1:0] clear_way;
    logic [NUM_WAYS-1:0] corr;
    logic [NUM_WAYS-1:0] lost;
    logic [NUM_WAYS-1:0] lock_ways;
    bzd_entry_t [NUM_WAYS-1:0] view;
    logic [PLRU_W-1:0] plru;
    logic touch;
    logic [WAY_W-1:0] touch_way;
  } bzd_lkp_s5_t;

  // Requests that allocate a request tracker at S5
  function automatic logic lkp_needs_tracker(input bzd_opcode_e opcode);
    return opcode inside {OP_GETS, OP_GETM, OP_UPGRADE};
  endfunction

  // S4 may take one more tracker when one stays free beyond the credits of the lookups in
  // flight and the most that S1 can take in the same cycle (two for a retry that waited for
  // free trackers). S1 adds the retirement of the cycle, which S4 leaves out to keep the
  // tracker unit out of the S4 loop.
  function automatic logic lkp_credit_spare(input logic [TRK_CNT_W-1:0] free_count,
                                            input logic [RESERVED_W-1:0] reserved,
                                            input logic head_pair);
    return free_count >= TRK_CNT_W'(reserved) + TRK_CNT_W'(head_pair) + TRK_CNT_W'(2);
  endfunction

  // Tag bits above the region block index
  function automatic logic [TAG_W-1:0] lkp_upper_mask(input logic [RLOG_W-1:0] rlog);
    return ~((TAG_W'(1) << rlog) - TAG_W'(1));
  endfunction

  // Address of the block of a block entry, or of the first block of a region entry
  function automatic logic [BADDR_W-1:0] lkp_entry_addr(
      input logic fmt, input logic [TAG_W-1:0] tag, input logic [SET_W-1:0] set,
      input logic [HOME_W-1:0] home_id, input logic [RLOG_W-1:0] rlog, input logic hash);
    logic [BADDR_W-1:0] addr;
    logic [3:0] offset_mask;
    addr = bzd_unmap(tag, set, home_id, rlog, hash);
    offset_mask = 4'((5'd1 << rlog) - 5'd1);
    if (fmt == FMT_REGION) addr[3:0] = addr[3:0] & ~offset_mask;
    return addr;
  endfunction

  function automatic logic [GROUP_BLOCKS-1:0] lkp_block_bit(input logic [3:0] rbi);
    return GROUP_BLOCKS'(1) << rbi;
  endfunction

  function automatic logic [NUM_CORES-1:0] lkp_core_bit(input logic [CORE_W-1:0] core);
    return NUM_CORES'(1) << core;
  endfunction

  function automatic logic [CORE_W-1:0] lkp_encode_core(input logic [NUM_CORES-1:0] vec);
    logic [CORE_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_CORES; i++) begin
      if (vec[i]) index = index | CORE_W'(i);
    end
    return index;
  endfunction

  function automatic logic [NUM_WAYS-1:0] lkp_way_bit(input logic [WAY_W-1:0] way);
    return NUM_WAYS'(1) << way;
  endfunction

  // Owner of a region entry, or the single holder of an EM block entry
  function automatic logic [CORE_W-1:0] lkp_owner(input bzd_entry_t entry);
    return (entry.key.fmt == FMT_REGION) ? bzd_owner(entry.body) :
        lkp_encode_core(bzd_sharers(entry.body));
  endfunction

  // Same definitions as the array's S3 compare
  function automatic bzd_lkp_cmp_t lkp_compare(
      input bzd_entry_t entry, input logic [TAG_W-1:0] tag, input logic [3:0] rbi,
      input logic [CORE_W-1:0] requester, input logic [RLOG_W-1:0] rlog);
    bzd_lkp_cmp_t cmp;
    logic upper_equal;
    logic [GROUP_BLOCKS-1:0] presence;
    upper_equal = ((entry.key.tag ^ tag) & lkp_upper_mask(rlog)) == '0;
    presence = bzd_presence(entry.body);
    cmp.blk_hit = entry.key.valid && entry.key.fmt == FMT_BLOCK && entry.key.tag == tag;
    cmp.reg_match = entry.key.valid && entry.key.fmt == FMT_REGION && upper_equal;
    cmp.reg_bit = cmp.reg_match && presence[rbi];
    cmp.reg_own = cmp.reg_match && bzd_owner(entry.body) == requester;
    return cmp;
  endfunction

  // Block or region of an entry that holds the block, read from the key alone so that it
  // also names an entry whose body is lost
  function automatic logic lkp_covers(input bzd_key_t key, input logic [TAG_W-1:0] tag,
                                      input logic [RLOG_W-1:0] rlog);
    if (key.fmt == FMT_REGION) return key.valid && ((key.tag ^ tag) & lkp_upper_mask(rlog)) == '0;
    return key.valid && key.tag == tag;
  endfunction

  // Compare against the broadcast of the decision in S5. Parks hold back only new
  // requests, since a retried lookup is older than any park its search did not see.
  function automatic bzd_lkp_conflict_t lkp_capture(
      input bzd_lkp_bcast_t bcast, input logic [SET_W-1:0] set, input logic [TAG_W-1:0] tag,
      input logic retried, input logic [RLOG_W-1:0] rlog);
    bzd_lkp_conflict_t found;
    logic same_set;
    logic block_equal;
    logic region_equal;
    logic victim_equal;
    same_set = bcast.set == set;
    block_equal = same_set && bcast.tag == tag;
    region_equal = same_set && ((bcast.tag ^ tag) & lkp_upper_mask(rlog)) == '0;
    if (bcast.victim_region) begin
      victim_equal = same_set && ((bcast.victim_tag ^ tag) & lkp_upper_mask(rlog)) == '0;
    end else begin
      victim_equal = same_set && bcast.victim_tag == tag;
    end

    found = '0;
    found.cond.set = set;
    if (bcast.alloc_req && block_equal) begin
      found.hit = 1'b1;
      found.cond.kind = WAIT_TRACKER;
      found.cond.tid = bcast.req_tid;
      found.cond.gen = bcast.req_gen;
    end else if (bcast.alloc_evict && victim_equal) begin
      found.hit = 1'b1;
      found.cond.kind = WAIT_TRACKER;
      found.cond.tid = bcast.evict_tid;
      found.cond.gen = bcast.evict_gen;
    end else if (bcast.park && region_equal && !retried) begin
      found.hit  = 1'b1;
      found.cond = bcast.park_cond;
    end
    return found;
  endfunction

endpackage
