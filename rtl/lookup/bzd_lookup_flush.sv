// S4 flush step

module bzd_lookup_flush
  import bzd_pkg::*;
  import bzd_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Stage records are passed whole and each stage reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input bzd_lkp_s4_t s4,
    input bzd_lkp_s5_t s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input bzd_entry_t [NUM_WAYS-1:0] view,
    input logic [NUM_WAYS-1:0] ue,
    input logic [NUM_WAYS-1:0] ue_key,
    input logic [NUM_WAYS-1:0] corr,
    input logic [PLRU_W-1:0] plru,
    input logic [TRK_CNT_W-1:0] free_count,
    input logic [RESERVED_W-1:0] reserved,
    input logic head_pair,
    output bzd_lkp_s5_t flush_s5,
    output logic report_valid,
    output logic [SET_W-1:0] report_set,
    output logic [1:0] report_result
);

  logic ahead_decided;
  logic [NUM_WAYS-1:0] ahead_locks;
  logic [NUM_WAYS-1:0] valid_ways;
  logic [NUM_WAYS-1:0] candidates;
  logic [NUM_WAYS-1:0] victim_way;
  logic short;
  logic [NUM_WAYS-1:0] ue_body;
  logic [NUM_WAYS-1:0] body_first;
  logic [NUM_WAYS-1:0] key_first;
  logic recover_need;
  logic recovers;
  logic clears_key;
  logic evicts;
  logic [1:0] result;

  // Ways that the decision in S5 locks or evicts
  assign ahead_decided = s5.decided && s4.ahead_same_set;

  always_comb begin
    ahead_locks = '0;
    if (ahead_decided && s5.dec.need_tracker) ahead_locks = ahead_locks | s5.lock_ways;
    if (ahead_decided && s5.evict) ahead_locks = ahead_locks | s5.victim_way;
  end

  // Uncorrectable ways are never evicted
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      valid_ways[way] = view[way].key.valid && !ue[way];
    end
  end

  // Take the lowest valid way that is neither locked nor the victim ahead
  assign candidates = valid_ways & ~s4.way_lock & ~ahead_locks;
  assign victim_way = bzd_lowest_way(candidates);

  // Claim one tracker by the rule of an eviction's second tracker, so that the credits of the
  // lookups in flight stay covered
  assign short = !lkp_credit_spare(free_count, reserved, head_pair);

  // Recover the lowest lost body instead of evicting, then walk the set again
  assign ue_body = ue & ~ue_key;
  assign body_first = bzd_lowest_way(ue_body);
  assign recover_need = s4.valid && ue_body != '0;
  assign recovers = recover_need && !short;
  assign evicts = s4.valid && !recover_need && candidates != '0 && !short;

  // Invalidate the lowest lost key beside either. A lost key does not keep the set from being
  // reported empty, because a hard fault would bring it back on every visit.
  assign key_first = bzd_lowest_way(ue_key);
  assign clears_key = s4.valid && ue_key != '0 && !(recover_need && short);

  always_comb begin
    if (evicts) result = FLUSH_EVICTED;
    else if (valid_ways == '0 && !recover_need) result = FLUSH_EMPTY;
    else result = FLUSH_RETRY;
  end

  // Evict the way and write it invalid, with no message of its own
  always_comb begin
    flush_s5 = '0;
    flush_s5.valid = s4.valid;
    flush_s5.decided = evicts;
    flush_s5.key = s4.key;
    flush_s5.key.credits = CREDIT_W'(evicts || recovers);
    flush_s5.new_way = evicts ? victim_way : '0;
    flush_s5.victim_way = evicts ? victim_way : (recovers ? body_first : '0);
    flush_s5.evict = evicts;
    flush_s5.recover = recovers;
    flush_s5.uncontained = clears_key;
    flush_s5.clear_way = (recovers ? body_first : '0) | (clears_key ? key_first : '0);
    flush_s5.corr = clears_key ? '0 : corr;
    flush_s5.lost = ue;
    flush_s5.view = view;
    flush_s5.plru = plru;
  end

  // Report to the walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
    end else begin
      report_valid <= s4.valid && s4.key.flush;
    end
  end

  always_ff @(posedge clk) begin
    report_set <= s4.key.set;
    report_result <= result;
  end

endmodule
