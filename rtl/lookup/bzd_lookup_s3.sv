// Lookup read and compare stages

module bzd_lookup_s3
  import bzd_pkg::*;
  import bzd_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RLOG_W-1:0] rlog,
    input logic [SET_W-1:0] issue_set,
    input logic s2_valid,
    input bzd_lkp_key_t s2_key,
    input bzd_lkp_bcast_t bcast,
    input logic [NUM_WAYS-1:0] bcast_locks,
    input logic [NUM_WAYS-1:0] commit_wr_mask,
    input bzd_entry_t [NUM_WAYS-1:0] commit_wr_entry,
    input logic commit_plru_valid,
    input logic [PLRU_W-1:0] commit_plru,
    input bzd_entry_t [NUM_WAYS-1:0] array_entry,
    input logic [NUM_WAYS-1:0][1:0] array_ecc,
    input bzd_lkp_cmp_t [NUM_WAYS-1:0] array_cmp,
    input logic [PLRU_W-1:0] array_plru,
    input logic lock_block,
    input bzd_wait_t lock_block_cond,
    input logic lock_region,
    input bzd_wait_t lock_region_cond,
    input logic older_retry,
    input bzd_wait_t older_retry_cond,
    input logic [NUM_WAYS-1:0] way_lock,
    input logic [NUM_WAYS-1:0] fold_ok,
    input logic [NUM_WAYS-1:0][WAY_W-1:0] fold_way,
    output logic s3_valid,
    output logic s3_retried,
    output logic [CREDIT_W-1:0] s3_credits,
    output bzd_entry_t [NUM_WAYS-1:0] s3_entry,
    output logic [NUM_WAYS-1:0] s3_ue,
    output bzd_lkp_s4_t s4
);

  bzd_lkp_key_t s3_key;
  bzd_lkp_conflict_t s2_capture;
  logic [NUM_WAYS-1:0] s2_locks;
  bzd_lkp_conflict_t s3_held;
  logic [NUM_WAYS-1:0] s3_held_locks;
  bzd_lkp_conflict_t s3_capture;
  logic [NUM_WAYS-1:0] s3_locks;
  bzd_lkp_conflict_t captured;
  bzd_lkp_conflict_t conflict;
  logic same_set_commit;
  logic [NUM_WAYS-1:0] patched;
  bzd_entry_t [NUM_WAYS-1:0] entry;
  logic [NUM_WAYS-1:0][CORE_W-1:0] owner;
  bzd_lkp_cmp_t [NUM_WAYS-1:0] cmp;
  logic [NUM_WAYS-1:0] ue;
  logic [NUM_WAYS-1:0] ue_key;
  logic [NUM_WAYS-1:0] covers;
  logic [NUM_WAYS-1:0] corr;
  logic s2_plru_seen;
  logic [PLRU_W-1:0] s2_plru;
  logic s3_plru_seen;
  logic [PLRU_W-1:0] s3_plru;
  logic [PLRU_W-1:0] plru;
  bzd_lkp_s4_t s4_next;

  // Capture locks and parks made while the lookup is in S2
  assign s2_capture = lkp_capture(bcast, s2_key.set, s2_key.tag, s2_key.retried, rlog);
  assign s2_locks   = (bcast.set == s2_key.set) ? bcast_locks : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_held  <= '0;
    end else begin
      s3_valid <= s2_valid;
      s3_held  <= s2_capture;
    end
  end

  always_ff @(posedge clk) begin
    s3_key <= s2_key;
    s3_held_locks <= s2_locks;
  end

  assign s3_retried = s3_key.retried;
  assign s3_credits = s3_key.credits;

  // Capture again in S3, keeping the first match
  assign s3_capture = lkp_capture(bcast, s3_key.set, s3_key.tag, s3_key.retried, rlog);
  assign s3_locks   = (bcast.set == s3_key.set) ? bcast_locks : '0;
  assign captured   = s3_held.hit ? s3_held : s3_capture;

  // Merge with the tracker search
  always_comb begin
    conflict = captured;
    if (lock_block) begin
      conflict.hit  = 1'b1;
      conflict.cond = lock_block_cond;
    end else if (lock_region) begin
      conflict.hit  = 1'b1;
      conflict.cond = lock_region_cond;
    end else if (older_retry) begin
      conflict.hit  = 1'b1;
      conflict.cond = older_retry_cond;
    end
  end

  // Patch with the decision now in S5, whose record is too late for the array
  assign same_set_commit = bcast.set == s3_key.set;
  assign patched = same_set_commit ? commit_wr_mask : '0;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (patched[way]) begin
        entry[way] = commit_wr_entry[way];
        cmp[way] = lkp_compare(commit_wr_entry[way], s3_key.tag, s3_key.rbi, s3_key.req.src, rlog);
        ue[way] = 1'b0;
        ue_key[way] = 1'b0;
        corr[way] = 1'b0;
      end else begin
        entry[way] = array_entry[way];
        ue[way] = array_ecc[way] == ECC_UE_BODY || array_ecc[way] == ECC_UE_KEY;
        ue_key[way] = array_ecc[way] == ECC_UE_KEY;
        corr[way] = array_ecc[way] == ECC_CORR;
        cmp[way] = ue[way] ? '0 : array_cmp[way];
      end
      owner[way] = lkp_owner(entry[way]);
    end
  end

  // Entries whose key names this block, for the recovery of a lost body
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      covers[way] = lkp_covers(array_entry[way].key, s3_key.tag, rlog);
    end
  end

  assign s3_entry = entry;
  assign s3_ue = ue;

  // Track pseudo-LRU writes made after the S1 read, which the array does not forward
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_plru_seen <= 1'b0;
      s3_plru_seen <= 1'b0;
    end else begin
      s2_plru_seen <= commit_plru_valid && bcast.set == issue_set;
      s3_plru_seen <= (commit_plru_valid && bcast.set == s2_key.set) || s2_plru_seen;
    end
  end

  always_ff @(posedge clk) begin
    s2_plru <= commit_plru;
    s3_plru <= (commit_plru_valid && bcast.set == s2_key.set) ? commit_plru : s2_plru;
  end

  always_comb begin
    if (commit_plru_valid && same_set_commit) plru = commit_plru;
    else if (s3_plru_seen) plru = s3_plru;
    else plru = array_plru;
  end

  // Build the S4 inputs
  always_comb begin
    s4_next = '0;
    s4_next.valid = s3_valid;
    s4_next.key = s3_key;
    s4_next.entry = entry;
    s4_next.owner = owner;
    s4_next.cmp = cmp;
    s4_next.ue = ue;
    s4_next.ue_key = ue_key;
    s4_next.covers = covers;
    s4_next.corr = corr;
    s4_next.plru = plru;
    s4_next.fold_ok = fold_ok;
    s4_next.fold_way = fold_way;
    s4_next.way_lock = way_lock | s3_held_locks | s3_locks;
    s4_next.conflict = conflict;
    s4_next.ahead_same_set = s4.valid && s4.key.set == s3_key.set;
    s4_next.ahead_same_block = s4_next.ahead_same_set && s4.key.tag == s3_key.tag;
    s4_next.ahead_same_region = s4_next.ahead_same_set
        && ((s4.key.tag ^ s3_key.tag) & lkp_upper_mask(rlog)) == '0;
  end

  // S4 register, with only the valid bit under reset
  always_ff @(posedge clk) begin
    s4 <= s4_next;
    if (!rst_n) s4.valid <= 1'b0;
  end

endmodule
