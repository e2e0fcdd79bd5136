// Tracker constrained-random run

function automatic int random_range(int low, int high);
  return low + int'($urandom_range(high - low));
endfunction

// The cache side answers every snoop of a new allocation
function automatic void answer_allocation(int c, int tid, bit [GEN_W-1:0] gen, bzd_trk_alloc_t d);
  int use_serial = model.trk[tid].serial;
  int due;
  case (d.kind)
    TRK_REQ: begin
      // Report the forward, or one Inv per sharer in ascending order, and answer each after it
      int step = 0;
      if (d.follow == FOLLOW_FWD) begin
        int owner = -1;
        int report;
        bit data_sent = $urandom_range(1);
        foreach (d.pending_cores[core]) if (d.pending_cores[core]) owner = core;
        report = push_report(c + 1, tid, gen, '0, owner);
        due = c + 1 + random_range(ack_delay_min, ack_delay_max);
        if ($urandom_range(2) == 0)
          void'(push_ack(
              due - 1, make_ack(OP_FWDDATA, owner, tid, gen, d.addr, '0, 0), 1, use_serial, report
          ));
        void'(push_ack(
            due, make_ack(OP_FWDACK, owner, tid, gen, d.addr, '0, data_sent), 1, use_serial, report
        ));
        if (data_sent)
          void'(push_ack(
              c + random_range(
                  1, ack_delay_max
              ),
              make_ack(
                  OP_COMPACK, d.requester, tid, gen, d.addr, '0, 0
              ),
              1,
              use_serial
          ));
      end else begin
        for (int core = 0; core < NUM_CORES; core++) begin
          int report;
          if (!d.pending_cores[core]) continue;
          report = push_report(c + 1 + step, tid, gen, '0, core);
          void'(push_ack(
              c + 1 + step + random_range(
                  ack_delay_min, ack_delay_max
              ),
              make_ack(
                  OP_INVACK, core, tid, gen, d.addr, '0, 0
              ),
              1,
              use_serial,
              report
          ));
          step++;
        end
        if (d.count == 0)
          void'(push_ack(
              c + random_range(
                  ack_delay_min, ack_delay_max
              ),
              make_ack(
                  OP_COMPACK, d.requester, tid, gen, d.addr, '0, 0
              ),
              1,
              use_serial
          ));
      end
    end
    TRK_EVICT_BLOCK: begin
      // Report the BackInv of an owned block, or one Inv per sharer in ascending order
      int step = 0;
      bit [GROUP_BLOCKS-1:0] mask = (d.count == 1) ? GROUP_BLOCKS'(1) << d.addr[3:0] : '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        int report;
        if (!d.pending_cores[core]) continue;
        report = push_report(c + 1 + step, tid, gen, mask, core);
        due = c + 1 + step + random_range(ack_delay_min, ack_delay_max);
        step++;
        if (d.count == 1 && $urandom_range(1))
          void'(push_ack(
              due - 1, make_ack(OP_WBDATA, core, tid, gen, d.addr, '0, 0), 1, use_serial, report
          ));
        void'(push_ack(
            due,
            make_ack(
                OP_INVACK, core, tid, gen, d.addr, mask, 0
            ),
            1,
            use_serial,
            report
        ));
      end
    end
    TRK_EVICT_REGION: begin
      int step = 0;
      foreach (d.pending_blocks[block]) begin
        int report;
        if (!d.pending_blocks[block]) continue;
        report = push_report(c + 1 + step * int'(ctl.pace), tid, gen, GROUP_BLOCKS'(1) << block);
        due = c + 1 + step * int'(ctl.pace) + random_range(ack_delay_min, ack_delay_max);
        step++;
        if ($urandom_range(1))
          void'(push_ack(
              due - 1,
              make_ack(
                  OP_WBDATA, d.requester, tid, gen, bzd_group_base(d.addr) | BADDR_W'(block), '0, 0
              ),
              1,
              use_serial,
              report
          ));
        void'(push_ack(
            due,
            make_ack(
                OP_INVACK, d.requester, tid, gen, d.addr, GROUP_BLOCKS'(1) << block, 0
            ),
            1,
            use_serial,
            report
        ));
      end
    end
    // A recovery is answered BackInv by BackInv as the pacer sends them
    default: ;
  endcase
endfunction

// Report a recovery BackInv that has left, and in random traffic answer it as its core:
// WbData for some blocks of the mask, then the InvAck
function automatic void answer_backinv(int c, bzd_msg_t msg);
  int core = -1;
  int report;
  int due;
  int use_serial = model.trk[msg.tracker].serial;
  foreach (msg.targets[i]) if (msg.targets[i]) core = i;
  report = push_report(c + 1, msg.tracker, msg.gen, msg.mask, core);
  if (!random_running) return;
  due = c + 2 + random_range(ack_delay_min, ack_delay_max);
  foreach (msg.mask[block]) begin
    if (msg.mask[block] && $urandom_range(7) == 0)
      void'(push_ack(
          due - 1,
          make_ack(
              OP_WBDATA, core, msg.tracker, msg.gen, bzd_group_base(msg.addr) | BADDR_W'(block), '0, 0
          ),
          1,
          use_serial,
          report
      ));
  end
  void'(push_ack(
      due, make_ack(OP_INVACK, core, msg.tracker, msg.gen, msg.addr, msg.mask, 0), 1, use_serial,
      report
  ));
endfunction

// The requester answers a follow-up with its CompAck
function automatic void schedule_compack(int c, int tid);
  if (!model.trk[tid].active || model.trk[tid].data.kind != TRK_REQ) return;
  void'(push_ack(
      c + random_range(
          2, 20
      ),
      make_ack(
          OP_COMPACK,
          model.trk[tid].data.requester,
          tid,
          model.trk[tid].gen,
          model.trk[tid].data.addr,
          '0,
          0
      ),
      1,
      model.trk[tid].serial
  ));
endfunction

// Answer of a snooped target whose snoop has not left, holding that report back until the
// answer has been screened
function automatic void inject_early();
  int waiting[$];
  report_item_t item;
  tracker_t t;
  int block;
  int key;
  bzd_ack_t a;
  foreach (report_queue[i]) begin
    t = model.trk[report_queue[i].tid];
    if (t.active && t.gen == report_queue[i].gen &&
        (t.data.kind != TRK_EVICT_REGION || $onehot(report_queue[i].mask)))
      waiting.push_back(i);
  end
  if (waiting.size() == 0) return;
  item = report_queue[waiting[$urandom_range(waiting.size()-1)]];
  t = model.trk[item.tid];

  // Answer a region victim's block as its owner
  if (t.data.kind == TRK_EVICT_REGION) begin
    block = $clog2(item.mask);
    key = block_key(item.tid, block);
    if (held(key)) return;
    if ($urandom_range(1))
      a = make_ack(OP_INVACK, t.data.requester, item.tid, t.gen, t.data.addr, item.mask, 0);
    else
      a = make_ack(OP_WBDATA, t.data.requester, item.tid, t.gen,
                   bzd_group_base(t.data.addr) | BADDR_W'(block), '0, 0);
    hostile_hold[key] = push_ack(cycle, a, 0, -1);
    return;
  end

  // Answer a request as the snooped core, with the message its snoop asks for
  key = core_key(item.tid, item.core);
  if (held(key)) return;
  if (t.data.kind == TRK_REQ) begin
    if (t.data.follow != FOLLOW_FWD)
      a = make_ack(OP_INVACK, item.core, item.tid, t.gen, t.data.addr, '0, 0);
    else if ($urandom_range(1))
      a = make_ack(OP_FWDACK, item.core, item.tid, t.gen, t.data.addr, '0, $urandom_range(1));
    else
      a = make_ack(OP_FWDDATA, item.core, item.tid, t.gen, t.data.addr, '0, 0);
    hostile_hold[key] = push_ack(cycle, a, 0, -1);
    return;
  end

  // Answer a block victim or recovery as the reported core, with the mask that core will get
  if ($urandom_range(1))
    a = make_ack(OP_INVACK, item.core, item.tid, t.gen, t.data.addr, item.mask, 0);
  else
    a = make_ack(OP_WBDATA, item.core, item.tid, t.gen, t.data.addr, '0, 0);
  hostile_hold[key] = push_ack(cycle, a, 0, -1);
endfunction

// Hostile acknowledgements, each certain to be rejected
function automatic void inject_hostile();
  int choice = $urandom_range(6);
  int tid = $urandom_range(NUM_TRACKERS - 1);
  bzd_ack_t a;
  tracker_t t = model.trk[tid];
  if (choice == 0) begin
    sent_ack_t sent;
    if (sent_acks.size() == 0) return;
    sent = sent_acks[$urandom_range(sent_acks.size()-1)];
    t = model.trk[sent.ack.tracker];
    if (t.active && t.gen == sent.ack.gen && t.serial != sent.use_serial) return;
    void'(push_ack(cycle, sent.ack, 0, -1));
    return;
  end
  if (choice == 6) begin
    inject_early();
    return;
  end
  if (!t.active) return;
  case (choice)
    1: begin
      int core = $urandom_range(NUM_CORES - 1);
      if (t.data.pending_cores[core] || core == t.data.requester) return;
      a = make_ack(OP_INVACK, core, tid, t.gen, t.data.addr, '0, 0);
    end
    2: begin
      if (t.data.kind != TRK_REQ) return;
      a = make_ack(OP_COMPACK, (t.data.requester + 1) % NUM_CORES, tid, t.gen, t.data.addr, '0, 0);
    end
    3: begin
      a = make_ack(OP_COMPACK, t.data.requester, tid, t.gen + 128, t.data.addr, '0, 0);
    end
    4: begin
      if (t.data.kind != TRK_REQ || !t.compack_seen) return;
      a = make_ack(OP_COMPACK, t.data.requester, tid, t.gen, t.data.addr, '0, 0);
    end
    default: begin
      bit [GROUP_BLOCKS-1:0] region_mask = bzd_region_mask(t.data.addr, t.data.rlog);
      if (t.data.kind != TRK_EVICT_REGION || (t.data.pending_blocks | ~region_mask) == '1) return;
      foreach (t.data.pending_blocks[block]) begin
        if (!t.data.pending_blocks[block] && region_mask[block]) begin
          a = make_ack(OP_INVACK, t.data.requester, tid, t.gen, t.data.addr,
                       GROUP_BLOCKS'(1) << block, 0);
          break;
        end
      end
    end
  endcase
  void'(push_ack(cycle, a, 0, -1));
endfunction

// -------------------------------------------------------------------------------------------
// Lookup side: five stages, S1 search, S5 decision, lock broadcast to S2 to S4

function automatic bzd_req_t new_request();
  bzd_req_t r;
  int set_index;
  int opcode_pick = $urandom_range(99);
  set_index = ($urandom_range(99) < hot_set_percent) ? 0 : $urandom_range(NUM_TEST_SETS - 1);
  r.addr = block_addr(set_index, $urandom_range(regions_in_use - 1), $urandom_range(7), ctl.rlog);
  r.src = CORE_W'($urandom_range(NUM_CORES - 1));
  r.txn = TXN_W'(request_serial);
  r.buf_id = BUF_W'(request_serial >> 8);
  request_serial++;
  if (opcode_pick < 35) r.opcode = OP_GETS;
  else if (opcode_pick < 65) r.opcode = OP_GETM;
  else if (opcode_pick < 80) r.opcode = OP_UPGRADE;
  else if (opcode_pick < 87) r.opcode = OP_PUTS;
  else if (opcode_pick < 94) r.opcode = OP_PUTE;
  else r.opcode = OP_PUTM;
  return r;
endfunction

function automatic bit [SET_W-1:0] set_of(bit [BADDR_W-1:0] addr);
  return addr[HOME_W+int'(ctl.rlog)+:SET_W];
endfunction

function automatic bit is_put(bzd_req_t r);
  return r.opcode == OP_PUTS || r.opcode == OP_PUTE || r.opcode == OP_PUTM;
endfunction

// A block or region may take an eviction lock only if nothing holds it
function automatic bit victim_free(bit [BADDR_W-1:0] addr, bit region);
  for (int age = 0; age < 2; age++) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (!recent_alloc_valid[age][slot] || cycle - recent_alloc_cycle[age] > 3) continue;
      if (bzd_same_region(
              addr, recent_alloc[age][slot].addr, ctl.rlog
          ) && (region || recent_alloc[age][slot].region_lock ||
                recent_alloc[age][slot].addr == addr))
        return 0;
    end
  end
  if (region) return !model.region_touched(addr, ctl.rlog);
  return !model.block_locked(addr, ctl.rlog);
endfunction

function automatic bzd_trk_alloc_t request_tracker(lookup_t l, int way);
  bzd_trk_alloc_t d = blank_alloc();
  int flavour = $urandom_range(99);
  d.kind = TRK_REQ;
  d.addr = l.req.addr;
  d.set = l.set;
  d.way_mask = NUM_WAYS'(1) << way;
  d.requester = l.req.src;
  d.txn = l.req.txn;
  d.expect_compack = 1'b1;
  d.grant = (l.req.opcode == OP_GETS) ? GRANT_E : GRANT_M;
  if (flavour < 40) begin
    d.follow = FOLLOW_NONE;
  end else if (flavour < 70 && l.req.opcode != OP_GETS) begin
    int sharers = random_range(1, 4);
    for (int n = 0; n < sharers; n++) begin
      int core = $urandom_range(NUM_CORES - 1);
      if (core != l.req.src) d.pending_cores[core] = 1'b1;
    end
    d.follow = (l.req.opcode == OP_UPGRADE) ? FOLLOW_GRANTM : FOLLOW_READSEND;
    d.grant  = GRANT_M;
  end else begin
    int owner = (l.req.src + random_range(1, NUM_CORES - 1)) % NUM_CORES;
    d.pending_cores[owner] = 1'b1;
    d.follow = FOLLOW_FWD;
    d.grant = (l.req.opcode == OP_GETS) ? GRANT_S : GRANT_M;
  end
  d.count = PENDING_W'($countones(d.pending_cores));
  if (d.count == 0) d.follow = FOLLOW_NONE;
  return d;
endfunction

// Choose an eviction of a block or region of the same set, if one is free
function automatic bit eviction_tracker(lookup_t l, int way, output bzd_trk_alloc_t d);
  d = blank_alloc();
  for (int attempt = 0; attempt < 4; attempt++) begin
    int set_index = -1;
    bit region = ($urandom_range(99) < 40);
    bit [BADDR_W-1:0] addr;
    for (int i = 0; i < NUM_TEST_SETS; i++) if (test_set(i) == l.set) set_index = i;
    addr = block_addr(set_index, $urandom_range(regions_in_use - 1), $urandom_range(7), ctl.rlog);
    if (bzd_same_region(addr, l.req.addr, ctl.rlog)) continue;
    if (region) addr = addr & ~((BADDR_W'(1) << ctl.rlog) - 1);
    if (!victim_free(addr, region)) continue;
    d.addr = addr;
    d.set = l.set;
    d.way_mask = NUM_WAYS'(1) << way;
    d.rlog = ctl.rlog;
    if (region) begin
      int owner = $urandom_range(NUM_CORES - 1);
      bit [GROUP_BLOCKS-1:0] mask = bzd_region_mask(addr, ctl.rlog);
      d.kind = TRK_EVICT_REGION;
      d.region_lock = 1'b1;
      d.requester = CORE_W'(owner);
      d.pending_cores[owner] = 1'b1;
      d.pending_blocks = mask & GROUP_BLOCKS'({$urandom(), $urandom()});
      if (d.pending_blocks == '0) d.pending_blocks = mask & ~(mask - 1);
      d.count = PENDING_W'($countones(d.pending_blocks));
    end else begin
      int sharers = $urandom_range(1) ? 1 : random_range(1, 3);
      d.kind = TRK_EVICT_BLOCK;
      for (int n = 0; n < sharers; n++) d.pending_cores[$urandom_range(NUM_CORES-1)] = 1'b1;
      d.count = PENDING_W'($countones(d.pending_cores));
    end
    return 1;
  end
  return 0;
endfunction

// Compare a new lock or park with the younger lookups in S2 to S4. A park holds back only
// requests that arrived after it, so a retried lookup whose entry is older than the parking
// one is left alone. Without that, same-region entries that re-park with WAIT_NONE keep
// parking one another and none of them is ever decided.
function automatic void broadcast(bzd_trk_alloc_t d, bit is_park, bzd_wait_t w,
                                  int park_age = NEVER);
  for (int stage = 1; stage <= 3; stage++) begin
    bit hit;
    if (!pipe[stage].valid) continue;
    if (is_park)
      hit = bzd_same_region(
          pipe[stage].req.addr, d.addr, ctl.rlog
      ) && (!pipe[stage].retried || model.find_id(
          pipe[stage].rq_id
      ) > park_age);
    else if (d.region_lock) hit = bzd_same_region(pipe[stage].req.addr, d.addr, d.rlog);
    else hit = (pipe[stage].req.addr == d.addr);
    if (!is_park && pipe[stage].set == d.set) pipe[stage].extra_lock |= d.way_mask;
    if (hit && !pipe[stage].conflict) begin
      pipe[stage].conflict = 1;
      pipe[stage].conflict_wait = w;
    end
  end
endfunction

task automatic park_lookup(lookup_t l, bzd_wait_t w);
  bzd_trk_alloc_t d = blank_alloc();
  srch.park_valid = 1'b1;
  srch.park_req = l.req;
  srch.park_wait = w;
  srch.park_rq_valid = l.retried;
  srch.park_rq_id = l.rq_id;
  d.addr = l.req.addr;
  broadcast(d, 1, w, l.retried ? model.find_id(l.rq_id) : NEVER);
endtask

task automatic finish_lookup(lookup_t l);
  if (l.retried) begin
    srch.done_valid = 1'b1;
    srch.done_rq_id = l.rq_id;
  end
endtask

task automatic decide(lookup_t l);
  search_t e;
  bzd_wait_t w;
  bit [NUM_WAYS-1:0] locked;
  if (!model.expect_search.exists(l.issue_cycle + 2)) begin
    errors++;
    $error("cycle %0d: no search record for the lookup issued in cycle %0d", cycle, l.issue_cycle);
    return;
  end
  e = model.expect_search[l.issue_cycle+2];
  if (recover_permille > 0 && $urandom_range(999) < recover_permille) begin
    recover_lookup(l);
    return;
  end
  if (l.conflict) begin
    park_lookup(l, l.conflict_wait);
    return;
  end
  if (e.blk_hit || e.reg_hit || e.rq_hit) begin
    if (e.blk_hit) w = e.blk_wait;
    else if (e.reg_hit) w = e.reg_wait;
    else w = e.rq_waits[e.rq_waits.size()-1];
    park_lookup(l, w);
    return;
  end
  if (is_put(l.req)) begin
    finish_lookup(l);
    return;
  end
  locked = e.way_lock | l.extra_lock;
  if ($urandom_range(99) < need_way_percent) begin
    int way;
    bit evict;
    bzd_trk_alloc_t victim;
    if (locked == '1) begin
      park_lookup(l, wait_on(WAIT_SET, 0, 0, l.set));
      return;
    end
    do way = $urandom_range(NUM_WAYS - 1); while (locked[way]);
    evict = ($urandom_range(1) == 1) && eviction_tracker(l, way, victim);
    if (srch.free_count < (evict ? 2 : 1)) begin
      park_lookup(l, wait_on(WAIT_FREE, 0, 0, l.set));
      return;
    end
    allocate_lookup(l, request_tracker(l, way), evict, victim);
  end else begin
    bzd_trk_alloc_t none;
    if (srch.free_count < 1) begin
      park_lookup(l, wait_on(WAIT_FREE, 0, 0, l.set));
      return;
    end
    allocate_lookup(l, request_tracker(l, $urandom_range(NUM_WAYS - 1)), 0, none);
  end
  finish_lookup(l);
endtask

// An uncorrectable entry of the lookup's set: recover it in slot 0 and park the request, or
// park it alone when no tracker is free. The entry is the request's own block or region, or
// another of the set, so the recovery often overlaps older locks.
task automatic recover_lookup(lookup_t l);
  bzd_trk_alloc_t d = blank_alloc();
  int set_index = -1;
  bit [BADDR_W-1:0] addr;
  bzd_wait_t w;
  if (srch.free_count < 1) begin
    park_lookup(l, wait_on(WAIT_FREE, 0, 0, l.set));
    return;
  end
  for (int i = 0; i < NUM_TEST_SETS; i++) if (test_set(i) == l.set) set_index = i;
  addr = $urandom_range(1) ? l.req.addr :
      block_addr(set_index, $urandom_range(regions_in_use - 1), $urandom_range(7), ctl.rlog);
  d.kind = TRK_RECOVER;
  d.region_lock = ($urandom_range(1) == 1) && (ctl.rlog != '0);
  d.addr = d.region_lock ? (addr & ~((BADDR_W'(1) << ctl.rlog) - 1)) : addr;
  d.set = l.set;
  d.pending_cores = '1;
  d.pending_blocks = recover_blocks(d);
  d.count = PENDING_W'(NUM_CORES);

  // Leave blocks out of a region's mask at times, as when other entries track them
  if (d.region_lock && $urandom_range(1)) begin
    bit [GROUP_BLOCKS-1:0] kept = d.pending_blocks & GROUP_BLOCKS'($urandom());
    d.pending_blocks = (kept != '0) ? kept : d.pending_blocks & ~(d.pending_blocks - 1'b1);
  end
  w = wait_on(WAIT_TRACKER, srch.alloc_tid[0], srch.alloc_gen[0], l.set);
  recent_alloc[1] = recent_alloc[0];
  recent_alloc_valid[1] = recent_alloc_valid[0];
  recent_alloc_cycle[1] = recent_alloc_cycle[0];
  recent_alloc_cycle[0] = cycle;
  recent_alloc[0][0] = d;
  recent_alloc_valid[0][0] = 1;
  recent_alloc_valid[0][1] = 0;
  srch.alloc_valid[0] = 1'b1;
  srch.alloc_data[0] = d;
  broadcast(d, 0, w);
  if (d.region_lock ? bzd_same_region(l.req.addr, d.addr, ctl.rlog) : l.req.addr == d.addr)
    park_lookup(l, w);
  else park_lookup(l, wait_on(WAIT_NONE, 0, 0, l.set));
endtask

task automatic allocate_lookup(lookup_t l, bzd_trk_alloc_t d0, bit evict, bzd_trk_alloc_t d1);
  recent_alloc[1] = recent_alloc[0];
  recent_alloc_valid[1] = recent_alloc_valid[0];
  recent_alloc_cycle[1] = recent_alloc_cycle[0];
  recent_alloc_cycle[0] = cycle;
  srch.alloc_valid[0] = 1'b1;
  srch.alloc_data[0] = d0;
  recent_alloc[0][0] = d0;
  recent_alloc_valid[0][0] = 1;
  recent_alloc_valid[0][1] = evict;
  broadcast(d0, 0, wait_on(WAIT_TRACKER, srch.alloc_tid[0], srch.alloc_gen[0], d0.set));
  if (evict) begin
    srch.alloc_valid[1] = 1'b1;
    srch.alloc_data[1]  = d1;
    recent_alloc[0][1]  = d1;
    broadcast(d1, 0, wait_on(WAIT_TRACKER, srch.alloc_tid[1], srch.alloc_gen[1], d1.set));
  end
endtask

function automatic int new_lookups_in_flight();
  int n = 0;
  for (int stage = 1; stage < LOOKUP_DEPTH; stage++)
  if (pipe[stage].valid && !pipe[stage].retried) n++;
  return n;
endfunction

task automatic lookup_driver();
  forever begin
    @(negedge clk);
    if (!rst_n || !random_running) begin
      foreach (pipe[i]) pipe[i].valid = 0;
      continue;
    end
    for (int stage = LOOKUP_DEPTH - 1; stage > 0; stage--) pipe[stage] = pipe[stage-1];
    pipe[0].valid = 0;
    if (pipe[LOOKUP_DEPTH-1].valid) decide(pipe[LOOKUP_DEPTH-1]);

    // Issue a retried request first, else a new one when the holds allow
    if ($urandom_range(99) < 90) begin
      lookup_t l;
      l.valid = 0;
      if (srch.rq_valid) begin
        l.valid = 1;
        l.retried = 1;
        l.rq_id = srch.rq_id;
        l.req = srch.rq_req;
        srch.rq_ready = 1'b1;
      end else if (random_issue && !srch.rq_hold_new && int'(srch.rq_free) > new_lookups_in_flight() &&
                   $urandom_range(
              99
          ) < issue_percent) begin
        l.valid = 1;
        l.retried = 0;
        l.rq_id = '0;
        l.req = new_request();
      end
      if (l.valid) begin
        l.set = set_of(l.req.addr);
        l.issue_cycle = cycle;
        l.conflict = 0;
        l.extra_lock = '0;
        pipe[0] = l;
        srch.srch_valid = 1'b1;
        srch.srch_addr = l.req.addr;
        srch.srch_set = l.set;
        srch.srch_rq_valid = l.retried;
        srch.srch_rq_id = l.rq_id;
      end
    end
  end
endtask

task automatic hostile_driver();
  forever begin
    @(negedge clk);
    if (rst_n && random_running && $urandom_range(999) < 10 * hostile_percent) inject_hostile();
    if (rst_n && random_running && hostile_percent > 0 && $urandom_range(999) < 5 * hostile_percent)
      inject_early();
  end
endtask

task automatic run_phase(string name, int cycles);
  int start = cycle;
  int allocs = model.stat_allocs;
  $display("cycle %0d: phase %s for %0d cycles", cycle, name, cycles);
  repeat (cycles) @(negedge clk);
  $display("cycle %0d: phase %s done, %0d allocations, %0d active, %0d parked, %0d errors so far",
           cycle, name, model.stat_allocs - allocs, model.active_count(), model.rq.size(),
           errors + model.errors);
  if (model.verbose) model.dump(cycle);
endtask

task automatic drain(int limit);
  int waited = 0;
  random_issue = 0;
  while (waited < limit && (model.active_count() != 0 || model.rq.size() != 0 || ack_queue.size() != 0)) begin
    @(negedge clk);
    waited++;
  end
  directed_check(waited < limit, $sformatf(
                 "drain did not finish: %0d active, %0d parked, %0d acks queued",
                 model.active_count(),
                 model.rq.size(),
                 ack_queue.size()
                 ));
  repeat (6) @(negedge clk);
  directed_check(ctl.idle === 1'b1, "idle low after the drain");
endtask

task automatic run_random();
  int cycles;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
  random_running = 1;
  random_issue   = 1;
  fork
    lookup_driver();
    hostile_driver();
  join_none

  // Normal traffic, then trackers held long, then a reset in mid-traffic
  ready_percent = 80;
  run_phase("normal", cycles / 8);
  ack_delay_min  = 60;
  ack_delay_max  = 300;
  regions_in_use = 16;
  run_phase("slow acknowledgements", cycles / 8);
  apply_reset(3);
  void'(push_ack(cycle, make_ack(OP_INVACK, 1, 0, 0, '0, '0, 0), 0, -1));
  ack_delay_min  = 3;
  ack_delay_max  = 40;
  regions_in_use = 4;
  run_phase("after reset", cycles / 8);

  // One hot set with most requests needing a way. Recoveries stay off here, since their long
  // use of trackers leaves too few parks for free trackers at the head of the queue.
  recover_permille = 0;
  hot_set_percent = 90;
  need_way_percent = 80;
  regions_in_use = 16;
  ack_delay_max = 120;
  run_phase("hot set", cycles / 4);

  // Hostile acknowledgements and a slow follow-up sink
  hot_set_percent = 0;
  need_way_percent = 30;
  regions_in_use = 4;
  ack_delay_max = 40;
  hostile_percent = 3;
  marked_percent = 5;
  ready_percent = 30;
  recover_permille = 4;
  run_phase("hostile", cycles / 4);
  ready_percent = 90;
  drain(20000);

  // From an empty pool, hold every tracker long enough that parks for free trackers reach the
  // head of the queue
  random_issue = 1;
  recover_permille = 0;
  hostile_percent = 0;
  marked_percent = 0;
  ack_delay_min = 200;
  ack_delay_max = 400;
  need_way_percent = 90;
  regions_in_use = 16;
  run_phase("tracker pressure", cycles / 4);
  drain(20000);
  random_running = 0;

  // Report what the run covered
  $display(
      "random: %0d allocations, %0d retirements, %0d accepted, %0d rejected (%0d stale generation)",
      model.stat_allocs, model.stat_retires, model.stat_accepted, model.stat_rejected,
      model.stat_stale_gen);
  $display("random: %0d ReadSend and %0d GrantM follow-ups, %0d CompAcks ahead of the count",
           model.stat_follow_llc, model.stat_follow_rsp, model.stat_compack_first);
  $display("random: %0d snoop reports, %0d answers ahead of theirs rejected",
           model.stat_sent_reports, model.stat_early_rejected);
  $display("random: %0d answers marked as taken ahead of their snoops rejected, %0d of them otherwise awaited",
           model.stat_marked_rejected, model.stat_marked_awaited);
  $display(
      "random: of those, %0d from region victim owners, %0d from block victim or recovery cores, %0d to requests",
      model.stat_early_rejected - model.stat_early_core_rejected -
          model.stat_early_request_rejected, model.stat_early_core_rejected,
      model.stat_early_request_rejected);
  $display(
      "random: %0d parks (%0d ready at once), %0d re-parks, %0d issues, %0d cycles with the queue full",
      model.stat_parks, model.stat_parks_ready, model.stat_reparks, model.stat_issues,
      model.stat_rq_full);
  $display("random: parks by wait kind %0d %0d %0d %0d, wakes %0d %0d %0d, hold cycles %0d",
           model.stat_wait_kind[WAIT_TRACKER], model.stat_wait_kind[WAIT_SET],
           model.stat_wait_kind[WAIT_FREE], model.stat_wait_kind[WAIT_NONE],
           model.stat_wake_kind[WAIT_TRACKER], model.stat_wake_kind[WAIT_SET],
           model.stat_wake_kind[WAIT_FREE], model.stat_hold);
  $display(
      "random: search hits block %0d region %0d retry %0d, ready entries shown ahead of older waiting ones %0d",
      model.stat_blk_hits, model.stat_reg_hits, model.stat_rq_hits, model.stat_out_of_order);
  $display("random: %0d recoveries, %0d held behind older locks for %0d cycles, %0d BackInvs",
           model.stat_recoveries, model.stat_recoveries_held, model.stat_held_cycles,
           model.stat_recover_backinvs);
  directed_check(model.stat_allocs == model.stat_retires + model.stat_reset_dropped,
                 "allocations differ from retirements plus trackers cleared by the reset");
  directed_check(legit_rejected == 0, $sformatf(
                 "%0d of the testbench's own acknowledgements rejected by the model", legit_rejected
                 ));
  directed_check(
      model.stat_wait_kind[WAIT_TRACKER] > 0 && model.stat_wait_kind[WAIT_SET] > 0 &&
                 model.stat_wait_kind[WAIT_FREE] > 0,
      "a wait kind was never parked");
  directed_check(
      model.stat_wake_kind[WAIT_TRACKER] > 0 && model.stat_wake_kind[WAIT_SET] > 0 &&
                 model.stat_wake_kind[WAIT_FREE] > 0,
      "a wait kind was never woken by a retirement");
  directed_check(model.stat_rq_full > 0, "the retry queue never filled");
  directed_check(model.stat_hold > 0, "rq_hold_new never needed");
  directed_check(model.stat_reparks > 0, "no retried lookup re-parked");
  directed_check(model.stat_rejected > 0 && model.stat_stale_gen > 0,
                 "no stale acknowledgement rejected");
  directed_check(model.stat_follow_llc > 0 && model.stat_follow_rsp > 0,
                 "a follow-up port never used");
  directed_check(model.stat_compack_first > 0, "no CompAck ahead of the acknowledgements");
  directed_check(
      model.stat_early_rejected > model.stat_early_core_rejected + model.stat_early_request_rejected,
      "no region victim acknowledgement arrived ahead of its BackInv report");
  directed_check(model.stat_early_core_rejected > 0,
                 "no block victim or recovery acknowledgement arrived ahead of its report");
  directed_check(model.stat_early_request_rejected > 0,
                 "no request acknowledgement arrived ahead of its snoop report");
  directed_check(model.stat_marked_awaited > 0,
                 "no answer marked as taken ahead of its snoop was otherwise awaited");
  directed_check(model.stat_recoveries_held > 0 && model.stat_recover_backinvs > 0,
                 "no recovery was held behind an older lock and then sent its BackInvs");
  directed_check(model.stat_blk_hits > 0 && model.stat_reg_hits > 0 && model.stat_rq_hits > 0,
                 "a search result kind never hit");
endtask
