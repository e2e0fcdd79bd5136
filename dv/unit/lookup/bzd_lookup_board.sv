// Per-cycle checks of the lookup testbench

package bzd_lookup_board_pkg;
  import bzd_pkg::*;
  import bzd_lookup_ref_pkg::*;

  typedef struct {
    int cycle;
    bzd_req_t req;
    bit retried;
    bit [RQ_W-1:0] rq_id;
    int serial;
    int credits;
    bit flush;
    bit [SET_W-1:0] set;
  } issue_t;

  // Recovery tracker still owing BackInvs, one to every core
  typedef struct {
    int tid;
    bit [GEN_W-1:0] gen;
    bit [BADDR_W-1:0] addr;
    bit [GROUP_BLOCKS-1:0] mask;
    bit [NUM_CORES-1:0] pending;
  } recovery_t;

  typedef struct {
    int tid;
    bit [GEN_W-1:0] gen;
    bit [CORE_W-1:0] owner;
    bit [BADDR_W-1:0] base;
    bit [GROUP_BLOCKS-1:0] pending;
    int last_cycle;
  } paced_t;

  typedef struct {
    int cycle;
    bzd_req_t req;
    bit parked;
    bit [1:0] wait_kind;
    int tid;
    bit [GEN_W-1:0] gen;
    bit evict;
    bit fold;
    bit [BADDR_W-1:0] victim;
    bit recover;
    bit uncontained;
    int lost_way;
    int recover_tid;
    bit [GEN_W-1:0] recover_gen;
  } decision_t;

  // ECC error placed by the testbench, and the entry that its way held then
  typedef struct {
    int etype;
    bit valid;
    ref_entry_t e;
  } ecc_mark_t;

  // Every signal the checks read in one cycle
  typedef struct {
    int cycle;
    bit new_issue;
    bzd_req_t req;
    bit retry_issue;
    bit [RQ_W-1:0] rq_id;
    bzd_req_t rq_req;
    bit init_busy;
    int pace_interval;
    bit srch_valid;
    bit [BADDR_W-1:0] srch_addr;
    bit [SET_W-1:0] srch_set;
    bit srch_rq_valid;
    bit [RQ_W-1:0] srch_rq_id;
    bit [TRK_W-1:0] alloc_tid[2];
    bit [GEN_W-1:0] alloc_gen[2];
    bit alloc_valid[2];
    bzd_trk_alloc_t alloc_data[2];
    bit park_valid;
    bzd_req_t park_req;
    bzd_wait_t park_wait;
    bit park_rq_valid;
    bit [RQ_W-1:0] park_rq_id;
    bit done_valid;
    bit [RQ_W-1:0] done_rq_id;
    int rq_free;
    bit rq_hold_new;
    bit rq_pair;
    int free_count;
    bit retiring;
    int wb_free[NUM_BANKS];
    bzd_trace_t trace;
    bit snp_valid[SNP_SLOTS_PER_LOOKUP];
    bzd_msg_t snp_msg[SNP_SLOTS_PER_LOOKUP];
    bit rsp_valid;
    bzd_msg_t rsp_msg;
    bit llc_valid;
    bzd_llc_cmd_t llc_cmd;
    bit drop_valid;
    bit [BUF_W-1:0] drop_buf;
    bit wr_valid;
    bit [SET_W-1:0] wr_set;
    bit [NUM_WAYS-1:0] wr_mask;
    bzd_entry_t wr_entry[NUM_WAYS];
    bit pace_valid;
    bzd_msg_t pace_msg;
    bzd_events_t ev_lookup;
    bit lookup_log_valid;
    bzd_elog_t lookup_log;
    bzd_events_t ev_array;
    bit array_log_valid;
    bzd_elog_t array_log;
    bit array_log_second;
    bzd_events_t ev_evict;
    bit evict_log_valid;
    bit flush_issue;
    bit [SET_W-1:0] flush_set;
    bit report_valid;
    bit [SET_W-1:0] report_set;
    bit [1:0] report_result;
  } lookup_sample_t;

  class bzd_lookup_board;
    bzd_dir_ref dir;
    bzd_tracker_stub stub;
    bit [HOME_W-1:0] home;
    bit [RLOG_W-1:0] rlog;
    bit hash;
    bit lazy;
    bit verbose;
    int cycle;
    int errors;
    int checks;

    // Issued lookups, arrival order per block and the decisions made
    int accepted_serial[bzd_req_t];
    int block_order[bit [BADDR_W-1:0]][$];
    issue_t issued[$];
    decision_t decisions[$];
    int issue_count;

    // Array shadow built from the write records
    bzd_entry_t shadow[NUM_SETS][NUM_WAYS];

    // Search results waiting for their S3 cycle
    bit result_valid[int];
    bit result_blk_hit[int];
    bzd_wait_t result_blk_wait[int];
    bit result_reg_hit[int];
    bzd_wait_t result_reg_wait[int];
    bit result_rq_hit[int];
    bzd_wait_t result_rq_wait[int];
    bit [NUM_WAYS-1:0] result_way_lock[int];

    // Paced BackInvs still due, expected stale log records and statistics
    paced_t paced[$];
    bzd_req_t stale_logs[$];
    int stale_log_type[$];
    bit allocated_gen[bit [TRK_W+GEN_W-1:0]];
    int ev_totals[string];
    int paced_sent;
    int stat_evict;
    int stat_fold;
    int stat_parks;
    int stat_parks_by_kind[4];
    int stat_full_sets;
    int min_wb_free;
    int write_hold_cycles;
    int expected_corrected;
    int injected;

    // Ways whose body or both key copies were made uncorrectable, and the entries they held
    bit [NUM_WAYS-1:0] lost_body[int];
    bit [NUM_WAYS-1:0] lost_key[int];
    ref_entry_t lost_entry[int][int];
    recovery_t recoveries[$];
    bit spare_before;
    int stat_recover;
    int stat_uncontained;
    int stat_recover_short;
    int stat_flush_evict;
    int stat_flush_steps;
    int expected_uncorrectable;
    int expected_second;
    int cleared_set[2];
    bit [NUM_WAYS-1:0] cleared_ways[2];
    bit [NUM_WAYS-1:0] cleared_keys[2];
    int cleared_now_set;
    bit [NUM_WAYS-1:0] cleared_now;
    bit [NUM_WAYS-1:0] cleared_now_keys;

    // ECC errors placed by the testbench, by set and way, and the array's records that named them
    ecc_mark_t ecc_marks[int][int];
    int ecc_named[int][int];
    int ecc_records;
    int ecc_records_unnamed;

    function new(bit [HOME_W-1:0] home_id, bit [RLOG_W-1:0] region_log, bit hashed, bit lazy_merge);
      home = home_id;
      rlog = region_log;
      hash = hashed;
      lazy = lazy_merge;
      dir = new(home_id, region_log, hashed, lazy_merge);
      stub = new();
      stub.rlog = region_log;
      errors = 0;
      checks = 0;
      issue_count = 0;
      paced_sent = 0;
      stat_evict = 0;
      stat_fold = 0;
      stat_parks = 0;
      stat_full_sets = 0;
      injected = 0;
      spare_before = 0;
      stat_recover = 0;
      stat_uncontained = 0;
      stat_recover_short = 0;
      stat_flush_evict = 0;
      stat_flush_steps = 0;
      expected_uncorrectable = 0;
      expected_second = 0;
      cleared_set = '{-1, -1};
      cleared_ways = '{'0, '0};
      cleared_keys = '{'0, '0};
      cleared_now_set = -1;
      cleared_now = '0;
      cleared_now_keys = '0;
      min_wb_free = WB_DEPTH;
      write_hold_cycles = 0;
      expected_corrected = 0;
      ecc_records = 0;
      ecc_records_unnamed = 0;
      foreach (stat_parks_by_kind[k]) stat_parks_by_kind[k] = 0;
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int way = 0; way < NUM_WAYS; way++) shadow[set][way] = '0;
      end
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) begin
        errors++;
        $error("cycle %0d: %s", cycle, message);
        if (errors >= 40) begin
          $display("TEST FAILED: stopped after %0d errors", errors);
          $finish;
        end
      end
    endfunction

    function string req_text(bzd_req_t r);
      return $sformatf("op %0d src %0d txn %0d addr %h", r.opcode, r.src, r.txn, r.addr);
    endfunction

    // Set of bank `bank` at row `row`, from the array's layout
    function bit [SET_W-1:0] bank_set(int bank, int row);
      bit [7:0] r = 8'(row);
      return {r, 2'(bank) ^ r[1:0] ^ r[3:2] ^ r[5:4] ^ r[7:6]};
    endfunction

    // Tracker retirements of a cycle. A region victim's tracker cannot retire before the owner
    // has answered every paced BackInv, so it waits for the last one.
    function void find_retiring(int now, output bit retiring[NUM_TRACKERS]);
      foreach (stub.trk[i]) begin
        retiring[i] = stub.trk[i].active && stub.trk[i].retire_cycle <= now;
        foreach (paced[k])
        if (paced[k].tid == i && paced[k].gen == stub.trk[i].gen) retiring[i] = 0;
        foreach (recoveries[k])
        if (recoveries[k].tid == i && recoveries[k].gen == stub.trk[i].gen) retiring[i] = 0;
      end
    endfunction

    function bit any_retiring(int now);
      bit retiring[NUM_TRACKERS];
      find_retiring(now, retiring);
      foreach (retiring[i]) if (retiring[i]) return 1;
      return 0;
    endfunction

    // Credits that a lookup takes at issue, from the specification of the issue rule
    function int issue_credits(bzd_req_t r, bit retried, bit pair);
      if (retried && pair) return 2;
      return int'(r.opcode inside {OP_GETS, OP_GETM, OP_UPGRADE});
    endfunction

    // Whether S4 may claim one more tracker in this cycle: one must stay free beyond the credits
    // of the lookups in S2 to S5 and the two that a retry entry waiting for free trackers takes.
    // A lookup in S5 holds what it claimed at S4, which is what it allocates now when that is
    // more than its issue credits.
    function bit spare_now(lookup_sample_t s);
      int reserved = 0;
      foreach (issued[k]) begin
        int held = issued[k].credits;
        if (k == 0 && issued[k].cycle == cycle - 4) begin
          int allocated = int'(s.alloc_valid[0]) + int'(s.alloc_valid[1]);
          if (allocated > held) held = allocated;
        end
        reserved += held;
      end
      return s.free_count >= reserved + (s.rq_pair ? 2 : 0) + 2;
    endfunction

    function void step(lookup_sample_t s);
      bit retiring[NUM_TRACKERS];
      bit new_issue = s.new_issue;
      bit retry_issue = s.retry_issue;
      bit spare;
      cycle = s.cycle;
      spare = spare_now(s);

      // Record issues and accepted requests, after checking the issue holds
      check(!(new_issue && retry_issue), "request and retry entry issued in one cycle");
      if (int'(s.wb_free[0]) < issued.size() + 1) write_hold_cycles++;
      if (new_issue || retry_issue) begin
        int new_in_flight = 0;
        foreach (issued[k]) if (!issued[k].retried) new_in_flight++;
        for (int bank = 0; bank < NUM_BANKS; bank++)
        check(int'(s.wb_free[bank]) >= issued.size() + 1, $sformatf(
              "issue with %0d free write slots in bank %0d and %0d lookups in flight",
              s.wb_free[bank],
              bank,
              issued.size()
              ));
        if (new_issue)
          check(int'(s.rq_free) > new_in_flight && !s.rq_hold_new, $sformatf(
                "new request issued with %0d free retry entries, %0d new lookups in flight, hold %0d",
                s.rq_free,
                new_in_flight,
                s.rq_hold_new
                ));
      end
      if (new_issue || retry_issue) begin
        int reserved = 0;
        int need = issue_credits(new_issue ? s.req : s.rq_req, retry_issue, s.rq_pair);
        foreach (issued[k]) reserved += issued[k].credits;
        check(need <= s.free_count + int'(s.retiring) - reserved, $sformatf(
              "lookup needing %0d trackers issued with %0d free, retiring %0d and %0d credited",
              need,
              s.free_count,
              s.retiring,
              reserved
              ));
      end
      if (s.flush_issue) begin
        issue_t i;
        check(!new_issue && !retry_issue, "flush step issued beside a request");
        i.cycle = cycle;
        i.req = '0;
        i.retried = 0;
        i.rq_id = '0;
        i.credits = 0;
        i.serial = -1;
        i.flush = 1;
        i.set = s.flush_set;
        issued.push_back(i);
      end
      if (new_issue) begin
        issue_t i;
        i.cycle = cycle;
        i.req = s.req;
        i.retried = 0;
        i.rq_id = '0;
        i.credits = issue_credits(s.req, 0, 0);
        i.flush = 0;
        i.set = dir.set_of(s.req.addr);
        i.serial = issue_count++;
        issued.push_back(i);
        accepted_serial[s.req] = i.serial;
        block_order[s.req.addr].push_back(i.serial);
      end
      if (retry_issue) begin
        issue_t i;
        i.cycle = cycle;
        i.req = s.rq_req;
        i.retried = 1;
        i.rq_id = s.rq_id;
        i.credits = issue_credits(s.rq_req, 1, s.rq_pair);
        i.flush = 0;
        i.set = dir.set_of(s.rq_req.addr);
        i.serial = accepted_serial.exists(s.rq_req) ? accepted_serial[s.rq_req] : -1;
        issued.push_back(i);
      end
      check(!(new_issue || retry_issue) || !s.init_busy, "lookup issued during the reset walk");
      check(s.srch_valid == (new_issue || retry_issue || s.flush_issue),
            "search not raised exactly with an issue");

      for (int bank = 0; bank < NUM_BANKS; bank++)
      if (int'(s.wb_free[bank]) < min_wb_free) min_wb_free = s.wb_free[bank];

      // Work out the tracker retirements of this cycle
      find_retiring(cycle, retiring);

      // Check the S5 lookup, then the paced BackInvs and events
      cleared_now_set = -1;
      cleared_now = '0;
      cleared_now_keys = '0;
      check_s5(s, retiring);
      check_pace(s);
      count_events(s);
      spare_before = spare;
      cleared_set[1] = cleared_set[0];
      cleared_ways[1] = cleared_ways[0];
      cleared_keys[1] = cleared_keys[0];
      cleared_set[0] = cleared_now_set;
      cleared_ways[0] = cleared_now;
      cleared_keys[0] = cleared_now_keys;

      // Advance the tracker stand-in
      for (int slot = 0; slot < 2; slot++) begin
        if (s.alloc_valid[slot]) begin
          stub.allocate(cycle, s.alloc_tid[slot], s.alloc_gen[slot], s.alloc_data[slot]);
          allocated_gen[{s.alloc_tid[slot], s.alloc_gen[slot]}] = 1;
        end
      end
      if (s.park_valid)
        stub.park(cycle, s.park_req, s.park_wait, s.park_rq_valid, s.park_rq_id, retiring);
      if (s.done_valid) begin
        int index = stub.find_id(s.done_rq_id);
        if (index < 0 || !stub.rq[index].in_flight)
          check(0, $sformatf("done for retry entry %0d, not in flight", s.done_rq_id));
        else stub.rq.delete(index);
      end
      if (retry_issue) begin
        int index = stub.find_id(s.rq_id);
        if (index >= 0) stub.rq[index].in_flight = 1;
      end
      foreach (retiring[i]) if (retiring[i]) stub.retire(cycle, i);

      // Answer this cycle's search at S3, from the state of the S2 cycle
      if (s.srch_valid && !s.flush_issue) begin
        int at = cycle + 2;
        bit blk_hit, reg_hit, rq_hit;
        bzd_wait_t blk_wait, reg_wait, rq_wait;
        bit [NUM_WAYS-1:0] way_lock;
        check(s.srch_set == dir.set_of(s.srch_addr), $sformatf(
              "search set %0d for addr %h, expected %0d",
              s.srch_set,
              s.srch_addr,
              dir.set_of(
                  s.srch_addr
              )
              ));
        stub.search(s.srch_addr, s.srch_set, s.srch_rq_valid, s.srch_rq_id, blk_hit, blk_wait,
                    reg_hit, reg_wait, rq_hit, rq_wait, way_lock);
        result_valid[at] = 1;
        result_blk_hit[at] = blk_hit;
        result_blk_wait[at] = blk_wait;
        result_reg_hit[at] = reg_hit;
        result_reg_wait[at] = reg_wait;
        result_rq_hit[at] = rq_hit;
        result_rq_wait[at] = rq_wait;
        result_way_lock[at] = way_lock;
      end
      if (s.flush_issue) begin
        int at = cycle + 2;
        bit blk_hit, reg_hit, rq_hit;
        bzd_wait_t blk_wait, reg_wait, rq_wait;
        bit [NUM_WAYS-1:0] way_lock;
        stub.search('0, s.flush_set, 1'b0, '0, blk_hit, blk_wait, reg_hit, reg_wait, rq_hit,
                    rq_wait, way_lock);
        result_valid[at] = 1;
        result_blk_hit[at] = blk_hit;
        result_blk_wait[at] = blk_wait;
        result_reg_hit[at] = reg_hit;
        result_reg_wait[at] = reg_wait;
        result_rq_hit[at] = rq_hit;
        result_rq_wait[at] = rq_wait;
        result_way_lock[at] = way_lock;
      end
    endfunction

    // Compare two messages on the fields their opcode carries
    function bit same_msg(bzd_msg_t a, bzd_msg_t e);
      if (a.opcode != e.opcode || a.targets != e.targets || a.addr != e.addr) return 0;
      case (e.opcode)
        OP_INV: return a.tracker == e.tracker && a.gen == e.gen && a.dir_inv == e.dir_inv;
        OP_FWDGETS, OP_FWDGETM:
        return a.requester == e.requester && a.txn == e.txn && a.tracker == e.tracker && a.gen == e.gen && !a.dir_inv;
        OP_BACKINV:
        return a.tracker == e.tracker && a.gen == e.gen && a.mask == e.mask && a.dir_inv == e.dir_inv;
        OP_PUTACK: return a.txn == e.txn;
        OP_GRANTM:
        return a.txn == e.txn && a.tracker == e.tracker && a.gen == e.gen && a.grant == e.grant;
        default: return 0;
      endcase
    endfunction

    function string msg_text(bzd_msg_t m);
      return $sformatf(
          "op %0d targets %h req %0d txn %0d trk %0d gen %0d addr %h mask %h dir_inv %0d",
          m.opcode,
          m.targets,
          m.requester,
          m.txn,
          m.tracker,
          m.gen,
          m.addr,
          m.mask,
          m.dir_inv
      );
    endfunction

    function bit same_llc(bzd_llc_cmd_t a, bzd_llc_cmd_t e);
      if (a.op != e.op || a.addr != e.addr) return 0;
      if (e.op == LLC_READSEND)
        return a.core == e.core && a.txn == e.txn && a.grant == e.grant && a.tracker == e.tracker && a.gen == e.gen;
      return a.buf_id == e.buf_id;
    endfunction

    // Entries of one set in the shadow, in reference form
    function void shadow_entries(input int set, output ref_entry_t entries[$]);
      entries.delete();
      for (int way = 0; way < NUM_WAYS; way++)
      if (shadow[set][way].key.valid && !(lost_key.exists(set) && lost_key[set][way]))
        entries.push_back(from_array(shadow[set][way], SET_W'(set), home, rlog, hash));
    endfunction

    function bit same_entries(ref_entry_t a[$], ref_entry_t b[$]);
      bit used[];
      if (a.size() != b.size()) return 0;
      used = new[b.size()];
      foreach (a[i]) begin
        bit found = 0;
        foreach (b[j]) begin
          if (!used[j] && a[i] == b[j]) begin
            used[j] = 1;
            found   = 1;
            break;
          end
        end
        if (!found) return 0;
      end
      return 1;
    endfunction

    function void show_set(int set, string label);
      ref_entry_t entries[$];
      shadow_entries(set, entries);
      $display("  %s set %0d, reference:", label, set);
      if (dir.sets.exists(set))
        for (int i = 0; i < dir.sets[set].size(); i++)
        $display("    %s", entry_text(dir.sets[set][i]));
      $display("  array:");
      foreach (entries[i]) $display("    %s", entry_text(entries[i]));
    endfunction

    // Way of the shadow that holds a reference entry  // Way of the shadow that holds a reference entry
    function int shadow_way(int set, ref_entry_t e);
      for (int way = 0; way < NUM_WAYS; way++)
      if (shadow[set][way].key.valid && from_array(
              shadow[set][way], SET_W'(set), home, rlog, hash
          ) == e)
        return way;
      return -1;
    endfunction

    function bit way_locked(int set, int way, int before_cycle);
      foreach (stub.trk[i])
      if (stub.trk[i].active && stub.trk[i].alloc_cycle < before_cycle && stub.trk[i].data.set == set &&
            stub.trk[i].data.way_mask[way])
        return 1;
      return 0;
    endfunction

    function void apply_write_record(lookup_sample_t s, int set);
      bit [NUM_WAYS-1:0] lost = lost_ways(set);
      if (!s.wr_valid) return;
      check(s.wr_set == set, $sformatf(
            "write record for set %0d, decision in set %0d", s.wr_set, set));
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (s.wr_mask[way]) shadow[s.wr_set][way] = s.wr_entry[way];
        if (s.wr_mask[way] && lost[way])
          check(0, $sformatf("record writes uncorrectable way %0d of set %0d outside a recovery",
                             way, set));
      end
    endfunction

    function bit [NUM_WAYS-1:0] lost_ways(int set);
      bit [NUM_WAYS-1:0] ways = '0;
      if (lost_body.exists(set)) ways |= lost_body[set];
      if (lost_key.exists(set)) ways |= lost_key[set];
      return ways;
    endfunction

    // Record an ECC error placed in a way, with the reference entry that the way holds
    function void mark_ecc(int set, int way, int etype);
      ecc_mark_t m;
      m.etype = etype;
      m.valid = shadow[set][way].key.valid;
      m.e = '0;
      if (m.valid) begin
        int index = dir.find_entry(set, from_array(shadow[set][way], SET_W'(set), home, rlog, hash));
        check(index >= 0, $sformatf("error placed in way %0d of set %0d, which holds no reference entry",
                                    way, set));
        if (index >= 0) m.e = dir.sets[set][index];
        else m.valid = 0;
      end
      ecc_marks[set][way] = m;
      ecc_named[set][way] = 0;
    endfunction

    // Record a way made uncorrectable by the testbench
    function void mark_lost(int set, int way, bit key);
      mark_ecc(set, way, key ? ELOG_UE_KEY : ELOG_UE_BODY);
      if (!lost_body.exists(set)) lost_body[set] = '0;
      if (!lost_key.exists(set)) lost_key[set] = '0;
      if (key) lost_key[set][way] = 1'b1;
      else lost_body[set][way] = 1'b1;
      lost_entry[set][way] = from_array(shadow[set][way], SET_W'(set), home, rlog, hash);
      if (key) begin
        int index = dir.find_entry(set, lost_entry[set][way]);
        if (index >= 0) dir.remove(set, index);
      end
    endfunction

    function void compare_set(int set, string what);
      ref_entry_t entries [$];
      ref_entry_t expected[$];
      shadow_entries(set, entries);
      if (dir.sets.exists(set)) expected = dir.sets[set];
      if (!same_entries(entries, expected)) begin
        check(0, $sformatf("set %0d differs from the reference after %s", set, what));
        show_set(set, "after the decision");
      end else begin
        checks++;
      end
    endfunction

    // Tracker and snoop of an evicted entry. A region victim's BackInvs are paced.
    function void expect_eviction(input ref_entry_t victim, input int set, input bit [TRK_W-1:0] tid,
                                  input bit [GEN_W-1:0] gen, output bzd_trk_alloc_t evict_expect,
                                  ref bzd_msg_t expected_snoops[$]);
      evict_expect = '0;
      evict_expect.addr = victim.base;
      evict_expect.set = SET_W'(set);
      if (victim.region) begin
        paced_t p;
        evict_expect.kind = TRK_EVICT_REGION;
        evict_expect.region_lock = 1'b1;
        evict_expect.pending_blocks = victim.presence;
        evict_expect.pending_cores = NUM_CORES'(1) << victim.owner;
        evict_expect.requester = victim.owner;
        evict_expect.count = PENDING_W'($countones(victim.presence));
        p.tid = tid;
        p.gen = gen;
        p.owner = victim.owner;
        p.base = victim.base;
        p.pending = victim.presence;
        p.last_cycle = -1000;
        paced.push_back(p);
      end else begin
        bzd_msg_t snoop = '0;
        evict_expect.kind = TRK_EVICT_BLOCK;
        evict_expect.pending_cores = victim.sharers;
        evict_expect.count = PENDING_W'($countones(victim.sharers));
        snoop.opcode = victim.em ? OP_BACKINV : OP_INV;
        snoop.targets = victim.sharers;
        snoop.tracker = tid;
        snoop.gen = gen;
        snoop.addr = victim.base;
        snoop.mask = victim.em ? GROUP_BLOCKS'(1) << victim.base[3:0] : '0;
        snoop.dir_inv = 1'b1;
        expected_snoops.push_back(snoop);
      end
    endfunction

    // Write record of a lookup that changes no entry of its own: at most one corrected way,
    // written back as the shadow holds it, besides the ways in `changed`
    function void check_scrub_only(lookup_sample_t s, int set, bit [NUM_WAYS-1:0] changed,
                                   string what, int scrubs = 1);
      bit [NUM_WAYS-1:0] others = s.wr_valid ? (s.wr_mask & ~changed) : '0;
      check($countones(others) <= scrubs, $sformatf("%s writes ways %b besides %b", what,
                                                    s.wr_mask, changed));
      for (int way = 0; way < NUM_WAYS; way++)
      if (others[way])
        check(s.wr_entry[way] == shadow[set][way], $sformatf(
              "%s changes way %0d of set %0d", what, way, set));
    endfunction

    // A lookup of a set with a lost body. It recovers the lowest lost body, invalidates the lowest
    // lost key beside it, and changes nothing else. The recovery tracker comes from the lookup's
    // credits or is spare at S4. Without one the lookup writes nothing. A request or Put parks,
    // a flush step reports retry.
    function void check_lost(lookup_sample_t s, bzd_trace_t t, issue_t i, int set,
                             ref decision_t d);
      bit [NUM_WAYS-1:0] bodies = lost_body[set];
      bit [NUM_WAYS-1:0] keys = lost_key.exists(set) ? lost_key[set] : '0;
      bit [NUM_WAYS-1:0] first = bodies & (~bodies + 1'b1);
      bit [NUM_WAYS-1:0] key_first = keys & (~keys + 1'b1);
      int way = 0;
      int key_way = -1;
      bit credit;
      ref_entry_t e;
      string what;
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        if (first[w]) way = w;
        if (key_first[w]) key_way = w;
      end
      credit = i.credits > 0 || spare_before;
      e = lost_entry[set][way];
      d.lost_way = way;
      what = i.flush ? $sformatf("flush step of set %0d", set) : req_text(t.req);
      if (verbose)
        $display("cycle %0d: %s meets lost body in way %0d, %s, lost keys %b, credit %0d", cycle,
                 what, way, entry_text(e), keys, credit);

      // Nothing of the decision table
      check(!t.evict && !t.fold && !t.stale && !t.demotion && !s.alloc_valid[1] &&
            !s.snp_valid[0] && !s.snp_valid[1] && !s.rsp_valid && !s.llc_valid && !s.drop_valid &&
            !s.done_valid && s.ev_lookup.lookup == '0, $sformatf(
            "%s decides beside a lost body in way %0d", what, way));
      if (i.flush) begin
        check(!t.parked && !s.park_valid, $sformatf("%s parks", what));
        check(s.report_valid && s.report_set == set && s.report_result == FLUSH_RETRY, $sformatf(
              "%s reports %0d %0d for set %0d, expected retry", what, s.report_valid,
              s.report_result, s.report_set));
      end else begin
        check(t.parked && s.park_valid && s.park_req == t.req && s.park_rq_valid == t.retried &&
              (!t.retried || s.park_rq_id == i.rq_id), $sformatf(
              "%s is not parked beside a lost body in way %0d", what, way));
        d.wait_kind = s.park_wait.kind;
        d.tid = s.park_wait.tid;
        d.gen = s.park_wait.gen;
        stat_parks++;
        stat_parks_by_kind[s.park_wait.kind]++;
      end

      if (credit) begin
        bzd_trk_alloc_t a = s.alloc_data[0];
        bit [GROUP_BLOCKS-1:0] mask = e.region ? bzd_region_mask(e.base, rlog) :
            GROUP_BLOCKS'(1) << e.base[3:0];
        bit [GROUP_BLOCKS-1:0] sent_mask = mask;
        bit [NUM_WAYS-1:0] changed = first | key_first;
        recovery_t r;
        int index = dir.find_entry(set, e);

        // Leave out of a region recovery's BackInvs every block that another trusted entry of
        // the set tracks: a block entry of the region, or a present block of another owner's
        // region entry of it. A way with a lost key or body leaves nothing out.
        if (e.region)
          for (int w = 0; w < NUM_WAYS; w++)
          if (w != way && !bodies[w] && !keys[w] && shadow[set][w].key.valid) begin
            ref_entry_t o = from_array(shadow[set][w], SET_W'(set), home, rlog, hash);
            if (!o.region && stub.same_region(o.base, e.base, rlog))
              sent_mask[o.base[3:0]] = 1'b0;
            if (o.region && o.base == e.base) sent_mask &= ~o.presence;
          end
        stat_recover++;
        if (key_way >= 0) stat_uncontained++;
        check(t.recover && t.uncontained == (key_way >= 0) && s.alloc_valid[0] &&
              t.victim_region == e.region && t.victim_addr == e.base && t.victim_mask == mask &&
              t.victim_owner == '0, $sformatf(
              "%s: recovery of %s shows recover %0d uncontained %0d tracker %0d region %0d addr %h mask %h owner %0d, expected mask %h",
              what, entry_text(e), t.recover, t.uncontained, s.alloc_valid[0], t.victim_region,
              t.victim_addr, t.victim_mask, t.victim_owner, mask));
        check(a.kind == TRK_RECOVER && a.addr == e.base && a.region_lock == e.region &&
              a.rlog == rlog && a.set == SET_W'(set) && a.way_mask == '0 && a.requester == '0 &&
              a.follow == FOLLOW_NONE && !a.expect_compack && a.pending_cores == '1 &&
              a.pending_blocks == sent_mask && int'(a.count) == NUM_CORES, $sformatf(
              "%s: recovery tracker kind %0d addr %h region %0d rlog %0d set %0d ways %h requester %0d follow %0d compack %0d pending %h blocks %h count %0d, expected addr %h region %0d blocks %h",
              what, a.kind, a.addr, a.region_lock, a.rlog, a.set, a.way_mask, a.requester,
              a.follow, a.expect_compack, a.pending_cores, a.pending_blocks, a.count, e.base,
              e.region, sent_mask));
        d.recover = 1;
        d.uncontained = key_way >= 0;
        d.victim = e.base;
        d.recover_tid = int'(s.alloc_tid[0]);
        d.recover_gen = s.alloc_gen[0];
        r.tid = int'(s.alloc_tid[0]);
        r.gen = s.alloc_gen[0];
        r.addr = e.base;
        r.mask = sent_mask;
        r.pending = '1;
        recoveries.push_back(r);

        // A request on the recovered block or region waits for the recovery
        if (!i.flush && (e.region ? stub.same_region(t.req.addr, e.base, rlog) :
                         t.req.addr == e.base))
          check(s.park_wait.kind == WAIT_TRACKER, $sformatf(
                "%s inside the recovered %s parks with wait kind %0d", what, entry_text(e),
                s.park_wait.kind));

        // The record invalidates both ways, with no corrected write-back beside a lost key
        for (int w = 0; w < NUM_WAYS; w++)
        if (changed[w])
          check(s.wr_valid && s.wr_mask[w] && s.wr_entry[w] == '0, $sformatf(
                "%s does not invalidate way %0d", what, w));
        lost_body[set][way] = 1'b0;
        if (key_way >= 0) lost_key[set][key_way] = 1'b0;
        cleared_now_set = set;
        cleared_now = changed;
        cleared_now_keys = key_first;
        if (index >= 0) dir.remove(set, index);
        if (key_way >= 0) check_scrub_only(s, set, changed, what, 0);
        else check_scrub_only(s, set, changed, what, 1);
      end else begin
        stat_recover_short++;
        check(!t.recover && !t.uncontained && !s.alloc_valid[0], $sformatf(
              "%s recovers way %0d with no tracker spare", what, way));
        if (!i.flush)
          check(s.park_wait.kind == WAIT_FREE, $sformatf(
                "%s parks with wait kind %0d with no tracker spare for the recovery", what,
                s.park_wait.kind));
        check(!(s.wr_valid && (s.wr_mask & (first | key_first)) != '0), $sformatf(
              "%s writes a lost way with no tracker spare for the recovery", what));
        check_scrub_only(s, set, '0, what, 1);
      end
      apply_write_record(s, set);
      compare_set(set, what);
    endfunction

    // A lookup of a set with a lost key and no lost body invalidates the lowest lost key and is
    // otherwise decided, parked or stepped as if the way were locked. It writes back no
    // corrected way.
    function int clear_lost_key(lookup_sample_t s, bzd_trace_t t, int set, string what);
      bit [NUM_WAYS-1:0] keys = lost_key[set];
      bit [NUM_WAYS-1:0] first = keys & (~keys + 1'b1);
      int way = 0;
      for (int w = NUM_WAYS - 1; w >= 0; w--) if (first[w]) way = w;
      stat_uncontained++;
      check(t.uncontained && !t.recover && s.wr_valid && s.wr_mask[way] && s.wr_entry[way] == '0,
            $sformatf("%s: lost key of way %0d gives uncontained %0d recover %0d, way written %0d",
                      what, way, t.uncontained, t.recover, s.wr_mask[way]));
      lost_key[set][way] = 1'b0;
      cleared_now_set = set;
      cleared_now = first;
      cleared_now_keys = first;
      return way;
    endfunction

    // A flush step of a set with no uncorrectable way: the lowest valid way that no tracker
    // locks is evicted when a tracker is spare
    function void check_flush(lookup_sample_t s, bzd_trace_t t, int set,
                              bit [NUM_WAYS-1:0] keys, ref decision_t d);
      bit [NUM_WAYS-1:0] valid = '0;
      bit [NUM_WAYS-1:0] open = '0;
      bit [NUM_WAYS-1:0] first;
      bzd_msg_t expected_snoops[$];
      bzd_trk_alloc_t evict_expect;
      string what = $sformatf("flush step of set %0d", set);
      stat_flush_steps++;
      for (int way = 0; way < NUM_WAYS; way++) begin
        valid[way] = shadow[set][way].key.valid && !keys[way];
        open[way] = valid[way] && !stub.locked_between(set, way, cycle - 3, cycle);
      end
      first = open & (~open + 1'b1);
      check(!t.parked && !s.park_valid && !s.alloc_valid[1] && !s.snp_valid[0] && !s.rsp_valid &&
            !s.llc_valid && !s.drop_valid && !s.done_valid && !t.fold && s.ev_lookup.lookup == '0,
            $sformatf("%s parks, folds or sends a message of its own", what));
      check(s.report_valid && s.report_set == set, $sformatf("%s reports nothing", what));
      if (t.evict) begin
        ref_entry_t victim;
        int way;
        stat_flush_evict++;
        if (t.victim_region) victim = region_entry(t.victim_addr, t.victim_owner, t.victim_mask);
        else begin
          int block = dir.find_block(set, t.victim_addr);
          if (block >= 0) victim = dir.sets[set][block];
        end
        way = shadow_way(set, victim);
        check(way >= 0 && first[way], $sformatf(
              "%s evicts %s in way %0d, the lowest open way is %b", what, entry_text(victim),
              way, first));
        check(s.report_result == FLUSH_EVICTED && s.alloc_valid[0] && spare_before, $sformatf(
              "%s evicts with report %0d tracker %0d spare %0d", what, s.report_result,
              s.alloc_valid[0], spare_before));
        expect_eviction(victim, set, s.alloc_tid[0], s.alloc_gen[0], evict_expect,
                        expected_snoops);
        check(s.alloc_data[0].kind == evict_expect.kind && s.alloc_data[0].addr == evict_expect.addr
              && s.alloc_data[0].pending_blocks == evict_expect.pending_blocks
              && s.alloc_data[0].count == evict_expect.count
              && (evict_expect.region_lock || s.alloc_data[0].pending_cores == evict_expect.pending_cores),
              $sformatf("%s: eviction tracker kind %0d addr %h count %0d, expected kind %0d addr %h count %0d",
                        what, s.alloc_data[0].kind, s.alloc_data[0].addr, s.alloc_data[0].count,
                        evict_expect.kind, evict_expect.addr, evict_expect.count));
        check(s.snp_valid[1] == (expected_snoops.size() > 0) &&
              (expected_snoops.size() == 0 || same_msg(s.snp_msg[1], expected_snoops[0])),
              $sformatf("%s: eviction snoop %0d %s", what, s.snp_valid[1], msg_text(s.snp_msg[1])));
        if (way >= 0) begin
          int index = dir.find_entry(set, victim);
          if (index >= 0) dir.remove(set, index);
          check(s.wr_mask[way] && s.wr_entry[way] == '0, $sformatf(
                "%s does not write way %0d invalid", what, way));
          check_scrub_only(s, set, (NUM_WAYS'(1) << way) | (keys & (~keys + 1'b1)), what,
                           (keys == '0) ? 1 : 0);
        end
      end else begin
        check(!s.alloc_valid[0] && !s.snp_valid[1], $sformatf("%s allocates without evicting",
                                                              what));
        check(s.report_result == ((valid == '0) ? FLUSH_EMPTY : FLUSH_RETRY), $sformatf(
              "%s reports %0d with valid ways %b", what, s.report_result, valid));
        check(open == '0 || !spare_before, $sformatf(
              "%s evicts nothing with open ways %b and a tracker spare", what, open));
        check_scrub_only(s, set, keys & (~keys + 1'b1), what, (keys == '0) ? 1 : 0);
      end
      apply_write_record(s, set);
      compare_set(set, what);
    endfunction

    function void check_s5(lookup_sample_t s, bit retiring[NUM_TRACKERS]);
      bzd_trace_t t = s.trace;
      issue_t i;
      int set;
      decision_t d;
      bit [NUM_WAYS-1:0] keys;

      // Every lookup reaches S5 four cycles after it issued
      while (issued.size() > 0 && issued[0].cycle < cycle - 4) begin
        check(0, $sformatf(
              "no trace for %s issued in cycle %0d", req_text(issued[0].req), issued[0].cycle));
        void'(issued.pop_front());
      end
      if (issued.size() > 0 && issued[0].cycle == cycle - 4) begin
        i = issued.pop_front();
        check(t.valid === 1'b1, $sformatf("no trace four cycles after %s issued", req_text(i.req)));
        if (t.valid !== 1'b1) return;
        check(t.req == i.req && t.retried == i.retried, $sformatf(
              "trace shows %s retried %0d, expected %s retried %0d",
              req_text(
                  t.req
              ),
              t.retried,
              req_text(
                  i.req
              ),
              i.retried
              ));
      end else begin
        check(t.valid !== 1'b1, $sformatf(
              "trace of %s without an issue four cycles before", req_text(t.req)));
        check(!s.alloc_valid[0] && !s.alloc_valid[1] && !s.park_valid && !s.done_valid,
              "tracker allocation, park or done without a lookup in S5");
        check(!s.snp_valid[0] && !s.snp_valid[1] && !s.rsp_valid && !s.llc_valid && !s.drop_valid,
              "message without a lookup in S5");
        check(!s.wr_valid || s.wr_mask == '0, "write record without a lookup in S5");
        return;
      end

      set = i.set;
      check(t.set == set, $sformatf("trace set %0d, expected %0d", t.set, set));
      d.cycle = cycle;
      d.req = t.req;
      d.parked = t.parked;
      d.evict = t.evict;
      d.fold = t.fold;
      d.victim = t.victim_addr;
      d.tid = -1;
      d.recover = t.recover;
      d.uncontained = t.uncontained;
      d.lost_way = -1;
      d.recover_tid = -1;

      // The array counts the ways that the records of the two lookups ahead still rewrite. A way
      // with a lost key reads as a lost key whatever its body holds.
      begin
        bit [NUM_WAYS-1:0] seen = lost_ways(set);
        bit [NUM_WAYS-1:0] keys_seen = lost_key.exists(set) ? lost_key[set] : '0;
        for (int ahead = 0; ahead < 2; ahead++)
        if (cleared_set[ahead] == set) begin
          seen |= cleared_ways[ahead];
          keys_seen |= cleared_keys[ahead];
        end
        if (seen != '0) expected_uncorrectable++;
        if (keys_seen != '0 && (seen & ~keys_seen) != '0) expected_second++;
      end

      // A lost body is recovered before anything else
      if (lost_body.exists(set) && lost_body[set] != '0) begin
        check_lost(s, t, i, set, d);
        decisions.push_back(d);
        return;
      end

      // A lost key is invalidated beside the lookup's own work
      keys = lost_key.exists(set) ? lost_key[set] : '0;
      if (keys != '0) begin
        d.lost_way = clear_lost_key(s, t, set, i.flush ? "flush step" : req_text(t.req));
        d.uncontained = 1;
      end else begin
        check(!t.uncontained, $sformatf("trace shows uncontained in set %0d with no lost key",
                                        set));
      end
      check(!t.recover, $sformatf("trace shows recover in set %0d with no lost body", set));
      if (i.flush) begin
        check_flush(s, t, set, keys, d);
        decisions.push_back(d);
        return;
      end

      if (t.parked) begin
        // A park changes nothing and names a real wait
        stat_parks++;
        stat_parks_by_kind[s.park_wait.kind]++;
        d.wait_kind = s.park_wait.kind;
        d.tid = s.park_wait.tid;
        d.gen = s.park_wait.gen;
        check(
            s.park_valid && s.park_req == t.req && s.park_rq_valid == t.retried &&
            (!t.retried || s.park_rq_id == i.rq_id),
            "park does not match the traced lookup");
        check(!s.alloc_valid[0] && !s.alloc_valid[1] && !s.done_valid,
              "parked lookup allocates or completes");
        check(!s.snp_valid[0] && !s.snp_valid[1] && !s.rsp_valid && !s.llc_valid && !s.drop_valid,
              "parked lookup sends a message");
        if (s.park_wait.kind == WAIT_TRACKER)
          check(allocated_gen.exists({s.park_wait.tid, s.park_wait.gen}), $sformatf(
                "park on tracker %0d generation %0d, which was never allocated",
                s.park_wait.tid,
                s.park_wait.gen
                ));
        if (s.park_wait.kind == WAIT_SET)
          check(s.park_wait.set == set, $sformatf(
                "park on set %0d from set %0d", s.park_wait.set, set));
        apply_write_record(s, set);
        compare_set(set, "a park");
      end else begin
        decide_s5(s, t, i, set, d);
      end
      decisions.push_back(d);
    endfunction

    function void decide_s5(lookup_sample_t s, bzd_trace_t t, issue_t i, int set, ref decision_t d);
      outcome_t o;
      bit need_victim;
      bit [TRK_W-1:0] tid0 = s.alloc_tid[0];
      bit [TRK_W-1:0] tid1 = s.alloc_tid[1];
      bit [GEN_W-1:0] gen0 = s.alloc_gen[0];
      bit [GEN_W-1:0] gen1 = s.alloc_gen[1];
      bzd_msg_t expected_snoops[$];
      bzd_msg_t actual_snoops[$];
      bit expect_evict_tracker = 0;
      bzd_trk_alloc_t evict_expect = '0;
      ref_entry_t victim = '0;
      int own_index = -1;

      // Nothing may be decided while a lock or an older retry entry stands
      foreach (stub.trk[k]) begin
        if (!stub.trk[k].active || stub.trk[k].alloc_cycle >= cycle) continue;
        if (!stub.trk[k].data.region_lock && stub.trk[k].data.addr == t.req.addr)
          check(0, $sformatf("%s decided while tracker %0d holds its block", req_text(t.req), k));
        if (stub.trk[k].data.region_lock && stub.same_region(
                t.req.addr, stub.trk[k].data.addr, stub.trk[k].data.rlog
            ))
          check(0, $sformatf("%s decided while tracker %0d holds its region", req_text(t.req), k));
      end
      if (t.retried) own_index = stub.find_id(i.rq_id);
      for (int k = 0; k < ((own_index >= 0) ? own_index : stub.rq.size()); k++)
      if (stub.same_region(stub.rq[k].req.addr, t.req.addr, rlog))
        check(0, $sformatf(
              "%s decided ahead of older retry entry %s", req_text(t.req), req_text(stub.rq[k].req)
              ));

      // Requests for one block are decided in arrival order
      if (i.serial >= 0 && block_order.exists(
              t.req.addr
          ) && block_order[t.req.addr].size() > 0) begin
        check(block_order[t.req.addr][0] == i.serial, $sformatf(
              "%s decided out of arrival order", req_text(t.req)));
        for (int k = 0; k < block_order[t.req.addr].size(); k++) begin
          if (block_order[t.req.addr][k] == i.serial) begin
            block_order[t.req.addr].delete(k);
            break;
          end
        end
      end
      check(s.done_valid == t.retried && (!t.retried || s.done_rq_id == i.rq_id),
            "retry entry not completed exactly when a retried lookup is decided");
      check(!s.park_valid, "decided lookup parks");

      // Classification
      o = dir.decide(t.req);
      check(t.hit == o.hit && t.stale == o.stale && t.demotion == o.demotion, $sformatf(
            "%s: trace hit %0d stale %0d demotion %0d, expected %0d %0d %0d",
            req_text(
                t.req
            ),
            t.hit,
            t.stale,
            t.demotion,
            o.hit,
            o.stale,
            o.demotion
            ));
      if (o.stale) begin
        stale_logs.push_back(t.req);
        stale_log_type.push_back(o.stale_type);
      end

      // Victim: only when the set is full, never locked or touched, folded when it can be
      need_victim = o.need_way && dir.count_after(t.req, o) >= NUM_WAYS;
      if (need_victim) stat_full_sets++;
      if (verbose)
        $display(
            "cycle %0d: decide %s hit %0d evict %0d fold %0d victim region %0d addr %h owner %0d mask %h",
            cycle,
            req_text(
                t.req
            ),
            t.hit,
            t.evict,
            t.fold,
            t.victim_region,
            t.victim_addr,
            t.victim_owner,
            t.victim_mask
        );
      // The trace may flag a fold as an eviction too, since the specification leaves that open
      if (t.fold) t.evict = 0;
      d.evict = t.evict;
      if (t.evict || t.fold) begin
        int victim_index;
        int way;
        int target;
        int target_way = -1;
        bit fold_possible;
        check(need_victim, $sformatf(
              "%s takes a victim with a free way or no new entry", req_text(t.req)));
        if (t.victim_region) victim = region_entry(t.victim_addr, t.victim_owner, t.victim_mask);
        else begin
          int block = dir.find_block(set, t.victim_addr);
          if (block >= 0) victim = dir.sets[set][block];
        end
        victim_index = dir.find_entry(set, victim);
        check(victim_index >= 0, $sformatf(
              "victim %s addr %h owner %0d mask %h is not in the reference",
              t.victim_region ? "region" : "block",
              t.victim_addr,
              t.victim_owner,
              t.victim_mask
              ));
        if (victim_index >= 0) begin
          foreach (o.touched[k])
          check(o.touched[k] != victim_index, $sformatf(
                "victim %s is touched by the decision", entry_text(victim)));
          way = shadow_way(set, victim);
          check(way >= 0 && !way_locked(set, way, cycle), $sformatf(
                "victim %s in way %0d is locked by a tracker", entry_text(victim), way));
          target = dir.fold_target(set, victim_index);
          if (target >= 0) target_way = shadow_way(set, dir.sets[set][target]);
          fold_possible = target >= 0 && target_way >= 0 &&
              !stub.locked_between(set, target_way, cycle - 3, cycle);
          foreach (o.touched[k]) if (o.touched[k] == target) fold_possible = 0;
          if (t.fold) begin
            stat_fold++;
            check(fold_possible, $sformatf("fold of %s is not allowed", entry_text(victim)));
            if (target >= 0) dir.fold(set, target, victim.base);
          end else begin
            stat_evict++;
            check(!fold_possible, $sformatf("%s evicted where it should fold", entry_text(victim)));
            expect_evict_tracker = 1;
            expect_eviction(victim, set, tid1, gen1, evict_expect, expected_snoops);
          end
          d.victim = victim.base;
          if (victim_index >= 0) begin
            int index = dir.find_entry(set, victim);
            if (index >= 0) dir.remove(set, index);
          end
        end
      end else begin
        check(!need_victim, $sformatf(
              "%s needs a victim in a full set and takes none", req_text(t.req)));
      end

      // Messages of the decision, with the trackers it received
      if (o.snp_valid) begin
        o.snp.tracker = tid0;
        o.snp.gen = gen0;
        expected_snoops.push_back(o.snp);
      end
      for (int slot = 0; slot < SNP_SLOTS_PER_LOOKUP; slot++)
      if (s.snp_valid[slot]) actual_snoops.push_back(s.snp_msg[slot]);
      check(actual_snoops.size() == expected_snoops.size(), $sformatf(
            "%s: %0d snoops, expected %0d",
            req_text(
                t.req
            ),
            actual_snoops.size(),
            expected_snoops.size()
            ));
      if (actual_snoops.size() != expected_snoops.size())
        foreach (actual_snoops[m]) $display("  sent %s", msg_text(actual_snoops[m]));
      foreach (expected_snoops[k]) begin
        bit found = 0;
        foreach (actual_snoops[m]) if (same_msg(actual_snoops[m], expected_snoops[k])) found = 1;
        check(found, $sformatf("%s: missing snoop %s", req_text(t.req), msg_text(expected_snoops[k])
              ));
        if (!found) foreach (actual_snoops[m]) $display("  sent %s", msg_text(actual_snoops[m]));
      end
      if (o.rsp.opcode == OP_GRANTM) begin
        o.rsp.tracker = tid0;
        o.rsp.gen = gen0;
      end
      check(s.rsp_valid == o.rsp_valid && (!o.rsp_valid || same_msg(s.rsp_msg, o.rsp)), $sformatf(
            "%s: response %0d %s, expected %0d %s",
            req_text(
                t.req
            ),
            s.rsp_valid,
            msg_text(
                s.rsp_msg
            ),
            o.rsp_valid,
            msg_text(
                o.rsp
            )
            ));
      o.llc.tracker = tid0;
      o.llc.gen = gen0;
      check(s.llc_valid == o.llc_valid && (!o.llc_valid || same_llc(s.llc_cmd, o.llc)), $sformatf(
            "%s: LLC command %0d op %0d addr %h core %0d grant %0d trk %0d, expected %0d op %0d grant %0d trk %0d",
            req_text(
                t.req
            ),
            s.llc_valid,
            s.llc_cmd.op,
            s.llc_cmd.addr,
            s.llc_cmd.core,
            s.llc_cmd.grant,
            s.llc_cmd.tracker,
            o.llc_valid,
            o.llc.op,
            o.llc.grant,
            tid0
            ));
      check(s.drop_valid == o.drop_valid && (!o.drop_valid || s.drop_buf == o.drop_buf), $sformatf(
            "%s: drop %0d, expected %0d", req_text(t.req), s.drop_valid, o.drop_valid));

      // Tracker allocations
      check(
          s.alloc_valid[0] == o.need_tracker, $sformatf(
          "%s: request tracker %0d, expected %0d", req_text(t.req), s.alloc_valid[0], o.need_tracker
          ));
      if (s.alloc_valid[0] && o.need_tracker) begin
        bzd_trk_alloc_t a = s.alloc_data[0];
        d.tid = tid0;
        d.gen = gen0;
        check(
            a.kind == TRK_REQ && a.addr == t.req.addr && !a.region_lock && a.set == set && a.requester == t.req.src &&
            a.txn == t.req.txn && a.follow == o.follow && a.expect_compack && a.pending_cores == o.pending &&
            a.pending_blocks == '0 && a.count == PENDING_W'($countones(
            o.pending
            )) && (o.follow == FOLLOW_NONE || a.grant == o.follow_grant) && a.way_mask != '0,
            $sformatf(
            "%s: request tracker kind %0d addr %h requester %0d follow %0d grant %0d pending %h count %0d ways %h, expected follow %0d grant %0d pending %h",
            req_text(
                t.req
            ),
            a.kind,
            a.addr,
            a.requester,
            a.follow,
            a.grant,
            a.pending_cores,
            a.count,
            a.way_mask,
            o.follow,
            o.follow_grant,
            o.pending
            ));
      end
      check(s.alloc_valid[1] == expect_evict_tracker, $sformatf(
            "%s: eviction tracker %0d, expected %0d",
            req_text(
                t.req
            ),
            s.alloc_valid[1],
            expect_evict_tracker
            ));
      if (s.alloc_valid[1] && !expect_evict_tracker)
        $display(
            "  allocated kind %0d addr %h region %0d pending %h blocks %h count %0d",
            s.alloc_data[1].kind,
            s.alloc_data[1].addr,
            s.alloc_data[1].region_lock,
            s.alloc_data[1].pending_cores,
            s.alloc_data[1].pending_blocks,
            s.alloc_data[1].count
        );
      if (s.alloc_valid[1] && expect_evict_tracker) begin
        bzd_trk_alloc_t a = s.alloc_data[1];
        bit owner_ok = !evict_expect.region_lock || a.requester == evict_expect.requester ||
                     a.pending_cores == evict_expect.pending_cores;
        check(
            a.kind == evict_expect.kind && a.addr == evict_expect.addr && a.region_lock == evict_expect.region_lock &&
            a.set == evict_expect.set && a.pending_blocks == evict_expect.pending_blocks && a.count == evict_expect.count &&
            !a.expect_compack && a.follow == FOLLOW_NONE && owner_ok &&
            (evict_expect.region_lock || a.pending_cores == evict_expect.pending_cores) &&
            (!evict_expect.region_lock || a.rlog == rlog),
            $sformatf(
            "%s: eviction tracker kind %0d addr %h region %0d pending %h blocks %h count %0d requester %0d, expected kind %0d addr %h pending %h blocks %h count %0d",
            req_text(
                t.req
            ),
            a.kind,
            a.addr,
            a.region_lock,
            a.pending_cores,
            a.pending_blocks,
            a.count,
            a.requester,
            evict_expect.kind,
            evict_expect.addr,
            evict_expect.pending_cores,
            evict_expect.pending_blocks,
            evict_expect.count
            ));
      end

      // New state, written through the array's write record
      dir.apply(t.req, o);
      apply_write_record(s, set);
      compare_set(set, req_text(t.req));
    endfunction

    // Paced BackInvs of region victims: owner alone, one pending block each, at the pace
    function void check_pace(lookup_sample_t s);
      int found = -1;
      if (!(s.pace_valid)) return;
      paced_sent++;

      // One BackInv to each core for a recovery, with the whole mask
      foreach (recoveries[k])
      if (recoveries[k].tid == s.pace_msg.tracker && recoveries[k].gen == s.pace_msg.gen) found = k;
      if (found >= 0) begin
        check(s.pace_msg.opcode == OP_BACKINV && $countones(s.pace_msg.targets) == 1 &&
              (s.pace_msg.targets & recoveries[found].pending) != '0 &&
              s.pace_msg.addr == recoveries[found].addr && s.pace_msg.mask == recoveries[found].mask
              && s.pace_msg.dir_inv, $sformatf(
              "recovery BackInv %s, expected one of cores %h addr %h mask %h",
              msg_text(s.pace_msg), recoveries[found].pending, recoveries[found].addr,
              recoveries[found].mask));
        recoveries[found].pending &= ~s.pace_msg.targets;
        if (recoveries[found].pending == '0) recoveries.delete(found);
        return;
      end
      foreach (paced[k])
      if (paced[k].tid == s.pace_msg.tracker && paced[k].gen == s.pace_msg.gen) found = k;
      check(found >= 0, $sformatf(
            "paced BackInv for tracker %0d generation %0d, which evicts no region",
            s.pace_msg.tracker,
            s.pace_msg.gen
            ));
      if (found < 0) return;
      check(
          s.pace_msg.opcode == OP_BACKINV && s.pace_msg.targets == (NUM_CORES'(1) << paced[found].owner) &&
          s.pace_msg.addr == paced[found].base && $countones(
          s.pace_msg.mask
          ) == 1 && (s.pace_msg.mask & paced[found].pending) != 0 && s.pace_msg.dir_inv, $sformatf(
          "paced BackInv %s, expected owner %0d addr %h blocks %h",
          msg_text(
              s.pace_msg
          ),
          paced[found].owner,
          paced[found].base,
          paced[found].pending
          ));
      check(cycle - paced[found].last_cycle >= ((s.pace_interval == 0) ? 1 : int'(s.pace_interval)),
            $sformatf(
            "paced BackInvs of tracker %0d %0d cycles apart",
            s.pace_msg.tracker,
            cycle - paced[found].last_cycle
            ));
      paced[found].pending &= ~s.pace_msg.mask;
      paced[found].last_cycle = cycle;
      if (paced[found].pending == '0) paced.delete(found);
    endfunction

    // The array's ECC record of the lookup in S4 names a way where the testbench placed an error of
    // its type. A corrected or lost body names the entry that the way held, a lost key the set.
    function void check_array_log(lookup_sample_t s);
      bzd_elog_t r = s.array_log;
      int set = -1;
      int way = int'(r.way);
      ecc_mark_t m;
      bit ok;
      if (s.array_log_second)
        check(s.array_log_valid && r.etype == ELOG_UE_KEY, $sformatf(
              "second error flagged with record valid %0d type %0d, expected a lost key record",
              s.array_log_valid, r.etype));
      if (!s.array_log_valid) return;
      ecc_records++;
      foreach (issued[k]) if (issued[k].cycle == cycle - 3) set = int'(issued[k].set);
      check(set >= 0, "ECC record with no lookup in S4");
      if (set < 0) return;
      if (!ecc_marks.exists(set) || !ecc_marks[set].exists(way)) begin
        check(0, $sformatf("ECC record type %0d names way %0d of set %0d, where no error was placed",
                           r.etype, way, set));
        return;
      end
      m = ecc_marks[set][way];
      case (r.etype)
        ELOG_UE_KEY: ok = m.etype == ELOG_UE_KEY && !r.region && r.addr == BADDR_W'(set);
        ELOG_UE_BODY, ELOG_CORRECTED:
        ok = m.etype == int'(r.etype) && r.region == (m.valid && m.e.region) &&
            (!m.valid || r.addr == m.e.base);
        default: ok = 0;
      endcase
      ok = ok && r.source == '0;
      check(ok, $sformatf(
            "ECC record type %0d source %0d way %0d region %0d addr %h in set %0d, placed type %0d on %s",
            r.etype, r.source, way, r.region, r.addr, set, m.etype,
            m.valid ? entry_text(m.e) : "an invalid way"));
      if (ok) ecc_named[set][way]++;
      if (ok && !m.valid && r.etype != ELOG_UE_KEY) ecc_records_unnamed++;
    endfunction

    // Records that named a way since its error was placed
    function int named(int set, int way);
      if (!ecc_named.exists(set) || !ecc_named[set].exists(way)) return 0;
      return ecc_named[set][way];
    endfunction

    // Event counts of the lookup, and stale records in the error log
    function void count_events(lookup_sample_t s);
      check_array_log(s);
      ev_totals["lookup"] += int'(s.ev_lookup.lookup);
      ev_totals["region_hit"] += int'(s.ev_lookup.region_hit);
      ev_totals["demotion"] += int'(s.ev_lookup.demotion);
      ev_totals["merge"] += int'(s.ev_lookup.merge);
      ev_totals["stale"] += int'(s.ev_lookup.stale);
      ev_totals["corrected"] += int'(s.ev_array.corrected);
      ev_totals["uncorrectable"] += int'(s.ev_array.uncorrectable);
      ev_totals["array_log"] += int'(s.array_log_valid);
      ev_totals["array_second"] += int'(s.array_log_second);
      ev_totals["evict"] += int'(s.ev_evict.lookup) + int'(s.ev_evict.merge) + int'(s.ev_evict.dir_inv) +
                          int'(s.evict_log_valid);
      if (s.lookup_log_valid) begin
        if (stale_logs.size() == 0) begin
          check(0, $sformatf("error log record type %0d with no stale decision", s.lookup_log.etype
                ));
        end else begin
          bzd_req_t r = stale_logs.pop_front();
          int etype = stale_log_type.pop_front();
          check(
              s.lookup_log.etype == etype && s.lookup_log.source == NODE_W'(r.src) && s.lookup_log.addr == r.addr,
              $sformatf(
              "error log type %0d source %0d addr %h, expected type %0d source %0d addr %h",
              s.lookup_log.etype,
              s.lookup_log.source,
              s.lookup_log.addr,
              etype,
              r.src,
              r.addr
              ));
        end
      end
    endfunction

    function void compare_macros(
        string what, ref logic [WAY_WORD_W-1:0] dump_words[NUM_WAYS][NUM_BANKS][ROWS_PER_BANK]);
      int mismatches = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int row = 0; row < ROWS_PER_BANK; row++) begin
          int set = bank_set(bank, row);
          ref_entry_t entries[$];
          ref_entry_t expected[$];
          for (int way = 0; way < NUM_WAYS; way++) begin
            logic [WAY_WORD_W-1:0] word = dump_words[way][bank][row];
            bzd_entry_t e;
            e.key.valid = word[26];
            e.key.fmt = word[25];
            e.key.tag = word[24:0];
            e.body.vec = word[195:68];
            e.body.state = word[196];
            if (word[26:0] != word[60:34] && mismatches < 5) begin
              check(0, $sformatf("set %0d way %0d: key copies differ", set, way));
              mismatches++;
            end
            if (e.key.valid) entries.push_back(from_array(e, SET_W'(set), home, rlog, hash));
          end
          if (dir.sets.exists(set)) expected = dir.sets[set];
          if (!same_entries(entries, expected)) begin
            if (mismatches < 5) begin
              check(0, $sformatf("%s: macros of set %0d differ from the reference", what, set));
              show_set(set, "macros");
            end
            mismatches++;
          end
          checks++;
        end
      end
      $display("cycle %0d: %s: macro read-back of 1024 sets, %0d differ", cycle, what, mismatches);
    endfunction

    // Helpers for the test flow
    function bit quiet(int queued);
      return queued == 0 && issued.size() == 0 && stub.rq.size() == 0;
    endfunction

    function void report_stuck(int queued);
      check(0, $sformatf(
            "requests not decided: %0d queued, %0d in flight, %0d parked",
            queued,
            issued.size(),
            stub.rq.size()
            ));
    endfunction

    function void release_trackers(int now);
      stub.hold_all = 0;
      foreach (stub.trk[i]) if (stub.trk[i].active) stub.trk[i].retire_cycle = now + 1;
    endfunction

    function void final_counts();
      check(paced.size() == 0, $sformatf("%0d region victims still owe paced BackInvs", paced.size()
            ));
      check(recoveries.size() == 0, $sformatf("%0d recoveries still owe BackInvs",
                                              recoveries.size()));
      check(stale_logs.size() == 0, $sformatf("%0d stale decisions never logged", stale_logs.size()
            ));
      check(ev_totals["stale"] == dir.stat_stale, $sformatf(
            "stale events %0d, expected %0d", ev_totals["stale"], dir.stat_stale));
      check(ev_totals["demotion"] == dir.stat_demotion, $sformatf(
            "demotion events %0d, expected %0d", ev_totals["demotion"], dir.stat_demotion));
      check(ev_totals["merge"] == stat_fold, $sformatf(
            "merge events %0d, expected %0d", ev_totals["merge"], stat_fold));
      check(ev_totals["region_hit"] == dir.stat_region_hit, $sformatf(
            "region hit events %0d, expected %0d", ev_totals["region_hit"], dir.stat_region_hit));
      check(
          ev_totals["lookup"] >= dir.stat_decided && ev_totals["lookup"] <= dir.stat_decided + stat_parks,
          $sformatf(
          "lookup events %0d, decided %0d, parked %0d",
          ev_totals["lookup"],
          dir.stat_decided,
          stat_parks
          ));
      check(ev_totals["corrected"] >= injected + expected_corrected &&
            ev_totals["corrected"] <= 3 * injected + expected_corrected, $sformatf(
            "%0d corrected errors counted, expected %0d for the corrected-ways case and %0d to %0d for %0d injected",
            ev_totals["corrected"],
            expected_corrected,
            injected,
            3 * injected,
            injected
            ));
      check(ev_totals["uncorrectable"] == expected_uncorrectable, $sformatf(
            "%0d uncorrectable errors counted, expected %0d", ev_totals["uncorrectable"],
            expected_uncorrectable));
      check(ev_totals["array_log"] >= ev_totals["corrected"] &&
            ev_totals["array_log"] >= ev_totals["uncorrectable"] &&
            ev_totals["array_log"] <= ev_totals["corrected"] + ev_totals["uncorrectable"],
            $sformatf(
            "the array logs %0d records for %0d corrected and %0d uncorrectable lookups",
            ev_totals["array_log"], ev_totals["corrected"], ev_totals["uncorrectable"]));
      check(ev_totals["array_second"] == expected_second, $sformatf(
            "the array flags %0d lost key records as a second error, expected %0d for lookups that read a lost key and a lost body",
            ev_totals["array_second"], expected_second));
      check(ev_totals["evict"] == 0, "the eviction unit counts events");
      $display("ECC records: %0d checked, %0d corrections or lost bodies in a way with no valid entry (address not checked), %0d with a second error",
               ecc_records, ecc_records_unnamed, ev_totals["array_second"]);
      $display(
          "parks by wait kind: tracker %0d, set %0d, free %0d, none %0d; full-set decisions %0d; paced BackInvs %0d",
          stat_parks_by_kind[WAIT_TRACKER], stat_parks_by_kind[WAIT_SET],
          stat_parks_by_kind[WAIT_FREE], stat_parks_by_kind[WAIT_NONE], stat_full_sets, paced_sent);
      $display(
          "uncorrectable ways: %0d recovered, %0d invalidated with a lost key, %0d left for want of a tracker; flush steps %0d, flush evictions %0d",
          stat_recover, stat_uncontained, stat_recover_short, stat_flush_steps, stat_flush_evict);
    endfunction

  endclass

  // Out-of-line helpers for the case code. Each takes what it reads as arguments and is kept
  // out of line, because Verilator otherwise copies it into every call of the one coroutine
  // that runs the cases, and that coroutine then takes most of the build.

  // Block address of block `index` of region `region` in set `set`
  function automatic bit [BADDR_W-1:0] region_block_addr(bit [HOME_W-1:0] home, bit [RLOG_W-1:0] rlog, bit hash,
                                                         bit [SET_W-1:0] set, int region, int index);
    bit [TAG_W-1:0] tag;
    /*verilator no_inline_task*/
    tag = (TAG_W'(region + 1) << rlog) | TAG_W'(index & ((1 << rlog) - 1));
    return bzd_unmap(tag, set, home, rlog, hash);
  endfunction

  function automatic bzd_req_t serial_req(bzd_opcode_e opcode, int src, bit [BADDR_W-1:0] addr, int serial);
    bzd_req_t r;
    /*verilator no_inline_task*/
    r.opcode = opcode;
    r.src = CORE_W'(src);
    r.txn = TXN_W'(serial);
    r.buf_id = BUF_W'(serial >> 8);
    r.addr = addr;
    return r;
  endfunction

  // Decisions of one request, the first, the last and the recovery
  function automatic decision_t first_decision(bzd_lookup_board board, bzd_req_t r);
    decision_t none;
    /*verilator no_inline_task*/
    none.cycle = -1;
    foreach (board.decisions[k]) if (board.decisions[k].req == r) return board.decisions[k];
    return none;
  endfunction

  function automatic decision_t last_decision(bzd_lookup_board board, bzd_req_t r);
    decision_t none;
    /*verilator no_inline_task*/
    none.cycle = -1;
    for (int k = board.decisions.size() - 1; k >= 0; k--)
    if (board.decisions[k].req == r) return board.decisions[k];
    return none;
  endfunction

  function automatic decision_t recovery_decision(bzd_lookup_board board, bzd_req_t r);
    decision_t none;
    /*verilator no_inline_task*/
    none.cycle = -1;
    foreach (board.decisions[k])
    if (board.decisions[k].req == r && (board.decisions[k].recover || board.decisions[k].uncontained))
      return board.decisions[k];
    return none;
  endfunction

endpackage
