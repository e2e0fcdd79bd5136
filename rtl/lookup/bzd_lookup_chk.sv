// Lookup pipeline checker

module bzd_lookup_chk
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_busy,
    input logic req_valid,
    input logic req_ready,
    input bzd_req_t req,
    input logic rq_valid,
    input logic rq_ready,
    input bzd_req_t rq_req,
    input logic [RQ_CNT_W-1:0] rq_free,
    input logic rq_hold_new,
    input logic rq_pair,
    input logic retiring,
    input logic [3:0] reserved,
    input logic [1:0] issue_credits,
    input logic s5_valid,
    input logic [1:0] s5_credits,
    input logic [EGQ_CNT_W-1:0] snp_free,
    input logic [EGQ_CNT_W-1:0] rsp_free,
    input logic [EGQ_CNT_W-1:0] llc_free,
    input logic [NUM_BANKS-1:0][WB_CNT_W-1:0] wb_free,
    input logic issue,
    input logic issue_retried,
    input logic issue_flush,
    input logic s3_valid,
    input logic array_s3_valid,
    input logic s4_valid,
    input logic [NUM_WAYS-1:0] blk_hit,
    input logic [NUM_WAYS-1:0] reg_bit,
    input logic [NUM_WAYS-1:0] reg_own,
    // The checker reads only some fields of these records
    /* verilator lint_off UNUSEDSIGNAL */
    input bzd_decision_t dec,
    input bzd_trace_t trace,
    input bzd_trk_alloc_t alloc_request,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] alloc_valid,
    input logic [TRK_CNT_W-1:0] free_count,
    input logic park_valid,
    input logic park_rq_valid,
    input logic done_valid,
    input logic [SNP_SLOTS_PER_LOOKUP-1:0] snp_valid,
    input logic rsp_valid,
    input logic llc_valid,
    input logic drop_valid,
    input logic wr_valid,
    input logic [SET_W-1:0] wr_set,
    input logic [RLOG_W-1:0] rlog,
    input logic hash,
    input logic [HOME_W-1:0] home_id,
    input bzd_entry_t [NUM_WAYS-1:0] s5_view,
    input logic [NUM_WAYS-1:0] s5_lost,
    input logic [NUM_WAYS-1:0] s5_victim_way,
    input logic plru_wr_valid,
    input bzd_events_t events,
    input logic log_valid,
    input logic victim_commit,
    input logic victim_recover
);

  localparam int unsigned IN_FLIGHT = PIPE_STAGES - 1;

  // Shadow of the lookups in S2 to S5, kept from the issue handshakes alone
  logic [IN_FLIGHT-1:0] flight;
  logic [IN_FLIGHT-1:0] flight_new;
  bzd_req_t issued_req[IN_FLIGHT];
  logic [IN_FLIGHT-1:0] issued_retried;
  logic [IN_FLIGHT-1:0] issued_flush;
  logic flush_step;
  bzd_req_t chosen;
  int busy;
  int busy_new;
  logic victim_fmt;
  logic [TAG_W-1:0] victim_tag;
  logic [BADDR_W-1:0] victim_expect;

  assign chosen = issue_flush ? '0 : (rq_valid && rq_ready) ? rq_req : req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= '0;
      flight_new <= '0;
    end else begin
      flight <= {flight[IN_FLIGHT-2:0], issue};
      flight_new <= {flight_new[IN_FLIGHT-2:0], issue && !issue_retried};
    end
  end

  always_ff @(posedge clk) begin
    issued_req[0]  <= chosen;
    issued_retried <= {issued_retried[IN_FLIGHT-2:0], issue_retried};
    issued_flush <= {issued_flush[IN_FLIGHT-2:0], issue_flush};
    for (int stage = 1; stage < IN_FLIGHT; stage++) begin
      issued_req[stage] <= issued_req[stage-1];
    end
  end

  // Rebuild the victim's address from its way, a region by its first block
  always_comb begin
    victim_fmt = FMT_BLOCK;
    victim_tag = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (s5_victim_way[way]) begin
        victim_fmt = s5_view[way].key.fmt;
        victim_tag = s5_view[way].key.tag;
      end
    end
  end

  assign victim_expect = bzd_lookup_pkg::lkp_entry_addr(victim_fmt, victim_tag, trace.set, home_id, rlog, hash);

  assign busy = $countones(flight);
  assign busy_new = $countones(flight_new);
  assign flush_step = trace.valid && issued_flush[IN_FLIGHT-1];

  // Issue handshakes
  a_issue_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue == ((req_valid && req_ready) || (rq_valid && rq_ready) || issue_flush));
  a_flush_last :
  assert property (@(posedge clk) disable iff (!rst_n) issue_flush |-> issue && !rq_valid && !req_valid);
  a_retry_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ready |-> rq_valid);
  a_retry_before_new :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid && req_ready) |-> !rq_valid);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_valid && !req_ready) |=> req_valid && $stable(
      req
  ));

  // No lookup issued while held
  a_no_issue_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !init_busy);
  a_issue_snoop_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> int'(snp_free) >= SNP_SLOTS_PER_LOOKUP * (busy + 1));
  a_issue_response_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> int'(rsp_free) >= busy + 1);
  a_issue_llc_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> int'(llc_free) >= busy + 1);
  a_issue_retry_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue && !issue_retried && !issue_flush) |-> int'(rq_free) >= busy_new + 1 && !rq_hold_new);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    a_issue_write_room :
    assert property (@(posedge clk) disable iff (!rst_n) issue |-> int'(wb_free[bank]) >= busy + 1);
  end

  // Tracker credits. A lookup issues only with one credit per tracker it may allocate, two
  // for a retry that waited for free trackers, and never allocates beyond its credits.
  int issue_need;

  always_comb begin
    if (rq_valid && rq_ready && rq_pair) begin
      issue_need = 2;
    end else begin
      issue_need = int'(chosen.opcode inside {OP_GETS, OP_GETM, OP_UPGRADE});
    end
  end

  a_credit_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> int'(issue_credits) == issue_need
      && issue_need <= int'(free_count) + int'(retiring) - int'(reserved));
  a_credit_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reserved) <= int'(free_count));
  a_credit_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(alloc_valid[0]) + int'(alloc_valid[1]) <= (s5_valid ? int'(s5_credits) : 0));

  // Stage alignment with the array
  a_array_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> array_s3_valid);
  a_s3_follows_issue :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid == flight[1]);

  // Directory invariants of the set as seen at S4
  a_one_entry_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> $onehot0(blk_hit | reg_bit));
  a_region_bit_not_in_block_entry :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> !(|blk_hit && |reg_bit));
  a_one_region_entry_per_owner :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> $onehot0(reg_own));
  a_table_count :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> int'(dec.count) == $countones(
      dec.snoop_targets
  ));

  // Trace consistency
  a_trace_timing :
  assert property (@(posedge clk) disable iff (!rst_n) trace.valid == flight[IN_FLIGHT-1]);
  a_trace_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace.valid |-> trace.req == issued_req[IN_FLIGHT-1]
      && trace.retried == issued_retried[IN_FLIGHT-1]);
  a_trace_park :
  assert property (@(posedge clk) disable iff (!rst_n) park_valid == (trace.valid && trace.parked));
  a_trace_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.lookup == 2'(trace.valid && !trace.parked && !flush_step));
  a_trace_evict :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_step ? alloc_valid[0] : alloc_valid[1]) == (trace.evict || (flush_step && trace.recover)));
  a_trace_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace.fold |-> !trace.evict && trace.valid && !trace.parked);
  a_trace_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid == trace.stale && events.stale == 2'(trace.stale));
  a_trace_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trace.evict || trace.fold || trace.recover) |-> trace.victim_addr == victim_expect);
  a_trace_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.region_hit == 2'(trace.valid && !trace.parked && trace.hit == HIT_REGION)
      && events.demotion == 2'(trace.demotion) && events.merge == 2'(trace.fold)
      && events.dir_inv == '0 && events.rejected == '0 && events.corrected == '0
      && events.uncorrectable == '0);
  a_trace_no_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trace.evict || trace.fold || trace.recover) |-> !trace.victim_region && trace.victim_addr == '0
      && trace.victim_owner == '0 && trace.victim_mask == '0);
  a_trace_region_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace.victim_mask != '0 |-> (trace.victim_region && trace.evict) || trace.recover);
  a_trace_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trace.valid && wr_valid) |-> trace.set == wr_set);
  a_parked_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!trace.valid || trace.parked) |-> alloc_valid == {1'b0, trace.recover} && snp_valid == '0 && !rsp_valid
      && !llc_valid && !drop_valid && !done_valid && !plru_wr_valid);
  a_retry_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid == (trace.valid && !trace.parked && trace.retried)
      && park_rq_valid == (trace.parked && trace.retried));

  // Tracker allocation
  a_evict_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[1] |-> alloc_valid[0]);
  a_alloc_within_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(alloc_valid[0]) + int'(alloc_valid[1]) <= int'(free_count));
  a_alloc_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[0] && !flush_step && !trace.recover |-> alloc_request.kind == TRK_REQ && !alloc_request.region_lock
      && alloc_request.addr == trace.req.addr && alloc_request.requester == trace.req.src
      && alloc_request.txn == trace.req.txn && alloc_request.set == trace.set);
  a_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[0] && !flush_step && !trace.recover |-> int'(alloc_request.count) == $countones(
      alloc_request.pending_cores
  ));

  // A flush step evicts with one eviction tracker and sends nothing of its own
  a_flush_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_step |-> !trace.parked && !trace.fold && !alloc_valid[1] && !rsp_valid && !llc_valid
      && !drop_valid && !plru_wr_valid && !snp_valid[0]);
  a_flush_evict_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_step && alloc_valid[0] && !trace.recover
      |-> alloc_request.kind inside {TRK_EVICT_BLOCK, TRK_EVICT_REGION});

  // A lookup that recovers a lost body allocates only the recovery tracker and decides and
  // sends nothing else
  a_recover_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace.recover |-> trace.valid && trace.parked == !flush_step
      && !trace.evict && !trace.fold && !trace.stale && !trace.demotion && wr_valid
      && snp_valid == '0 && !rsp_valid && !llc_valid && !drop_valid && !done_valid
      && !plru_wr_valid && events.lookup == '0);
  a_recover_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace.recover |-> alloc_valid == 2'b01 && victim_commit && victim_recover
      && trace.victim_owner == '0 && trace.victim_mask != '0);
  a_recover_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_recover == trace.recover && (!victim_commit || trace.recover || trace.evict));
  a_uncontained_written :
  assert property (@(posedge clk) disable iff (!rst_n) trace.uncontained |-> trace.valid && wr_valid);
  a_recover_block_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace.recover && !trace.victim_region |-> trace.victim_mask == GROUP_BLOCKS'(1) << trace.victim_addr[3:0]);

  // Rebuild a region recovery's mask block by block from the addresses of the other entries
  logic [GROUP_BLOCKS-1:0] recover_expect;

  always_comb begin
    recover_expect = bzd_region_mask(trace.victim_addr, rlog);
    for (int way = 0; way < NUM_WAYS; way++) begin
      bzd_entry_t other;
      logic [BADDR_W-1:0] other_addr;
      logic [BADDR_W-1:0] block_addr;
      logic [GROUP_BLOCKS-1:0] other_presence;
      other = s5_view[way];
      other_presence = bzd_presence(other.body);
      block_addr = trace.victim_addr;
      other_addr = bzd_lookup_pkg::lkp_entry_addr(other.key.fmt, other.key.tag, trace.set, home_id, rlog, hash);
      if (!s5_victim_way[way] && !s5_lost[way] && other.key.valid) begin
        for (int b = 0; b < GROUP_BLOCKS; b++) begin
          block_addr = {trace.victim_addr[BADDR_W-1:4], 4'(b)};
          if (other.key.fmt == FMT_BLOCK && other_addr == block_addr) recover_expect[b] = 1'b0;
          if (other.key.fmt == FMT_REGION && other_addr == trace.victim_addr &&
              b >= int'(trace.victim_addr[3:0]) &&
              other_presence[b-int'(trace.victim_addr[3:0])])
            recover_expect[b] = 1'b0;
        end
      end
    end
  end

  a_recover_region_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace.recover && trace.victim_region |-> trace.victim_mask == recover_expect);

  // Egress pushes never exceed the free counts sampled at issue
  int snp_pushes;
  int rsp_pushes;
  int llc_pushes;
  int bank_writes [NUM_BANKS];
  int snp_budget  [IN_FLIGHT];
  int rsp_budget  [IN_FLIGHT];
  int llc_budget  [IN_FLIGHT];
  int write_budget[IN_FLIGHT] [NUM_BANKS];

  always_comb begin
    snp_pushes = $countones(snp_valid);
    rsp_pushes = int'(rsp_valid);
    llc_pushes = int'(llc_valid);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_writes[bank] = int'(wr_valid && bzd_bank(wr_set) == BANK_W'(bank));
    end
  end

  always_ff @(posedge clk) begin
    snp_budget[0] <= int'(snp_free) - snp_pushes;
    rsp_budget[0] <= int'(rsp_free) - rsp_pushes;
    llc_budget[0] <= int'(llc_free) - llc_pushes;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_budget[0][bank] <= int'(wb_free[bank]) - bank_writes[bank];
    end
    for (int stage = 1; stage < IN_FLIGHT; stage++) begin
      snp_budget[stage] <= snp_budget[stage-1] - snp_pushes;
      rsp_budget[stage] <= rsp_budget[stage-1] - rsp_pushes;
      llc_budget[stage] <= llc_budget[stage-1] - llc_pushes;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        write_budget[stage][bank] <= write_budget[stage-1][bank] - bank_writes[bank];
      end
    end
  end

  a_snoop_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight[IN_FLIGHT-1] |-> snp_pushes <= snp_budget[IN_FLIGHT-1]);
  a_response_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight[IN_FLIGHT-1] |-> rsp_pushes <= rsp_budget[IN_FLIGHT-1]);
  a_llc_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight[IN_FLIGHT-1] |-> llc_pushes <= llc_budget[IN_FLIGHT-1]);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_write_budget
    a_write_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
        flight[IN_FLIGHT-1] |-> bank_writes[bank] <= write_budget[IN_FLIGHT-1][bank]);
  end

endmodule

bind bzd_lookup bzd_lookup_chk u_bzd_lookup_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_busy(ctl.init_busy),
    .req_valid(req.valid),
    .req_ready(req.ready),
    .req(req.req),
    .rq_valid(srch.rq_valid),
    .rq_ready(srch.rq_ready),
    .rq_req(srch.rq_req),
    .rq_free(srch.rq_free),
    .rq_hold_new(srch.rq_hold_new),
    .rq_pair(srch.rq_pair),
    .retiring(srch.retiring),
    .reserved(reserved),
    .issue_credits(issue_key.credits),
    .s5_valid(s5.valid),
    .s5_credits(s5.key.credits),
    .snp_free(egr.snp_free),
    .rsp_free(egr.rsp_free),
    .llc_free(egr.llc_free),
    .wb_free(wb_free),
    .issue(issue),
    .issue_retried(issue_key.retried),
    .issue_flush(vic.flush_take),
    .s3_valid(s3_valid),
    .array_s3_valid(arr.s3_valid),
    .s4_valid(s4.valid),
    .blk_hit(blk_hit),
    .reg_bit(reg_bit),
    .reg_own(reg_own),
    .dec(dec.dec),
    .trace(trace),
    .alloc_valid(alloc_valid),
    .alloc_request(alloc_data[0]),
    .free_count(srch.free_count),
    .park_valid(srch.park_valid),
    .park_rq_valid(srch.park_rq_valid),
    .done_valid(srch.done_valid),
    .snp_valid(snp_valid),
    .rsp_valid(egr.rsp_valid),
    .llc_valid(egr.llc_valid),
    .drop_valid(egr.drop_valid),
    .wr_valid(arr.wr_valid),
    .wr_set(arr.wr_set),
    .plru_wr_valid(arr.plru_wr_valid),
    .events(ev.ev),
    .log_valid(ev.log_valid),
    .victim_commit(vic.bl_commit),
    .victim_recover(vic.bl_recover),
    .rlog(ctl.rlog),
    .hash(ctl.hash),
    .home_id(home_id),
    .s5_view(s5.view),
    .s5_lost(s5.lost),
    .s5_victim_way(s5.victim_way)
);
