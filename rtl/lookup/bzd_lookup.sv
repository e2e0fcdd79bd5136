// Five-stage lookup pipeline

module bzd_lookup
  import bzd_pkg::*;
  import bzd_lookup_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [HOME_W-1:0] home_id,
    bzd_ctl_if.lookup ctl,
    bzd_req_if.lookup req,
    bzd_array_if.lookup arr,
    bzd_search_if.lookup srch,
    bzd_victim_if.lookup vic,
    bzd_decide_if.lookup dec,
    bzd_egress_if.lookup egr,
    bzd_event_if.source ev
);

  // Stage state
  logic issue;
  // The flush mark travels with the staged key and is first read at S4
  /* verilator lint_off UNUSEDSIGNAL */
  bzd_lkp_key_t issue_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_valid;
  bzd_lkp_key_t s2_key;
  logic s3_valid;
  logic s3_retried;
  logic [CREDIT_W-1:0] s3_credits;
  logic [RESERVED_W-1:0] reserved;
  logic head_pair;
  bzd_lkp_s4_t s4;
  bzd_lkp_s5_t s5;
  logic [IN_FLIGHT-1:0] flight;
  logic [IN_FLIGHT-1:0] flight_new;

  // Interface arrays in packed form
  logic [NUM_BANKS-1:0][WB_CNT_W-1:0] wb_free;
  bzd_entry_t [NUM_WAYS-1:0] array_entry;
  bzd_entry_t [NUM_WAYS-1:0] patched_entry;
  logic [NUM_WAYS-1:0][1:0] array_ecc;
  bzd_lkp_cmp_t [NUM_WAYS-1:0] array_cmp;
  logic [NUM_WAYS-1:0][WAY_W-1:0] pre_fold_way;
  logic [ALLOC_SLOTS-1:0][TRK_W-1:0] alloc_tid;
  logic [ALLOC_SLOTS-1:0][GEN_W-1:0] alloc_gen;

  // S4 results
  bzd_entry_t [NUM_WAYS-1:0] view;
  logic [NUM_WAYS-1:0] ue;
  logic [NUM_WAYS-1:0] ue_key;
  logic [NUM_WAYS-1:0] corr;
  logic [PLRU_W-1:0] plru;
  logic [NUM_WAYS-1:0] reg_own;
  logic [NUM_WAYS-1:0] hit_way;
  logic [NUM_WAYS-1:0] last_bit;
  bzd_entry_t hit_entry;
  bzd_entry_t own_entry;
  logic [NUM_WAYS-1:0][WAY_W-1:0] ch_fold_way;

  // Flush step record
  bzd_lkp_s5_t flush_s5;

  // Entry of the array's ECC record
  logic [BADDR_W-1:0] log_entry_addr;

  // S5 results
  logic [NUM_WAYS-1:0] wr_mask;
  bzd_entry_t [NUM_WAYS-1:0] wr_entry;
  logic [ALLOC_SLOTS-1:0] alloc_valid;
  bzd_trk_alloc_t [ALLOC_SLOTS-1:0] alloc_data;
  logic [SNP_SLOTS_PER_LOOKUP-1:0] snp_valid;
  bzd_msg_t [SNP_SLOTS_PER_LOOKUP-1:0] snp_msg;
  bzd_lkp_bcast_t bcast;
  logic [NUM_WAYS-1:0] bcast_locks;

  // Decision trace and S4 hit vectors, read by testbench monitors and the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  bzd_trace_t trace;
  logic [NUM_WAYS-1:0] blk_hit;
  logic [NUM_WAYS-1:0] reg_bit;
  /* verilator lint_on UNUSEDSIGNAL */

  // These inputs are read only by the bound checker. The pending count is rebuilt
  // at S5 from the registered targets to keep the popcount out of the S4 loop.
  /* verilator lint_off UNUSEDSIGNAL */
  logic checker_only;
  /* verilator lint_on UNUSEDSIGNAL */
  assign checker_only = arr.s3_valid ^ (^dec.dec.count) ^ (^issue_key.credits);

  // Repack interface arrays
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wb_free[bank] = arr.wb_free[bank];
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      array_entry[way] = arr.s3_entry[way];
      array_ecc[way] = arr.s3_ecc[way];
      array_cmp[way].blk_hit = arr.s3_blk_hit[way];
      array_cmp[way].reg_match = arr.s3_reg_match[way];
      array_cmp[way].reg_bit = arr.s3_reg_bit[way];
      array_cmp[way].reg_own = arr.s3_reg_own[way];
      pre_fold_way[way] = vic.pre_fold_way[way];
      vic.pre_entry[way] = patched_entry[way];
      vic.ch_fold_way[way] = ch_fold_way[way];
      arr.wr_entry[way] = wr_entry[way];
    end
    for (int slot = 0; slot < ALLOC_SLOTS; slot++) begin
      alloc_tid[slot] = srch.alloc_tid[slot];
      alloc_gen[slot] = srch.alloc_gen[slot];
      srch.alloc_valid[slot] = alloc_valid[slot];
      srch.alloc_data[slot] = alloc_data[slot];
    end
    for (int slot = 0; slot < SNP_SLOTS_PER_LOOKUP; slot++) begin
      egr.snp_valid[slot] = snp_valid[slot];
      egr.snp_msg[slot]   = snp_msg[slot];
    end
  end

  // Lookups in S2 to S5
  assign flight = {s5.valid, s4.valid, s3_valid, s2_valid};
  assign flight_new = flight & ~{s5.key.retried, s4.key.retried, s3_retried, s2_key.retried};

  // Credits of the lookups in S2 to S5, held until each leaves S5
  assign reserved = RESERVED_W'(s2_valid ? s2_key.credits : '0)
      + RESERVED_W'(s3_valid ? s3_credits : '0)
      + RESERVED_W'(s4.valid ? s4.key.credits : '0)
      + RESERVED_W'(s5.valid ? s5.key.credits : '0);
  assign head_pair = srch.rq_valid && srch.rq_pair;

  // S1 issue
  bzd_lookup_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .rlog(ctl.rlog),
      .hash(ctl.hash),
      .init_busy(ctl.init_busy),
      .req_valid(req.valid),
      .req_ready(req.ready),
      .req(req.req),
      .rq_valid(srch.rq_valid),
      .rq_ready(srch.rq_ready),
      .rq_id(srch.rq_id),
      .rq_req(srch.rq_req),
      .rq_free(srch.rq_free),
      .rq_hold_new(srch.rq_hold_new),
      .rq_pair(srch.rq_pair),
      .free_count(srch.free_count),
      .retiring(srch.retiring),
      .reserved(reserved),
      .snp_free(egr.snp_free),
      .rsp_free(egr.rsp_free),
      .llc_free(egr.llc_free),
      .wb_free(wb_free),
      .flight(flight),
      .flight_new(flight_new),
      .flush_valid(vic.flush_valid),
      .flush_set(vic.flush_set),
      .flush_take(vic.flush_take),
      .issue(issue),
      .issue_key(issue_key),
      .s2_valid(s2_valid),
      .s2_key(s2_key)
  );

  // Array read and tracker search
  assign arr.rd_valid = issue;
  assign arr.rd_set = issue_key.set;
  assign arr.rd_tag = issue_key.tag;
  assign arr.rd_rbi = issue_key.rbi;
  assign arr.rd_rlog = ctl.rlog;
  assign arr.rd_requester = issue_key.req.src;
  assign srch.srch_valid = issue;
  assign srch.srch_addr = issue_key.req.addr;
  assign srch.srch_set = issue_key.set;
  assign srch.srch_rq_valid = issue_key.retried;
  assign srch.srch_rq_id = issue_key.rq_id;

  // S2 and S3
  bzd_lookup_s3 u_s3 (
      .clk(clk),
      .rst_n(rst_n),
      .rlog(ctl.rlog),
      .issue_set(issue_key.set),
      .s2_valid(s2_valid),
      .s2_key(s2_key),
      .bcast(bcast),
      .bcast_locks(bcast_locks),
      .commit_wr_mask(wr_mask),
      .commit_wr_entry(wr_entry),
      .commit_plru_valid(arr.plru_wr_valid),
      .commit_plru(arr.plru_wr_bits),
      .array_entry(array_entry),
      .array_ecc(array_ecc),
      .array_cmp(array_cmp),
      .array_plru(arr.s3_plru),
      .lock_block(srch.blk_hit),
      .lock_block_cond(srch.blk_wait),
      .lock_region(srch.reg_hit),
      .lock_region_cond(srch.reg_wait),
      .older_retry(srch.rq_hit),
      .older_retry_cond(srch.rq_wait),
      .way_lock(srch.way_lock),
      .fold_ok(vic.pre_fold_ok),
      .fold_way(pre_fold_way),
      .s3_valid(s3_valid),
      .s3_retried(s3_retried),
      .s3_credits(s3_credits),
      .s3_entry(patched_entry),
      .s3_ue(vic.pre_ue),
      .s4(s4)
  );

  // S4 bypass and classification
  bzd_lookup_bypass u_bypass (
      .rlog(ctl.rlog),
      .s4(s4),
      .s5(s5),
      .commit_wr_mask(wr_mask),
      .commit_wr_entry(wr_entry),
      .commit_plru_valid(arr.plru_wr_valid),
      .commit_plru(arr.plru_wr_bits),
      .view(view),
      .ue(ue),
      .ue_key(ue_key),
      .corr(corr),
      .plru(plru),
      .blk_hit(blk_hit),
      .reg_bit(reg_bit),
      .reg_own(reg_own),
      .hit_way(hit_way),
      .last_bit(last_bit),
      .hit_entry(hit_entry),
      .own_entry(own_entry),
      .cls(dec.cls)
  );

  // S4 decision
  bzd_lookup_decide u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .rlog(ctl.rlog),
      .lazy(ctl.lazy),
      .s4(s4),
      .view(view),
      .ue(ue),
      .ue_key(ue_key),
      .corr(corr),
      .plru(plru),
      .hit_way(hit_way),
      .reg_own(reg_own),
      .last_bit(last_bit),
      .hit_entry(hit_entry),
      .own_entry(own_entry),
      .cls(dec.cls),
      .dec(dec.dec),
      .ch_need(vic.ch_need),
      .ch_valid(vic.ch_valid),
      .ch_locked(vic.ch_locked),
      .ch_touched(vic.ch_touched),
      .ch_fold_ok(vic.ch_fold_ok),
      .ch_fold_way(ch_fold_way),
      .ch_plru(vic.ch_plru),
      .ch_found(vic.ch_found),
      .ch_way(vic.ch_way),
      .ch_evict(vic.ch_evict),
      .ch_fold(vic.ch_fold),
      .ch_fold_way_out(vic.ch_fold_way_out),
      .free_count(srch.free_count),
      .reserved(reserved),
      .head_pair(head_pair),
      .alloc_tid(alloc_tid),
      .alloc_gen(alloc_gen),
      .flush_s5(flush_s5),
      .s5(s5)
  );

  // S4 flush step and its report to the walk
  bzd_lookup_flush u_flush (
      .clk(clk),
      .rst_n(rst_n),
      .s4(s4),
      .s5(s5),
      .view(view),
      .ue(ue),
      .ue_key(ue_key),
      .corr(corr),
      .plru(plru),
      .free_count(srch.free_count),
      .reserved(reserved),
      .head_pair(head_pair),
      .flush_s5(flush_s5),
      .report_valid(vic.report_valid),
      .report_set(vic.report_set),
      .report_result(vic.report_result)
  );

  // S5 commit
  bzd_lookup_commit u_commit (
      .rlog(ctl.rlog),
      .hash(ctl.hash),
      .home_id(home_id),
      .s5(s5),
      .alloc_tid(alloc_tid),
      .alloc_gen(alloc_gen),
      .evict_alloc(vic.bl_alloc),
      .evict_snp_valid(vic.bl_snp_valid),
      .evict_snp(vic.bl_snp),
      .wr_valid(arr.wr_valid),
      .wr_set(arr.wr_set),
      .wr_mask(wr_mask),
      .wr_entry(wr_entry),
      .plru_wr_valid(arr.plru_wr_valid),
      .plru_wr_set(arr.plru_wr_set),
      .plru_wr_bits(arr.plru_wr_bits),
      .victim_entry(vic.bl_victim),
      .victim_commit(vic.bl_commit),
      .victim_recover(vic.bl_recover),
      .victim_addr(vic.bl_addr),
      .recover_mask(vic.bl_recover_mask),
      .alloc_valid(alloc_valid),
      .alloc_data(alloc_data),
      .park_valid(srch.park_valid),
      .park_req(srch.park_req),
      .park_wait(srch.park_wait),
      .park_rq_valid(srch.park_rq_valid),
      .park_rq_id(srch.park_rq_id),
      .done_valid(srch.done_valid),
      .done_rq_id(srch.done_rq_id),
      .snp_valid(snp_valid),
      .snp_msg(snp_msg),
      .rsp_valid(egr.rsp_valid),
      .rsp_msg(egr.rsp_msg),
      .llc_valid(egr.llc_valid),
      .llc_cmd(egr.llc_cmd),
      .drop_valid(egr.drop_valid),
      .drop_buf(egr.drop_buf),
      .events(ev.ev),
      .log_valid(ev.log_valid),
      .log(ev.log),
      .trace(trace),
      .bcast(bcast),
      .bcast_locks(bcast_locks)
  );

  // Log one error per record
  assign ev.log_second = 1'b0;

  // Name the entry of the array's ECC record in its S4 cycle, by set alone when its key is lost
  assign log_entry_addr = lkp_entry_addr(
      arr.log_region, arr.log_tag, s4.key.set, home_id, ctl.rlog, ctl.hash
  );
  assign arr.log_addr = arr.log_key_lost ? BADDR_W'(s4.key.set) : log_entry_addr;

  assign arr.wr_mask = wr_mask;
  assign vic.bl_set  = s5.key.set;
  // A flush step and a recovery allocate in the first tracker slot
  assign vic.bl_tid = (s5.key.flush || s5.recover) ? alloc_tid[0] : alloc_tid[1];
  assign vic.bl_gen = (s5.key.flush || s5.recover) ? alloc_gen[0] : alloc_gen[1];

  // Nothing in S2 to S5, for the drain. Issue is left out to keep the hold logic off the
  // LLC Flush request, and nothing issues once request in and the retry queue are empty.
  assign ctl.pipe_empty = flight == '0;

endmodule
