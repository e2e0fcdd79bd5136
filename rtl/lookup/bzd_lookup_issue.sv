// Lookup issue stage

module bzd_lookup_issue
  import bzd_pkg::*;
  import bzd_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RLOG_W-1:0] rlog,
    input logic hash,
    input logic init_busy,
    input logic req_valid,
    output logic req_ready,
    input bzd_req_t req,
    input logic rq_valid,
    output logic rq_ready,
    input logic [RQ_W-1:0] rq_id,
    input bzd_req_t rq_req,
    input logic [RQ_CNT_W-1:0] rq_free,
    input logic rq_hold_new,
    input logic rq_pair,
    input logic [TRK_CNT_W-1:0] free_count,
    input logic retiring,
    input logic [RESERVED_W-1:0] reserved,
    input logic [EGQ_CNT_W-1:0] snp_free,
    input logic [EGQ_CNT_W-1:0] rsp_free,
    input logic [EGQ_CNT_W-1:0] llc_free,
    input logic [NUM_BANKS-1:0][WB_CNT_W-1:0] wb_free,
    input logic [IN_FLIGHT-1:0] flight,
    input logic [IN_FLIGHT-1:0] flight_new,
    input logic flush_valid,
    input logic [SET_W-1:0] flush_set,
    output logic flush_take,
    output logic issue,
    output bzd_lkp_key_t issue_key,
    output logic s2_valid,
    output bzd_lkp_key_t s2_key
);

  logic [FLIGHT_CNT_W-1:0] busy;
  logic [FLIGHT_CNT_W-1:0] busy_new;
  logic [FLIGHT_CNT_W-1:0] slots;
  logic [NUM_BANKS-1:0] bank_room;
  logic room;
  logic hold;
  logic [CREDIT_W-1:0] retry_need;
  logic [CREDIT_W-1:0] new_need;
  logic credit_one;
  logic credit_two;
  logic retry_credit;
  logic new_credit;
  logic take_retry;
  logic take_new;
  logic take_flush;
  bzd_req_t chosen;
  // Ingress has checked the home field, and the upper field is part of the tag
  /* verilator lint_off UNUSEDSIGNAL */
  bzd_amap_t map;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count lookups in S2 to S5
  always_comb begin
    busy = '0;
    busy_new = '0;
    for (int stage = 0; stage < IN_FLIGHT; stage++) begin
      busy = busy + FLIGHT_CNT_W'(flight[stage]);
      busy_new = busy_new + FLIGHT_CNT_W'(flight_new[stage]);
    end
  end

  // Reserve queue and write slots for every lookup in flight plus this one
  assign slots = busy + 1'b1;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_room[bank] = wb_free[bank] >= WB_CNT_W'(slots);
    end
  end

  assign room = snp_free >= EGQ_CNT_W'(SNP_SLOTS_PER_LOOKUP) * EGQ_CNT_W'(slots)
      && rsp_free >= EGQ_CNT_W'(slots)
      && llc_free >= EGQ_CNT_W'(slots)
      && &bank_room;
  assign hold = init_busy || !room;

  // Credit one tracker per tracker the lookup may allocate, two for a retry that waited
  // for free trackers
  assign retry_need = rq_pair ? CREDIT_W'(2) : CREDIT_W'(lkp_needs_tracker(
      bzd_opcode_e'(rq_req.opcode)
  ));
  assign new_need = CREDIT_W'(lkp_needs_tracker(bzd_opcode_e'(req.opcode)));

  // Count free trackers beyond the credits in flight. The retirement of this cycle is added
  // last, since allocation comes four cycles after issue, when its id is free.
  assign credit_one = free_count > TRK_CNT_W'(reserved)
      || (retiring && free_count == TRK_CNT_W'(reserved));
  assign credit_two = free_count > TRK_CNT_W'(reserved) + TRK_CNT_W'(1)
      || (retiring && free_count == TRK_CNT_W'(reserved) + TRK_CNT_W'(1));

  assign retry_credit = (retry_need == '0) || (retry_need == CREDIT_W'(1) && credit_one) || credit_two;
  assign new_credit = (new_need == '0) || credit_one;

  // Pick the oldest ready retry entry, else a new request. A retry entry short of credits
  // holds S1, so the trackers that retire go to it ahead of new requests.
  assign take_retry = rq_valid && !hold && retry_credit;
  assign take_new = !rq_valid && !hold && !rq_hold_new && rq_free > RQ_CNT_W'(busy_new) && new_credit;
  assign rq_ready = take_retry;
  assign req_ready = take_new;

  // Flush steps come last and never park, so they need no retry entry
  assign take_flush = flush_valid && !rq_valid && !req_valid && !hold;
  assign flush_take = take_flush;

  assign issue = take_retry || (take_new && req_valid) || take_flush;

  // Map the address
  assign chosen = rq_valid ? rq_req : req;
  assign map = bzd_map(chosen.addr, rlog, hash);

  always_comb begin
    issue_key = '0;
    issue_key.retried = rq_valid;
    issue_key.credits = rq_valid ? retry_need : new_need;
    issue_key.rq_id = rq_id;
    issue_key.req = chosen;
    issue_key.set = map.set;
    issue_key.tag = map.tag;
    issue_key.rbi = map.rbi;
    if (take_flush) begin
      issue_key = '0;
      issue_key.flush = 1'b1;
      issue_key.set = flush_set;
    end
  end

  // S2 register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    s2_key <= issue_key;
  end

endmodule
