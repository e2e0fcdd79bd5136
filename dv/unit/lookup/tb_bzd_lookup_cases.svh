// Lookup directed hazard cases, random traffic and the final read-back

task automatic wait_init();
  int walk = 0;
  @(negedge clk);
  while (ctl.init_busy === 1'b1 && walk < 1000) begin
    @(negedge clk);
    walk++;
  end
  check(walk >= 255 && walk <= 257, $sformatf("reset walk took %0d cycles, expected 256", walk));
  $display("cycle %0d: reset walk done after %0d cycles", cycle, walk);
endtask

function automatic void push_request(bzd_req_t r, int earliest);
  /*verilator no_inline_task*/
  pending_req_t p;
  p.req = r;
  p.earliest = earliest;
  request_queue.push_back(p);
endfunction

// Send one request and wait until it has issued
task automatic send(bzd_req_t r);
  /*verilator no_inline_task*/
  int waited = 0;
  push_request(r, cycle + 1);
  while (!issue_cycle_of.exists(
      r
  ) && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  check(issue_cycle_of.exists(r), $sformatf("%s never issued", req_text(r)));
endtask

// Wait until every request has been decided
task automatic wait_quiet(int limit = 20000);
  /*verilator no_inline_task*/
  int waited = 0;
  while (!board.quiet(
      request_queue.size()
  ) && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= limit) board.report_stuck(request_queue.size());
endtask

task automatic settle();
  /*verilator no_inline_task*/
  int waited = 0;
  board.release_trackers(cycle);
  wait_quiet();
  board.release_trackers(cycle);
  while (board.stub.free_count() != NUM_TRACKERS && waited < 1000) begin
    @(negedge clk);
    waited++;
  end
  repeat (4) @(negedge clk);
endtask

function automatic decision_t last_decision_of(bzd_req_t r);
  return last_decision(board, r);
endfunction

function automatic decision_t first_decision_of(bzd_req_t r);
  return first_decision(board, r);
endfunction

// Send two requests a fixed number of cycles apart and check the gap was met
task automatic send_pair(bzd_req_t first, bzd_req_t second, int gap, string what);
  /*verilator no_inline_task*/
  int start = cycle + 2;
  push_request(first, start);
  push_request(second, start + gap);
  repeat (gap + 8) @(negedge clk);
  check(issue_cycle_of.exists(first) && issue_cycle_of.exists(second
        ) && issue_cycle_of[second] - issue_cycle_of[first] == gap, $sformatf(
        "%s: requests did not issue %0d cycles apart", what, gap));
endtask

// -------------------------------------------------------------------------------------------
// Directed hazard cases

task automatic case_extension_then_put(int gap, bit [SET_W-1:0] set);
  bzd_req_t put;
  send(make_req(OP_GETS, 4, block_addr(set, 0, 0)));
  settle();
  put = make_req((gap % 2) ? OP_PUTE : OP_PUTM, 4, block_addr(set, 0, 0));
  send_pair(make_req(OP_GETS, 4, block_addr(set, 0, 1)), put, gap, "extension then Put");
  settle();
  check(board.dir.find_region_owner(set, block_addr(set, 0, 1), 7'd4
        ) >= 0 && board.dir.find_region_bit(set, block_addr(set, 0, 0)) < 0,
        "extension then Put left the wrong region entry");
endtask

task automatic case_two_misses(int gap, bit [SET_W-1:0] set);
  for (int region = 0; region < NUM_WAYS - 2; region++)
    push_request(make_req(OP_GETS, 10 + region, block_addr(set, region, 0)), 0);
  settle();
  send_pair(make_req(OP_GETS, 30, block_addr(set, 14, 0)), make_req(
            OP_GETM, 31, block_addr(set, 15, 0)), gap, "two misses");
  settle();
  check(board.dir.count(set) == NUM_WAYS, $sformatf(
        "two misses left %0d entries in set %0d", board.dir.count(set), set));
endtask

task automatic case_getm_then_gets(int gap, bit [SET_W-1:0] set);
  bzd_req_t  getm = make_req(OP_GETM, 1, block_addr(set, 2, 3));
  bzd_req_t  gets = make_req(OP_GETS, 2, block_addr(set, 2, 3));
  decision_t first;
  decision_t second;
  board.stub.hold_all = 1;
  send_pair(getm, gets, gap, "GetM then GetS");
  first  = first_decision_of(getm);
  second = first_decision_of(gets);
  check(
      first.cycle >= 0 && !first.parked && second.cycle >= 0 && second.parked && second.wait_kind == WAIT_TRACKER &&
        second.tid == first.tid && second.gen == first.gen,
      $sformatf("GetS %0d cycles behind a GetM did not park on its tracker", gap));
  settle();
  check(last_decision_of(gets).cycle >= 0 && !last_decision_of(gets).parked,
        "GetS never decided after the GetM");
endtask

// Fill a set with region entries of distinct owners
task automatic fill_set(bit [SET_W-1:0] set, int first_region, int count, int first_core);
  /*verilator no_inline_task*/
  for (int k = 0; k < count; k++)
    push_request(make_req(OP_GETS, first_core + k, block_addr(set, first_region + k, 0)), 0);
  settle();
endtask

// Lock entries by extending them with trackers that do not retire
task automatic lock_regions(bit [SET_W-1:0] set, int first_region, int count, int first_core);
  /*verilator no_inline_task*/
  board.stub.hold_all = 1;
  for (int k = 0; k < count; k++)
    push_request(make_req(OP_GETS, first_core + k, block_addr(set, first_region + k, 1)), 0);
  wait_quiet();
endtask

task automatic case_fold_then_lookup(int gap, bit [SET_W-1:0] set);
  bzd_req_t  miss = make_req(OP_GETS, 30, block_addr(set, 15, 0));
  bzd_req_t  probe = make_req(OP_GETS, 40, block_addr(set, 0, 0));
  decision_t d;
  if (mode_rlog == 0 || !mode_lazy) return;

  // Block entry EM{3} and region entry {3} of one region
  send(make_req(OP_GETS, 1, block_addr(set, 0, 0)));
  settle();
  send(make_req(OP_GETS, 2, block_addr(set, 0, 0)));
  settle();
  send(make_req(OP_GETM, 3, block_addr(set, 0, 0)));
  settle();
  send(make_req(OP_GETS, 3, block_addr(set, 0, 1)));
  settle();

  // Fill and lock the rest, then touch the region entry last so the block is the LRU victim
  fill_set(set, 1, NUM_WAYS - 2, 10);
  lock_regions(set, 1, NUM_WAYS - 2, 10);
  send(make_req(OP_GETS, 3, block_addr(set, 0, 2)));
  wait_quiet();
  foreach (board.stub.trk[i])
    if (board.stub.trk[i].active && board.stub.trk[i].data.requester == 3 && board.stub.trk[i].data.addr == block_addr(
            set, 0, 2
        ))
      board.stub.trk[i].retire_cycle = cycle + 1;
  repeat (4) @(negedge clk);

  // Miss that folds the block, then a lookup of the folded block
  send_pair(miss, probe, gap, "fold then lookup");
  d = first_decision_of(miss);
  check(d.cycle >= 0 && !d.parked && d.fold && d.victim == block_addr(set, 0, 0), $sformatf(
        "fold case at gap %0d not reached: the miss %s",
        gap,
        (d.cycle < 0) ? "was not traced" : d.parked ? "parked" : d.fold ? "folded another block" :
                  "evicted instead"
        ));
  settle();
endtask

// Build a region entry {3} with blocks 1 to 3 and EM{3} block entries of the same region at the
// given indices, lock the rest of the set and touch the region entry last
task automatic fold_set(bit [SET_W-1:0] set, int blocks[$]);
  send(make_req(OP_GETS, 3, block_addr(set, 0, 1)));
  settle();
  foreach (blocks[k]) begin
    send(make_req(OP_GETS, 1, block_addr(set, 0, blocks[k])));
    settle();
    send(make_req(OP_GETS, 2, block_addr(set, 0, blocks[k])));
    settle();
    send(make_req(OP_GETM, 3, block_addr(set, 0, blocks[k])));
    settle();
  end
  send(make_req(OP_GETS, 3, block_addr(set, 0, 2)));
  settle();
  fill_set(set, 1, NUM_WAYS - 1 - blocks.size(), 10);
  lock_regions(set, 1, NUM_WAYS - 1 - blocks.size(), 10);
  send(make_req(OP_GETS, 3, block_addr(set, 0, 3)));
  wait_quiet();
  foreach (board.stub.trk[i])
    if (board.stub.trk[i].active && board.stub.trk[i].data.addr == block_addr(set, 0, 3))
      board.stub.trk[i].retire_cycle = cycle + 1;
  repeat (4) @(negedge clk);
endtask

function automatic string fold_outcome(decision_t d);
  if (d.cycle < 0) return "was not traced";
  if (d.parked) return "parked";
  if (d.fold) return $sformatf("folded %h", d.victim);
  if (d.evict) return $sformatf("evicted %h", d.victim);
  return "took no victim";
endfunction

// Flip a sharer bit in the body of the block entry EM{3} at `index`, which the next lookup of
// the set corrects and writes back
task automatic inject_body_error(bit [SET_W-1:0] set, int index);
  bit [7:0] row = set[9:2];
  ref_entry_t victim = block_entry(block_addr(set, 0, index), 1'b1, NUM_CORES'(1) << 3);
  inject_way = board.shadow_way(set, victim);
  check(inject_way >= 0, $sformatf("no way holds %s", entry_text(victim)));
  inject_bank = int'(set[1:0] ^ row[1:0] ^ row[3:2] ^ row[5:4] ^ row[7:6]);
  inject_row  = int'(row);
  inject_bit  = 68 + 100;
  ->inject_now;
  #1;
  board.injected++;
  board.mark_ecc(set, inject_way, ELOG_CORRECTED);
endtask

// A decision one or two cycles ahead of a miss changes the fold target or the victim of the miss.
// The miss must still fold its victim, an EM block of the target's owner, and send no BackInv.
//   put: the owner's PutE clears another block of the target region entry
//   fold: an earlier miss folds another block of the owner into the same target
//   ecc: a stale Put of the set writes the victim back after a corrected error
task automatic case_fold_after_change(int gap, bit [SET_W-1:0] set, string kind);
  bzd_req_t first;
  bzd_req_t miss = make_req(OP_GETS, 41, block_addr(set, 21, 0));
  decision_t d;
  int blocks[$];
  if (mode_rlog == 0 || !mode_lazy) return;
  blocks = (kind == "fold") ? '{0, 4} : '{0};
  fold_set(set, blocks);
  case (kind)
    "put":  first = make_req(OP_PUTE, 3, block_addr(set, 0, 1));
    "fold": first = make_req(OP_GETS, 40, block_addr(set, 20, 0));
    default: begin
      first = make_req(OP_PUTS, 60, block_addr(set, 0, 6));
      inject_body_error(set, 0);
    end
  endcase

  send_pair(first, miss, gap, {"fold after ", kind});
  if (kind == "fold") begin
    d = first_decision_of(first);
    check(d.cycle >= 0 && !d.parked && d.fold, $sformatf(
          "fold after fold at gap %0d not reached: the first miss %s", gap, fold_outcome(d)));
  end
  d = first_decision_of(miss);
  check(d.cycle >= 0 && !d.parked && d.fold && !d.evict && d.victim inside {block_addr(set, 0, 0
        ), block_addr(set, 0, 4)}, $sformatf(
        "fold after %s at gap %0d: the miss %s, expected a fold of an EM{3} block",
        kind,
        gap,
        fold_outcome(
            d
        )
        ));
  settle();
endtask

task automatic case_miss_then_miss(int gap, bit [SET_W-1:0] set);
  bzd_req_t  first = make_req(OP_GETS, 40, block_addr(set, 20, 0));
  bzd_req_t  second = make_req(OP_GETS, 41, block_addr(set, 21, 0));
  decision_t d1;
  decision_t d2;
  fill_set(set, 0, NUM_WAYS, 10);
  lock_regions(set, 0, NUM_WAYS - 2, 10);
  send_pair(first, second, gap, "miss then miss");
  repeat (6) @(negedge clk);
  d1 = first_decision_of(first);
  d2 = first_decision_of(second);
  check(d1.cycle >= 0 && !d1.parked && d1.evict, $sformatf(
        "first miss at gap %0d did not evict", gap));
  check(d2.cycle >= 0 && !d2.parked && d2.evict && d2.victim != d1.victim, $sformatf(
        "second miss at gap %0d did not evict the other free entry", gap));
  settle();
endtask

// Back-to-back lookups to one set, and a stream over one bank
task automatic measure_rate(bzd_req_t stream[$], string what, real minimum);
  int  first = NEVER;
  int  last = 0;
  real rate;
  foreach (stream[k]) push_request(stream[k], cycle + 1);
  wait_quiet();
  foreach (stream[k]) begin
    if (issue_cycle_of.exists(stream[k])) begin
      if (issue_cycle_of[stream[k]] < first) first = issue_cycle_of[stream[k]];
      if (issue_cycle_of[stream[k]] > last) last = issue_cycle_of[stream[k]];
    end
  end
  rate = real'(stream.size()) / real'(last - first + 1);
  $display("cycle %0d: %s: %0d lookups in %0d cycles, %.2f per cycle", cycle, what, stream.size(),
           last - first + 1, rate);
  check(rate >= minimum, $sformatf(
        "%s: %.2f lookups per cycle, expected at least %.2f", what, rate, minimum));
  settle();
endtask

task automatic case_rates();
  bzd_req_t stream[$];
  for (int k = 0; k < 32; k++)
    stream.push_back(make_req(OP_GETS, 5, block_addr(10'd900, k / 8, k % 8)));
  measure_rate(stream, "back-to-back lookups to one set", 1.0);
  stream.delete();
  for (int row = 1; row <= 48; row++)
    stream.push_back(make_req(OP_GETS, 6, block_addr(bank_set(1, row), 30, 0)));
  board.min_wb_free = WB_DEPTH;
  measure_rate(stream, "stream over one bank", 0.45);
  $display("cycle %0d: fewest free write slots in a bank during the stream: %0d", cycle,
           board.min_wb_free);
  // At half rate an issue has two lookups in flight and needs three free slots, and its read
  // stops the drain in the cycle of the older capture, so the filled buffer bottoms out at two.
  check(board.min_wb_free == 2, $sformatf(
        "fewest free write slots during the one-bank stream %0d, expected 2",
        board.min_wb_free));
endtask

// Issue hold with the retry queue nearly full and then full
task automatic case_retry_queue_hold();
  bit [BADDR_W-1:0] hot = block_addr(10'd700, 0, 0);
  bzd_req_t stream[$];
  int start;
  int issued_while_full = 0;
  board.stub.hold_all = 1;
  send(make_req(OP_GETM, 1, hot));
  for (int core = 2; core < RETRY_DEPTH; core++) push_request(make_req(OP_GETS, core, hot), 0);
  wait_quiet_issue();
  check(board.stub.rq.size() == RETRY_DEPTH - 2, $sformatf(
        "%0d entries parked behind the held GetM, expected 30", board.stub.rq.size()));

  // New requests issue only while they cannot overflow the queue
  for (int k = 0; k < 24; k++)
    push_request(make_req(OP_GETS, 50, block_addr(10'd701 + k % 3, k / 3, 0)), 0);
  start = cycle;
  while (request_queue.size() > 0 && cycle - start < 2000) @(negedge clk);
  $display("cycle %0d: 24 lookups beside a nearly full retry queue took %0d cycles", cycle,
           cycle - start);
  for (int core = 32; core < 34; core++) push_request(make_req(OP_GETS, core, hot), 0);
  wait_quiet_issue();
  check(board.stub.rq.size() == RETRY_DEPTH, $sformatf(
        "retry queue holds %0d entries, expected 32", board.stub.rq.size()));
  push_request(make_req(OP_GETS, 51, block_addr(10'd705, 0, 0)), 0);
  repeat (40) begin
    @(negedge clk);
    if (req.valid && req.ready) issued_while_full++;
  end
  check(issued_while_full == 0, "a new request issued with the retry queue full");
  settle();
endtask

// Two corrected ways in one set. A lookup offers one corrected way for
// write-back, so the lower way is written back by the first lookup and the
// other by the next one. The final read-back compares the raw macro bits.
localparam int CORRECTED_BANK = 2;
localparam int CORRECTED_ROW = 200;
localparam int CORRECTED_BIT = 150;

task automatic record_set_writes(bit [SET_W-1:0] set, bzd_req_t r,
                                 output bit [NUM_WAYS-1:0] written);
  int waited = 0;
  written = '0;
  push_request(r, cycle + 1);
  while (!(issue_cycle_of.exists(
      r
  ) && cycle > issue_cycle_of[r] + 8) && waited < 200) begin
    @(negedge clk);
    #4;
    if (arr.wr_valid && arr.wr_set == set) written = written | arr.wr_mask;
    waited++;
  end
  check(issue_cycle_of.exists(r), $sformatf("%s never issued", req_text(r)));
  settle();
endtask

task automatic case_corrected_ways();
  bit [SET_W-1:0] set = bank_set(CORRECTED_BANK, CORRECTED_ROW);
  bit [NUM_WAYS-1:0] first_writes;
  bit [NUM_WAYS-1:0] second_writes;
  fill_set(set, 0, 2, 60);
  while (arr.wb_free[0] != WB_CNT_W'(WB_DEPTH)) @(negedge clk);
  u_dirarray.gen_way[0].u_way.gen_bank[CORRECTED_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.inject_flip(
      CORRECTED_ROW, CORRECTED_BIT);
  u_dirarray.gen_way[1].u_way.gen_bank[CORRECTED_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.inject_flip(
      CORRECTED_ROW, CORRECTED_BIT);
  board.mark_ecc(set, 0, ELOG_CORRECTED);
  board.mark_ecc(set, 1, ELOG_CORRECTED);
  $display("cycle %0d: corrected errors in ways 0 and 1 of set %0d", cycle, set);

  // Each lookup counts one corrected event and one log record
  board.expected_corrected += 2;
  record_set_writes(set, make_req(OP_GETS, 62, block_addr(set, 2, 0)), first_writes);
  record_set_writes(set, make_req(OP_GETS, 63, block_addr(set, 3, 0)), second_writes);
  $display("cycle %0d: ways written by the two lookups: %b, %b", cycle, first_writes,
           second_writes);
  check(first_writes[0] && !first_writes[1], $sformatf(
        "first lookup wrote ways %b, expected way 0 and not way 1", first_writes));
  check(second_writes[1], $sformatf("second lookup wrote ways %b, expected way 1", second_writes));
  check(board.named(set, 0) == 1 && board.named(set, 1) == 1, $sformatf(
        "corrected ways: %0d and %0d records named ways 0 and 1, expected one each",
        board.named(set, 0), board.named(set, 1)));
endtask

// Flip one body bit of the way that holds a reference entry of the set. The
// write buffer must be empty, or a buffered record would cover the flip.
task automatic flip_entry(bit [SET_W-1:0] set, ref_entry_t e);
  bit [7:0] row = set[9:2];
  while (arr.wb_free[0] != WB_CNT_W'(WB_DEPTH)) @(negedge clk);
  inject_way = board.shadow_way(set, e);
  check(inject_way >= 0, $sformatf("no way holds %s", entry_text(e)));
  inject_bank = int'(set[1:0] ^ row[1:0] ^ row[3:2] ^ row[5:4] ^ row[7:6]);
  inject_row  = int'(row);
  inject_bit  = 68 + 100;
  ->inject_now;
  #1;
  board.injected++;
  board.mark_ecc(set, inject_way, ELOG_CORRECTED);
  $display("cycle %0d: corrected error in way %0d of set %0d, %s", cycle, inject_way, set,
           entry_text(e));
endtask

// A decision D writes an entry with a corrected error, and a lookup L of the
// same set issues one or two cycles later, before D's record reaches the
// buffer. L reads the flip and reports the way as corrected. Its write-back
// must not replace D's entry with the one read from the macro.
//   extension: D extends the region entry of core 4 by block 1
//   fold: D is a miss that folds an EM{3} block into the region entry of core 3
//   sharer: D adds core 5 to the block entry S{1, 2}
task automatic case_scrub_behind_decision(int gap, bit [SET_W-1:0] set, string kind);
  bzd_req_t first;
  bzd_req_t second = make_req(OP_PUTS, 9, block_addr(set, 25, 0));
  ref_entry_t target;
  decision_t d;
  int index;
  int corrected_before;
  if (mode_rlog == 0 || (kind == "fold" && !mode_lazy)) return;

  // Build the entry that D writes
  case (kind)
    "extension": begin
      send(make_req(OP_GETS, 4, block_addr(set, 0, 0)));
      settle();
      index = board.dir.find_region_owner(set, block_addr(set, 0, 0), 7'd4);
      first = make_req(OP_GETS, 4, block_addr(set, 0, 1));
    end
    "fold": begin
      fold_set(set, '{0});
      index = board.dir.find_region_owner(set, block_addr(set, 0, 1), 7'd3);
      first = make_req(OP_GETS, 41, block_addr(set, 21, 0));
    end
    default: begin
      send(make_req(OP_GETS, 1, block_addr(set, 0, 0)));
      settle();
      send(make_req(OP_GETS, 2, block_addr(set, 0, 0)));
      settle();
      index = -1;
      foreach (board.dir.sets[set][k])
        if (!board.dir.sets[set][k].region && board.dir.sets[set][k].base == block_addr(set, 0, 0))
          index = k;
      first = make_req(OP_GETS, 5, block_addr(set, 0, 0));
    end
  endcase
  check(index >= 0, $sformatf("scrub behind %s at gap %0d: no entry to corrupt", kind, gap));
  if (index < 0) return;
  target = board.dir.sets[set][index];
  flip_entry(set, target);

  // D, then L, then the read-back of the macros
  corrected_before = board.ev_totals["corrected"];
  send_pair(first, second, gap, {"scrub behind ", kind});
  d = first_decision_of(first);
  check(d.cycle >= 0 && !d.parked && (kind != "fold" || d.fold), $sformatf(
        "scrub behind %s at gap %0d: D %s", kind, gap, fold_outcome(d)));
  settle();
  check(board.ev_totals["corrected"] - corrected_before == 2, $sformatf(
        "scrub behind %s at gap %0d: %0d corrected events, expected one each for D and L",
        kind, gap, board.ev_totals["corrected"] - corrected_before));
  dump_compare($sformatf("scrub behind %s at gap %0d", kind, gap));
endtask

// E and D write the same way of set s, and L reads s while E's record drains
// in the cycle that D's record is captured. Issue E at t, D at t + 2 and L at
// t + 5, with nothing else in flight: E is captured at the end of t + 4 and
// drains in t + 6, because L reads the bank in t + 5, and D is captured at the
// end of t + 6, which is L's S2 cycle. D clears block 0 again, so L must miss.
int drain_rewrite_probes = 0;

always @(posedge clk) begin
  if (rst_n) begin
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      if (u_dirarray.u_wbuf.drained[slot] && u_dirarray.u_wbuf.replaced[slot] != '0
          && u_dirarray.u_wbuf.probe_valid && u_dirarray.u_wbuf.slot_bank[slot] == u_dirarray.u_wbuf.probe_bank
          && u_dirarray.u_wbuf.slot_row[slot] == u_dirarray.u_wbuf.probe_row)
        drain_rewrite_probes++;
    end
  end
end

task automatic case_capture_over_drain(bit [SET_W-1:0] set);
  bzd_req_t extend = make_req(OP_GETS, 4, block_addr(set, 0, 1));
  bzd_req_t put = make_req(OP_PUTE, 4, block_addr(set, 0, 0));
  bzd_req_t probe = make_req(OP_GETS, 7, block_addr(set, 0, 0));
  int start;
  int seen_before;
  if (mode_rlog == 0) return;
  send(make_req(OP_GETS, 4, block_addr(set, 0, 0)));
  settle();
  while (arr.wb_free[0] != WB_CNT_W'(WB_DEPTH)) @(negedge clk);
  seen_before = drain_rewrite_probes;
  start = cycle + 2;
  push_request(extend, start);
  push_request(put, start + 2);
  push_request(probe, start + 5);
  repeat (16) @(negedge clk);
  check(issue_cycle_of.exists(extend) && issue_cycle_of.exists(put) && issue_cycle_of.exists(probe)
        && issue_cycle_of[put] - issue_cycle_of[extend] == 2
        && issue_cycle_of[probe] - issue_cycle_of[extend] == 5,
        "capture over drain: E, D and L did not issue at t, t + 2 and t + 5");
  check(drain_rewrite_probes > seen_before,
        "capture over drain: no capture replaced a draining lane of the probed set");
  settle();
  check(board.dir.find_region_owner(set, block_addr(set, 0, 0), 7'd7) >= 0
        && board.dir.find_region_bit(set, block_addr(set, 0, 1)) >= 0,
        "capture over drain: L did not miss on block 0");
  dump_compare("capture over drain");
endtask

// A hard fault in way 2 and a single flip in way 9 of one set. Way 2 is
// flipped again whenever it has been written back. Every lookup of the set
// counts one corrected event, and way 9 must be written back within two
// lookups, the number of corrected ways of the set.
localparam int SCRUB_BANK = 3;
localparam int SCRUB_ROW = 210;
localparam int SCRUB_BIT = 150;

task automatic case_scrub_fairness();
  bit [SET_W-1:0] set = bank_set(SCRUB_BANK, SCRUB_ROW);
  logic way2_clean;
  logic way9_clean;
  int lookups = 0;
  int way9_lookups = -1;
  fill_set(set, 0, 10, 60);
  while (arr.wb_free[0] != WB_CNT_W'(WB_DEPTH)) @(negedge clk);
  way2_clean = u_dirarray.gen_way[2].u_way.gen_bank[SCRUB_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.memory[SCRUB_ROW][SCRUB_BIT];
  way9_clean = u_dirarray.gen_way[9].u_way.gen_bank[SCRUB_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.memory[SCRUB_ROW][SCRUB_BIT];
  u_dirarray.gen_way[9].u_way.gen_bank[SCRUB_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.inject_flip(
      SCRUB_ROW, SCRUB_BIT);
  board.mark_ecc(set, 9, ELOG_CORRECTED);
  $display("cycle %0d: hard fault in way 2 and a soft error in way 9 of set %0d", cycle, set);

  // Stale Puts read the set and change nothing but the corrected ways
  for (int k = 0; k < 16; k++) begin
    if (u_dirarray.gen_way[2].u_way.gen_bank[SCRUB_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.memory[SCRUB_ROW][SCRUB_BIT] == way2_clean) begin
      u_dirarray.gen_way[2].u_way.gen_bank[SCRUB_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.inject_flip(
          SCRUB_ROW, SCRUB_BIT);
      board.mark_ecc(set, 2, ELOG_CORRECTED);
    end
    send(make_req(OP_PUTS, 90, block_addr(set, 30 + k, 0)));
    settle();
    while (arr.wb_free[0] != WB_CNT_W'(WB_DEPTH)) @(negedge clk);
    lookups++;
    if (way9_lookups < 0 && u_dirarray.gen_way[9].u_way.gen_bank[SCRUB_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.memory[SCRUB_ROW][SCRUB_BIT] == way9_clean)
      way9_lookups = lookups;
    if (lookups >= 4 && way9_lookups >= 0) break;
  end
  $display("cycle %0d: way 9 written back after %0d lookups of the set", cycle, way9_lookups);
  check(board.named(set, 9) >= 1, "scrub fairness: no record named way 9");
  check(way9_lookups >= 1 && way9_lookups <= 2, $sformatf(
        "way 9 written back after %0d lookups, expected at most 2 beside the hard fault in way 2",
        way9_lookups));

  // Clear the fault so that the read-back sees clean words
  while (u_dirarray.gen_way[2].u_way.gen_bank[SCRUB_BANK].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.memory[SCRUB_ROW][SCRUB_BIT] != way2_clean
         && lookups < 40) begin
    send(make_req(OP_PUTS, 90, block_addr(set, 50, 0)));
    settle();
    while (arr.wb_free[0] != WB_CNT_W'(WB_DEPTH)) @(negedge clk);
    lookups++;
  end
  board.expected_corrected += lookups;
endtask

// Measure conflict-free misses with every tracker held a fixed number of cycles. A request takes its
// credit at issue and allocates four cycles later, and a retirement is credited at issue in its
// own cycle, so the issue rate is exactly min(1, 64 / occupancy) in steady state. With a fixed
// occupancy the issues repeat with that period, so the window spans nine times 64 requests.
task automatic case_credit_rate(int lifetime, int first_region);
  bzd_req_t stream[$];
  int issue_at[$];
  int occupancy = lifetime + PIPE_STAGES - 1;
  int first;
  int last;
  int window;
  real rate;
  real target;
  int sets[$];
  for (int set = 0; set < NUM_SETS; set++)
    if (board.dir.count(set) <= NUM_WAYS - 4) sets.push_back(set);
  check(sets.size() >= 600, $sformatf("only %0d sets have room for the credit stream", sets.size()
        ));
  for (int k = 0; k < 1200; k++)
    stream.push_back(
        make_req(
        OP_GETS, k % 8, block_addr(SET_W'(sets[k%sets.size()]), first_region + k / sets.size(), 0)
        ));
  board.stub.retire_min = lifetime;
  board.stub.retire_max = lifetime;
  foreach (stream[k]) push_request(stream[k], cycle + 1);
  wait_quiet();
  foreach (stream[k])
    issue_at.push_back(issue_cycle_of.exists(stream[k]) ? issue_cycle_of[stream[k]] : NEVER);
  issue_at.sort();
  first  = issue_at[300];
  last   = issue_at[300+9*NUM_TRACKERS];
  window = last - first;
  rate   = real'(9 * NUM_TRACKERS) / real'(window);
  target = (occupancy <= NUM_TRACKERS) ? 1.0 : real'(NUM_TRACKERS) / real'(occupancy);
  $display("cycle %0d: occupancy %0d: %0d requests in %0d cycles, %.4f per cycle, target %.4f",
           cycle, occupancy, 9 * NUM_TRACKERS, window, rate, target);
  check(rate >= target - 1.0 / real'(window) && rate <= target + 1.0 / real'(window), $sformatf(
        "occupancy %0d: %.4f requests per cycle, expected %.4f within one request over %0d cycles",
        occupancy,
        rate,
        target,
        window
        ));
  board.stub.retire_min = 5;
  board.stub.retire_max = 40;
  settle();
endtask

// Hold every tracker, then offer a GetS that needs a credit and a Put behind it. The Put waits in
// arrival order, and the GetS issues in the cycle in which the first tracker retires.
task automatic case_credit_hold();
  bzd_req_t owner_gets = make_req(OP_GETS, 20, block_addr(10'd640, 0, 0));
  bzd_req_t held;
  bzd_req_t put;
  int release_at;
  int waited = 0;
  send(owner_gets);
  settle();
  board.stub.hold_all = 1;
  for (int k = 0; k < NUM_TRACKERS; k++)
    push_request(make_req(OP_GETS, k % 8, block_addr(SET_W'(641 + k % 64), 50, 0)), 0);
  while (board.stub.free_count() != 0 && waited < 1000) begin
    @(negedge clk);
    waited++;
  end
  check(board.stub.free_count() == 0, "the pool did not fill");
  held = make_req(OP_GETS, 21, block_addr(10'd639, 0, 0));
  put  = make_req(OP_PUTE, 20, block_addr(10'd640, 0, 0));
  push_request(held, 0);
  push_request(put, 0);
  repeat (60) @(negedge clk);
  check(!issue_cycle_of.exists(held) && !issue_cycle_of.exists(put),
        "a request issued with every tracker in use or promised");

  // Retire the lowest tracker. Its retirement is credited in its own cycle.
  release_at = cycle + 3;
  board.stub.trk[0].retire_cycle = release_at;
  waited = 0;
  while (!issue_cycle_of.exists(
      put
  ) && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  check(issue_cycle_of.exists(held) && issue_cycle_of[held] == release_at, $sformatf(
        "held GetS issued in cycle %0d, the tracker retired in cycle %0d",
        issue_cycle_of.exists(
            held
        ) ? issue_cycle_of[held] : -1,
        release_at
        ));
  check(issue_cycle_of.exists(put) && issue_cycle_of[put] == release_at + 1,
        "the Put behind the held GetS did not issue right after it");
  $display(
      "cycle %0d: tracker retired in cycle %0d, held GetS issued in cycle %0d, Put in cycle %0d",
      cycle, release_at, issue_cycle_of.exists(held) ? issue_cycle_of[held] : -1,
      issue_cycle_of.exists(put) ? issue_cycle_of[put] : -1);
  settle();
endtask

// Wait until the request queue is empty and nothing is in the pipeline
task automatic wait_quiet_issue();
  int waited = 0;
  while ((request_queue.size() > 0 || board.issued.size() > 0) && waited < 4000) begin
    @(negedge clk);
    waited++;
  end
  repeat (2) @(negedge clk);
endtask

// -------------------------------------------------------------------------------------------
// Uncorrectable ways

// Flip two bits of the body, or two bits of each key copy, of the way that holds a reference
// entry. The write buffer must be empty, or a buffered record would cover the flips.
task automatic lose_entry(bit [SET_W-1:0] set, ref_entry_t e, bit key);
  bit [7:0] row = set[9:2];
  int bits[$];
  while (arr.wb_free[0] != WB_CNT_W'(WB_DEPTH)) @(negedge clk);
  inject_way = board.shadow_way(set, e);
  check(inject_way >= 0, $sformatf("no way holds %s", entry_text(e)));
  if (inject_way < 0) return;
  inject_bank = int'(set[1:0] ^ row[1:0] ^ row[3:2] ^ row[5:4] ^ row[7:6]);
  inject_row = int'(row);
  if (key) bits = '{KEY_A_LSB + 1, KEY_A_LSB + 2, KEY_B_LSB + 1, KEY_B_LSB + 2};
  else bits = '{BODY_LSB + 40, BODY_LSB + 41};
  foreach (bits[k]) begin
    inject_bit = bits[k];
    ->inject_now;
    #1;
  end
  board.mark_lost(set, inject_way, key);
  $display("cycle %0d: %s of way %0d of set %0d lost, %s", cycle, key ? "both key copies" : "body",
           inject_way, set, entry_text(e));
endtask

// A block entry S{1, 2} on block 0 of region 0 and a region entry {4} with blocks 0 and 1 of
// region 1
task automatic build_lost_set(bit [SET_W-1:0] set, output ref_entry_t block,
                              output ref_entry_t region);
  /*verilator no_inline_task*/
  int index;
  send(make_req(OP_GETS, 1, block_addr(set, 0, 0)));
  settle();
  send(make_req(OP_GETS, 2, block_addr(set, 0, 0)));
  settle();
  send(make_req(OP_GETS, 4, block_addr(set, 1, 0)));
  settle();
  send(make_req(OP_GETS, 4, block_addr(set, 1, 1)));
  settle();
  index = board.dir.find_block(set, block_addr(set, 0, 0));
  check(index >= 0, $sformatf("no block entry for block 0 of set %0d", set));
  block = (index >= 0) ? board.dir.sets[set][index] : '0;
  index = board.dir.find_region_owner(set, block_addr(set, 1, 0), 7'd4);
  check(index >= 0, $sformatf("no region entry of core 4 in set %0d", set));
  region = (index >= 0) ? board.dir.sets[set][index] : '0;
endtask

function automatic decision_t recovery_of(bzd_req_t r);
  return recovery_decision(board, r);
endfunction

// A request or Put meets a lost body. It recovers the entry, waits for the recovery when its
// block is one that the recovery locks, and is decided afterwards.
task automatic case_lost_body(bit [SET_W-1:0] set, bit region, bit put);
  ref_entry_t block;
  ref_entry_t region_e;
  ref_entry_t lost;
  bzd_req_t r;
  decision_t first;
  decision_t last;
  string what;
  int lost_way;
  build_lost_set(set, block, region_e);
  lost = region ? region_e : block;
  lose_entry(set, lost, 1'b0);
  lost_way = inject_way;
  if (put) r = region ? make_req(OP_PUTE, 4, block_addr(set, 1, 1)) :
                        make_req(OP_PUTS, 1, block_addr(set, 0, 0));
  else r = region ? make_req(OP_GETM, 9, block_addr(set, 1, 1)) :
                    make_req(OP_GETM, 9, block_addr(set, 0, 0));
  what = $sformatf("lost %s body with a %s", region ? "region" : "block", put ? "Put" : "request");
  send(r);
  settle();
  first = first_decision_of(r);
  last = last_decision_of(r);
  check(first.cycle >= 0 && first.parked && first.recover && first.victim == lost.base &&
        first.wait_kind == WAIT_TRACKER && first.tid == first.recover_tid &&
        first.gen == first.recover_gen, $sformatf(
        "%s: the lookup parked %0d recover %0d victim %h wait %0d on %0d, expected a park on its recovery of %h",
        what, first.parked, first.recover, first.victim, first.wait_kind, first.tid, lost.base));
  check(last.cycle > first.cycle && !last.parked, $sformatf(
        "%s: not decided after the recovery", what));
  check(board.dir.find_entry(set, lost) < 0, $sformatf("%s: %s is still tracked", what,
                                                       entry_text(lost)));
  check(board.named(set, lost_way) >= 1, $sformatf("%s: no record named way %0d", what, lost_way));
  $display("cycle %0d: %s: recovered in cycle %0d, decided in cycle %0d", cycle, what,
           first.cycle, last.cycle);
endtask

// Several uncorrectable ways in one set, taken lowest first by lookups `gap` cycles apart.
// Lookups one and two cycles behind see the ways of the lookups ahead as invalid and clean.
// A lost key is invalidated beside the first recovery.
task automatic case_lost_many(bit [SET_W-1:0] set, int gap, int lost_count, bit with_key);
  bzd_req_t puts[$];
  int ways[$];
  int start;
  int bodies = lost_count - int'(with_key);
  fill_set(set, 0, lost_count + 2, 20);
  for (int k = lost_count + 1; k >= 2; k--) begin
    int index = board.dir.find_region_owner(set, block_addr(set, k, 0), 7'(20 + k));
    check(index >= 0, $sformatf("no region entry %0d in set %0d", k, set));
    if (index >= 0) lose_entry(set, board.dir.sets[set][index], with_key && k == 3);
  end
  start = cycle + 2;
  for (int k = 0; k <= lost_count; k++) begin
    puts.push_back(make_req(OP_PUTS, 90, block_addr(set, 40 + k, 0)));
    push_request(puts[k], start + gap * k);
  end
  settle();
  foreach (puts[k]) begin
    decision_t d = first_decision_of(puts[k]);
    check(issue_cycle_of.exists(puts[k]) && issue_cycle_of[puts[k]] == start + gap * k,
          $sformatf("lost ways at gap %0d: Put %0d did not issue in cycle %0d", gap, k,
                    start + gap * k));
    if (k < bodies) begin
      check(d.cycle >= 0 && d.parked && d.recover && d.wait_kind == WAIT_NONE &&
            d.uncontained == (with_key && k == 0), $sformatf(
            "lost ways at gap %0d: Put %0d parked %0d recover %0d uncontained %0d wait %0d", gap,
            k, d.parked, d.recover, d.uncontained, d.wait_kind));
      ways.push_back(d.lost_way);
      if (k > 0)
        check(d.lost_way > ways[k-1], $sformatf(
              "lost ways at gap %0d: Put %0d took way %0d after way %0d", gap, k, d.lost_way,
              ways[k-1]));
    end else begin
      check(d.cycle >= 0 && !d.parked && !d.recover && !d.uncontained, $sformatf(
            "lost ways at gap %0d: Put %0d behind the last lost way parked %0d", gap, k,
            d.parked));
    end
    check(last_decision_of(puts[k]).cycle >= 0 && !last_decision_of(puts[k]).parked,
          $sformatf("lost ways at gap %0d: Put %0d never decided", gap, k));
  end
  check(board.lost_ways(set) == '0, $sformatf("lost ways at gap %0d: ways %b left", gap,
                                              board.lost_ways(set)));
  $display("cycle %0d: %0d lost ways of set %0d taken at gap %0d, bodies in ways %p", cycle,
           lost_count, set, gap, ways);
endtask

// With every tracker in use, a Put that meets a lost body leaves the way and parks on free
// trackers. Retried with two credits, it recovers the entry.
task automatic case_lost_no_spare(bit [SET_W-1:0] set);
  ref_entry_t block;
  ref_entry_t region_e;
  bzd_req_t put = make_req(OP_PUTS, 91, block_addr(set, 30, 0));
  decision_t first;
  decision_t recovery;
  int waited = 0;
  build_lost_set(set, block, region_e);
  lose_entry(set, region_e, 1'b0);
  board.stub.hold_all = 1;
  for (int k = 0; k < NUM_TRACKERS; k++)
    push_request(make_req(OP_GETS, k % 8, block_addr(SET_W'(600 + k % 32), 60 + k / 32, 0)), 0);
  while (board.stub.free_count() != 0 && waited < 1000) begin
    @(negedge clk);
    waited++;
  end
  check(board.stub.free_count() == 0, "no spare: the pool did not fill");
  send(put);
  repeat (20) @(negedge clk);
  first = first_decision_of(put);
  check(first.cycle >= 0 && first.parked && !first.recover && first.wait_kind == WAIT_FREE &&
        board.lost_ways(set) != '0, $sformatf(
        "no spare: the Put parked %0d recover %0d wait %0d, lost ways %b", first.parked,
        first.recover, first.wait_kind, board.lost_ways(set)));
  settle();
  recovery = recovery_of(put);
  check(recovery.cycle > first.cycle && recovery.recover && board.lost_ways(set) == '0,
        "no spare: the retried Put did not recover the entry");
  check(last_decision_of(put).cycle >= 0 && !last_decision_of(put).parked,
        "no spare: the Put was never decided");
  $display("cycle %0d: no spare tracker: parked in cycle %0d, recovered in cycle %0d", cycle,
           first.cycle, recovery.cycle);
endtask

// Flip two bits of each key copy of one way, as a hard fault that a write does not clear
task automatic flip_key(bit [SET_W-1:0] set, int way);
  bit [7:0] row = set[9:2];
  int bits[4] = '{KEY_A_LSB + 1, KEY_A_LSB + 2, KEY_B_LSB + 1, KEY_B_LSB + 2};
  while (arr.wb_free[0] != WB_CNT_W'(WB_DEPTH)) @(negedge clk);
  inject_way = way;
  inject_bank = int'(set[1:0] ^ row[1:0] ^ row[3:2] ^ row[5:4] ^ row[7:6]);
  inject_row = int'(row);
  foreach (bits[k]) begin
    inject_bit = bits[k];
    ->inject_now;
    #1;
  end
  board.mark_lost(set, way, 1'b1);
endtask

// Both key copies lost: the request that meets it invalidates the way, allocates nothing for
// it, and is decided in the same lookup with the way locked. A hard fault brings the error back
// after every write, and every request of the set is still decided at its first lookup.
task automatic case_lost_key(bit [SET_W-1:0] set);
  ref_entry_t block;
  ref_entry_t region_e;
  bzd_req_t r = make_req(OP_GETS, 12, block_addr(set, 0, 0));
  decision_t first;
  int way;
  int region_way;
  build_lost_set(set, block, region_e);
  lose_entry(set, block, 1'b1);
  way = inject_way;

  // A corrected way beside the lost key waits for a later lookup, so the record fits
  flip_entry(set, region_e);
  region_way = inject_way;
  send(r);
  settle();
  check(board.named(set, way) >= 1 && board.named(set, region_way) == 0, $sformatf(
        "lost key: %0d records named the lost key, %0d the corrected way, expected the key alone",
        board.named(set, way), board.named(set, region_way)));
  first = first_decision_of(r);
  check(first.cycle >= 0 && !first.parked && first.uncontained && !first.recover &&
        first.lost_way == way, $sformatf(
        "lost key: the request parked %0d uncontained %0d recover %0d way %0d", first.parked,
        first.uncontained, first.recover, first.lost_way));
  check(board.dir.find_region_owner(set, r.addr, 7'd12) >= 0,
        "lost key: the request did not miss beside the invalidation");

  // A stale Put of the clean set writes the corrected way back and logs it
  send(make_req(OP_PUTS, 92, block_addr(set, 9, 0)));
  settle();
  check(board.named(set, region_way) >= 1, "lost key: no record named the corrected region entry");
  for (int k = 0; k < 3; k++) begin
    bzd_req_t next = make_req(OP_GETS, 30 + k, block_addr(set, 5 + k, 0));
    flip_key(set, way);
    send(next);
    settle();
    first = first_decision_of(next);
    check(first.cycle >= 0 && !first.parked && first.uncontained && first.lost_way == way,
          $sformatf("hard key fault: request %0d parked %0d uncontained %0d way %0d", k,
                    first.parked, first.uncontained, first.lost_way));
  end
  $display("cycle %0d: lost key and a hard key fault in way %0d of set %0d decided in place",
           cycle, way, set);
endtask

// A lookup recovers a region entry, and a PutM or GetS of another block of that region follows
// it by `gap` cycles. The follower must wait for the recovery, whose lock it matches on the
// recovered region and not on the block that the recovering lookup asked for.
task automatic case_lost_behind(bit [SET_W-1:0] set, int gap, bit put);
  ref_entry_t block;
  ref_entry_t region_e;
  bzd_req_t first = make_req(OP_PUTS, 91, block_addr(set, 5, 0));
  bzd_req_t second = put ? make_req(OP_PUTM, 4, block_addr(set, 1, 1)) :
                           make_req(OP_GETS, 7, block_addr(set, 1, 0));
  decision_t d1;
  decision_t d2;
  string what = $sformatf("%s %0d cycles behind a recovery", put ? "PutM" : "GetS", gap);
  build_lost_set(set, block, region_e);
  lose_entry(set, region_e, 1'b0);
  send_pair(first, second, gap, what);
  settle();
  d1 = first_decision_of(first);
  d2 = first_decision_of(second);
  check(d1.cycle >= 0 && d1.recover && d1.victim == region_e.base, $sformatf(
        "%s: the first lookup did not recover %s", what, entry_text(region_e)));
  check(d2.cycle >= 0 && d2.parked && !d2.recover && d2.wait_kind == WAIT_TRACKER &&
        d2.tid == d1.recover_tid && d2.gen == d1.recover_gen, $sformatf(
        "%s: parked %0d wait %0d on %0d generation %0d, expected a wait on tracker %0d generation %0d",
        what, d2.parked, d2.wait_kind, d2.tid, d2.gen, d1.recover_tid, d1.recover_gen));
  check(last_decision_of(second).cycle > d2.cycle && !last_decision_of(second).parked,
        $sformatf("%s: never decided", what));
endtask

// A lost body in a region entry that a request tracker has locked by extending it. The next
// request of that block recovers the entry anyway and waits on its own lock.
task automatic case_lost_locked(bit [SET_W-1:0] set);
  ref_entry_t region_e;
  bzd_req_t extend = make_req(OP_GETS, 4, block_addr(set, 1, 1));
  bzd_req_t r = make_req(OP_GETM, 6, block_addr(set, 1, 1));
  decision_t first;
  decision_t held;
  int index;
  send(make_req(OP_GETS, 4, block_addr(set, 1, 0)));
  settle();
  board.stub.hold_all = 1;
  send(extend);
  wait_quiet();
  held = first_decision_of(extend);
  index = board.dir.find_region_owner(set, block_addr(set, 1, 0), 7'd4);
  check(index >= 0 && held.cycle >= 0 && !held.parked && held.tid >= 0,
        "locked: the extension was not decided");
  if (index < 0) return;
  region_e = board.dir.sets[set][index];
  lose_entry(set, region_e, 1'b0);
  send(r);
  repeat (20) @(negedge clk);
  first = first_decision_of(r);
  check(first.cycle >= 0 && first.parked && first.recover && first.victim == region_e.base &&
        first.wait_kind == WAIT_TRACKER && first.tid == held.tid, $sformatf(
        "locked: the request parked %0d recover %0d wait %0d on %0d, expected a recovery and a wait on tracker %0d",
        first.parked, first.recover, first.wait_kind, first.tid, held.tid));
  settle();
  check(last_decision_of(r).cycle > first.cycle && !last_decision_of(r).parked,
        "locked: the request was never decided");
endtask

task automatic run_recover();
  if (mode_rlog == 0) begin
    check(0, "the recovery cases need regions");
    return;
  end
  $display("cycle %0d: lost bodies with a request and a Put", cycle);
  case_lost_body(SET_W'(900), 1'b0, 1'b0);
  case_lost_body(SET_W'(901), 1'b1, 1'b0);
  case_lost_body(SET_W'(902), 1'b0, 1'b1);
  case_lost_body(SET_W'(903), 1'b1, 1'b1);
  $display("cycle %0d: several lost ways in one set", cycle);
  case_lost_many(SET_W'(904), 1, 4, 1'b1);
  case_lost_many(SET_W'(905), 2, 2, 1'b0);
  $display("cycle %0d: no spare tracker, a lost key and a locked way", cycle);
  case_lost_no_spare(SET_W'(907));
  case_lost_key(SET_W'(908));
  case_lost_locked(SET_W'(909));
  $display("cycle %0d: requests one to four cycles behind a recovery", cycle);
  for (int gap = 1; gap <= 4; gap++) begin
    case_lost_behind(SET_W'(908 + 2 * gap), gap, 1'b1);
    case_lost_behind(SET_W'(909 + 2 * gap), gap, 1'b0);
  end
endtask

// Stop request in and walk every set. The walk recovers or invalidates the lost ways that it
// meets and evicts every other entry.
task automatic run_flush_walk();
  ref_entry_t block;
  ref_entry_t region_e;
  int waited = 0;
  int flush_recoveries = 0;
  int left = 0;
  int keys_before;
  int lost_ways[3];
  build_lost_set(SET_W'(920), block, region_e);
  lose_entry(SET_W'(920), block, 1'b0);
  lost_ways[0] = inject_way;
  lose_entry(SET_W'(920), region_e, 1'b0);
  lost_ways[1] = inject_way;
  build_lost_set(SET_W'(921), block, region_e);
  lose_entry(SET_W'(921), block, 1'b1);
  lost_ways[2] = inject_way;
  lose_entry(SET_W'(921), region_e, 1'b0);
  settle();
  keys_before = board.stat_uncontained;
  $display("cycle %0d: flush walk over %0d lost ways", cycle,
           $countones(board.lost_ways(920)) + $countones(board.lost_ways(921)));
  ctl.req_stop = 1'b1;
  ctl.walk_start = 1'b1;
  @(negedge clk);
  ctl.walk_start = 1'b0;
  while (ctl.walk_done !== 1'b1 && waited < 40000) begin
    @(negedge clk);
    waited++;
  end
  check(ctl.walk_done === 1'b1, "the flush walk did not end");
  settle();
  ctl.req_stop = 1'b0;
  foreach (board.decisions[k])
  if (board.decisions[k].req == '0 && board.decisions[k].recover) flush_recoveries++;
  for (int set = 0; set < NUM_SETS; set++) left += board.dir.count(set);
  $display("cycle %0d: flush walk took %0d cycles, %0d recoveries by flush steps, %0d entries left",
           cycle, waited, flush_recoveries, left);
  check(flush_recoveries == 3, $sformatf("flush steps recovered %0d entries, expected 3",
                                         flush_recoveries));
  check(board.stat_uncontained == keys_before + 1, $sformatf(
        "the flush walk invalidated %0d lost keys, expected 1", board.stat_uncontained - keys_before));
  check(left == 0 && board.lost_ways(920) == '0 && board.lost_ways(921) == '0,
        "the flush walk left entries or lost ways");
  check(board.named(920, lost_ways[0]) >= 1 && board.named(920, lost_ways[1]) >= 1 &&
        board.named(921, lost_ways[2]) >= 1, $sformatf(
        "flush steps named lost bodies %0d and %0d times and the lost key %0d times",
        board.named(920, lost_ways[0]), board.named(920, lost_ways[1]),
        board.named(921, lost_ways[2])));
  dump_compare("after the flush walk");
  board.final_counts();
endtask

// -------------------------------------------------------------------------------------------
// Random traffic over a few sets

bit [SET_W-1:0] random_sets[4] = '{10'd3, 10'd77, 10'd500, 10'd1001};
int random_regions = 6;
int random_set_count = 4;

function automatic bit [BADDR_W-1:0] random_block();
  int regions = (mode_rlog == 0) ? random_regions * 8 : random_regions;
  return block_addr(
      random_sets[$urandom_range(
          random_set_count-1
      )],
      $urandom_range(
          regions - 1
      ),
      $urandom_range(
          (1 << mode_rlog) - 1)
  );
endfunction

// A holder of the block from the reference, or any core
function automatic int holder(bit [BADDR_W-1:0] addr);
  int set = board.dir.set_of(addr);
  int blk = board.dir.find_block(set, addr);
  int region_index = board.dir.find_region_bit(set, addr);
  if (blk >= 0) begin
    int cores[$];
    for (int c = 0; c < NUM_CORES; c++) if (board.dir.sets[set][blk].sharers[c]) cores.push_back(c);
    return cores[$urandom_range(cores.size()-1)];
  end
  if (region_index >= 0) return board.dir.sets[set][region_index].owner;
  return $urandom_range(7);
endfunction

function automatic bzd_req_t random_request();
  bit [BADDR_W-1:0] addr = random_block();
  int pick = $urandom_range(99);
  int core = ($urandom_range(99) < 60) ? holder(addr) : $urandom_range(7);
  if (pick < 35) return make_req(OP_GETS, $urandom_range(7), addr);
  if (pick < 60) return make_req(OP_GETM, $urandom_range(7), addr);
  if (pick < 70) return make_req(OP_UPGRADE, core, addr);
  if (pick < 80) return make_req(OP_PUTS, core, addr);
  if (pick < 90) return make_req(OP_PUTE, core, addr);
  return make_req(OP_PUTM, core, addr);
endfunction

task automatic random_phase(string name, int count, int retire_min, int retire_max, int sets,
                            int regions);
  int sent = 0;
  board.stub.retire_min = retire_min;
  board.stub.retire_max = retire_max;
  random_set_count = sets;
  random_regions = regions;
  $display("cycle %0d: phase %s, %0d requests", cycle, name, count);
  while (sent < count) begin
    @(negedge clk);
    if (request_queue.size() < 3 && $urandom_range(99) < 70) begin
      push_request(random_request(), cycle + $urandom_range(2));
      sent++;
    end
  end
  $display("cycle %0d: phase %s sent, %0d decided, %0d parks, %0d evictions, %0d folds, %0d errors",
           cycle, name, board.dir.stat_decided, board.stat_parks, board.stat_evict,
           board.stat_fold, board.errors + board.stub.errors);
endtask

task automatic run_random(int count);
  string names[4] = '{"short trackers", "long trackers", "one hot set", "short trackers again"};
  int retire_min[4] = '{3, 300, 60, 3};
  int retire_max[4] = '{40, 700, 300, 40};
  int sets[4] = '{4, 4, 1, 4};
  int regions[4] = '{6, 24, 24, 6};
  for (int phase = 0; phase < 4; phase++)
    random_phase(names[phase], count / 4, retire_min[phase], retire_max[phase], sets[phase],
                 regions[phase]);
  board.stub.retire_min = 3;
  board.stub.retire_max = 40;
  settle();
  check(
      board.stat_parks_by_kind[WAIT_TRACKER] > 0 && board.stat_parks_by_kind[WAIT_SET] > 0 &&
        board.stat_parks_by_kind[WAIT_FREE] > 0,
      "a wait kind was never parked on");
  check(
      board.stat_evict > 0 && (board.paced_sent > 0 || mode_rlog == 0) &&
        (board.stat_fold > 0 || !mode_lazy || mode_rlog == 0),
      "no eviction, paced BackInv or fold in the random run");
endtask

// -------------------------------------------------------------------------------------------
// Read-back: the macros after the buffers drain, then a GetM sweep through the pipeline

task automatic dump_compare(string what);
  int quiet = 0;
  while (quiet < 4) begin
    bit empty = 1;
    @(negedge clk);
    for (int bank = 0; bank < NUM_BANKS; bank++) if (arr.wb_free[bank] != WB_DEPTH) empty = 0;
    quiet = empty ? quiet + 1 : 0;
  end
  ->dump_now;
  #1;
  board.compare_macros(what, dump_words);
endtask


task automatic sweep();
  int blocks = 0;
  foreach (board.dir.sets[set]) begin
    for (int k = 0; k < board.dir.sets[set].size(); k++) begin
      ref_entry_t e = board.dir.sets[set][k];
      if (e.region) begin
        for (int b = 0; b < GROUP_BLOCKS; b++) begin
          if (e.presence[b]) begin
            push_request(make_req(OP_GETM, SWEEP_CORE, {e.base[BADDR_W-1:4], 4'(b)}), 0);
            blocks++;
          end
        end
      end else begin
        push_request(make_req(OP_GETM, SWEEP_CORE, e.base), 0);
        blocks++;
      end
    end
  end
  $display("cycle %0d: GetM sweep over %0d tracked blocks", cycle, blocks);
  settle();
endtask

task automatic finish_checks();
  settle();
  for (int pass = 0; pass < 2; pass++) begin
    dump_compare((pass == 0) ? "end of test" : "after the sweep");
    if (pass == 0) sweep();
  end
  repeat (20) @(negedge clk);
  board.final_counts();
endtask

// Reset the whole slice in mid-traffic and restart it in another mode. A request is offered
// in the first cycle after reset and must wait for the reset walk.
task automatic reset_into_mode(bit [RLOG_W-1:0] rlog, bit hash, bit lazy);
  bzd_req_t first;
  @(negedge clk);
  $display("cycle %0d: reset with %0d requests queued and %0d in flight", cycle,
           request_queue.size(), board.issued.size());
  rst_n = 1'b0;
  request_queue.delete();
  errors += board.errors + board.stub.errors;
  checks += board.checks;
  wbuf_hold_cycles += board.write_hold_cycles;
  mode_rlog = rlog;
  mode_hash = hash;
  mode_lazy = lazy;
  ctl.rlog = rlog;
  ctl.hash = hash;
  ctl.lazy = lazy;
  board = new(HOME, rlog, hash, lazy);
  board.verbose = $test$plusargs("verbose");
  repeat (3) @(posedge clk);
  #1;
  rst_n = 1'b1;
  first = make_req(OP_GETS, 1, block_addr(random_sets[0], 0, 0));
  push_request(first, cycle);
  $display("cycle %0d: out of reset in region size %0d, hash %0d, lazy merge %0d", cycle,
           1 << rlog, hash, lazy);
  wait_init();
endtask

task automatic run_hazards();
  for (int gap = 1; gap <= 4; gap++) begin
    $display("cycle %0d: same-set and same-block pairs %0d cycles apart", cycle, gap);
    case_extension_then_put(gap, SET_W'(16 * gap + 1));
    case_two_misses(gap, SET_W'(16 * gap + 2));
    case_getm_then_gets(gap, SET_W'(16 * gap + 3));
    case_fold_then_lookup(gap, SET_W'(16 * gap + 4));
    case_miss_then_miss(gap, SET_W'(16 * gap + 5));
    if (gap <= 2) begin
      case_fold_after_change(gap, SET_W'(16 * gap + 6), "put");
      case_fold_after_change(gap, SET_W'(16 * gap + 7), "fold");
      case_fold_after_change(gap, SET_W'(16 * gap + 8), "ecc");
    end
  end
  $display("cycle %0d: issue rates and holds", cycle);
  case_rates();
  case_retry_queue_hold();
  case_corrected_ways();
  $display("cycle %0d: corrected write-backs behind same-set decisions", cycle);
  for (int gap = 1; gap <= 2; gap++) begin
    case_scrub_behind_decision(gap, SET_W'(800 + 4 * gap), "extension");
    case_scrub_behind_decision(gap, SET_W'(801 + 4 * gap), "fold");
    case_scrub_behind_decision(gap, SET_W'(802 + 4 * gap), "sharer");
  end
  case_capture_over_drain(SET_W'(830));
  case_scrub_fairness();
  $display("cycle %0d: tracker credits at issue", cycle);
  case_credit_hold();
  case_credit_rate(60, 40);
  case_credit_rate(124, 44);
  case_credit_rate(188, 48);
endtask

// Parts of a run: 0 hazard cases, 1 random traffic, 2 traffic cut by a reset and then random
// traffic in plain sparse mode with hashing, 3 uncorrectable ways and a flush walk. Each part
// ends with the read-back.
task automatic run_test(string name);
  int count;
  int parts [$];
  if (!$value$plusargs("requests=%d", count)) count = 6000;
  if (name == "hazards") parts = '{0};
  else if (name == "random") parts = '{1};
  else if (name == "recover") parts = '{3};
  else parts = '{0, 1, 2};
  foreach (parts[k]) begin
    if (parts[k] == 2) begin
      random_phase("traffic cut by a reset", 300, 3, 40, 4, 6);
      reset_into_mode(3'd0, 1'b1, 1'b0);
    end
    if (parts[k] == 0) run_hazards();
    else if (parts[k] == 3) run_recover();
    else run_random((parts[k] == 2) ? count / 2 : count);
    finish_checks();
    if (parts[k] == 3) run_flush_walk();
  end
endtask
