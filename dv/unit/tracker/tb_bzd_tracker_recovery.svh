// Tracker recovery cases

function automatic bzd_trk_alloc_t recover_alloc_of(bit [BADDR_W-1:0] addr, bit region,
                                                    bit [RLOG_W-1:0] rlog, bit [SET_W-1:0] set);
  bzd_trk_alloc_t d = blank_alloc();
  d.kind = TRK_RECOVER;
  d.addr = addr;
  d.region_lock = region;
  d.rlog = rlog;
  d.set = set;
  d.pending_cores = '1;
  d.pending_blocks = recover_blocks(d);
  d.count = PENDING_W'(NUM_CORES);
  return d;
endfunction

// Mask that every core must receive: the block's bit, or each block of its region
function automatic bit [GROUP_BLOCKS-1:0] expected_mask(bit [BADDR_W-1:0] addr, bit region,
                                                        bit [RLOG_W-1:0] rlog);
  bit [GROUP_BLOCKS-1:0] mask = '0;
  int size = region ? (1 << rlog) : 1;
  int first = int'(addr[3:0]) - (int'(addr[3:0]) % size);
  for (int b = first; b < first + size; b++) mask[b] = 1'b1;
  return mask;
endfunction

// Count the BackInvs of one recovery taken from the pacer since log index `from`
function automatic int backinvs_of(int tid, bit [GEN_W-1:0] gen, int from);
  int n = 0;
  for (int i = from; i < pace_log.size(); i++)
  if (pace_log[i].tracker == TRK_W'(tid) && pace_log[i].gen == gen) n++;
  return n;
endfunction

// A recovery's first BackInv waits for two ends of a 512-cycle epoch after the commit, which
// the pacer reaches 513 to 1,024 cycles later
localparam int RECOVER_DELAY_MIN = 512;
localparam int RECOVER_DELAY_MAX = 1024;

// Wait for all 128 BackInvs of a recovery and check their cores, address and mask
task automatic expect_backinvs(int tid, bit [GEN_W-1:0] gen, int from, bit [BADDR_W-1:0] addr,
                               bit [GROUP_BLOCKS-1:0] mask, int limit, output int first_cycle,
                               output int last_cycle);
  bit [NUM_CORES-1:0] cores = '0;
  bit fields_ok = 1;
  int waited = 0;
  while (backinvs_of(tid, gen, from) < NUM_CORES && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  directed_check(backinvs_of(tid, gen, from) == NUM_CORES, $sformatf(
                 "recovery %0d sent %0d BackInvs within %0d cycles, expected %0d",
                 tid,
                 backinvs_of(
                     tid, gen, from
                 ),
                 limit,
                 NUM_CORES
                 ));
  first_cycle = -1;
  last_cycle  = -1;
  for (int i = from; i < pace_log.size(); i++) begin
    if (pace_log[i].tracker != TRK_W'(tid) || pace_log[i].gen != gen) continue;
    if (first_cycle < 0) first_cycle = pace_cycle[i];
    last_cycle = pace_cycle[i];
    if ((cores & pace_log[i].targets) != '0 || !$onehot(pace_log[i].targets)) fields_ok = 0;
    if (pace_log[i].addr != addr || pace_log[i].mask != mask) fields_ok = 0;
    if (pace_log[i].opcode != OP_BACKINV || !pace_log[i].dir_inv) fields_ok = 0;
    cores |= pace_log[i].targets;
  end
  directed_check(fields_ok && cores == '1, $sformatf(
                 "recovery %0d BackInvs: cores %h, fields as expected %0d", tid, cores, fields_ok));
endtask

// No BackInv of the recovery leaves and its hold stays set for a number of cycles
task automatic expect_held(int tid, bit [GEN_W-1:0] gen, int cycles, string what);
  int from = pace_log.size();
  bit released = 0;
  repeat (cycles) begin
    @(negedge clk);
    if (rcv.hold[tid] !== 1'b1) released = 1;
  end
  directed_check(!released && backinvs_of(tid, gen, from) == 0, $sformatf(
                 "%s: hold dropped %0d, %0d BackInvs sent", what, released, backinvs_of(
                     tid, gen, from
                 )));
endtask

// Answer every core once the reports of its BackInv are in, the last core last
task automatic answer_recovery(int tid, bit [GEN_W-1:0] gen, bit [BADDR_W-1:0] addr,
                               bit [GROUP_BLOCKS-1:0] mask, string what);
  int serial;
  int waited = 0;
  while (report_queue.size() != 0 && waited < 400) begin
    @(negedge clk);
    waited++;
  end
  repeat (2) @(negedge clk);
  for (int core = 0; core < NUM_CORES - 1; core++)
    serial = push_ack(cycle, make_ack(OP_INVACK, core, tid, gen, addr, mask, 0), 1, -1);
  while (!ack_done.exists(serial)) @(negedge clk);
  expect_ack(make_ack(OP_INVACK, 3, tid, gen, addr, mask, 0), 0,
             $sformatf("%s: second InvAck from one core", what));
  repeat (6) @(negedge clk);
  directed_check(model.trk[tid].active && model.trk[tid].gen == gen, $sformatf(
                 "%s: retired after 127 InvAcks", what));
  directed_check(srch.free_count == NUM_TRACKERS - model.active_count(), $sformatf(
                 "%s: free count %0d with %0d active", what, srch.free_count, model.active_count()));
  expect_ack(make_ack(OP_INVACK, NUM_CORES - 1, tid, gen, addr, mask, 0), 1,
             $sformatf("%s: 128th InvAck", what));
  repeat (6) @(negedge clk);
  directed_check(!(model.trk[tid].active && model.trk[tid].gen == gen), $sformatf(
                 "%s: not retired after the 128th InvAck", what));
endtask

// Send a region victim's BackInv reports and its owner's InvAcks
task automatic retire_victim(int tid, bit [GEN_W-1:0] gen, int owner, bit [BADDR_W-1:0] base,
                             bit [GROUP_BLOCKS-1:0] blocks);
  report_backinvs(tid, gen, blocks);
  foreach (blocks[block]) begin
    if (blocks[block])
      expect_ack(make_ack(OP_INVACK, owner, tid, gen, base, GROUP_BLOCKS'(1) << block, 0), 1,
                 "region victim InvAck");
  end
endtask

// Recover a block and a region at every region size. The BackInvs leave back to back, one per
// core, and one core writes back several blocks of the mask.
task automatic case_recovery_sizes();
  $display("case: recovery of blocks and regions at every region size");
  auto_report = 1;
  for (int rlog = 0; rlog <= int'(MAX_RLOG); rlog++) begin
    for (int region = 0; region < 2; region++) begin
      int tid;
      int from;
      int first_cycle;
      int last_cycle;
      int alloc_cycle;
      int size = 1 << rlog;
      bit [GEN_W-1:0] gen;
      bit [BADDR_W-1:0] base = block_addr(2, 4, 0, 3'(rlog));
      bit [BADDR_W-1:0] addr = region ? base : base | BADDR_W'(size - 1);
      bit [GROUP_BLOCKS-1:0] mask = expected_mask(addr, region, 3'(rlog));
      string what = $sformatf("%s recovery at region size %0d", region ? "region" : "block", size);
      if (region && rlog == 0) continue;
      ctl.rlog = 3'(rlog);
      from = pace_log.size();
      s5_alloc(recover_alloc_of(addr, region, 3'(rlog), test_set(2)), tid, gen);
      alloc_cycle = cycle;
      expect_backinvs(tid, gen, from, addr, mask, RECOVER_DELAY_MAX + 400, first_cycle, last_cycle);
      directed_check(first_cycle - alloc_cycle >= RECOVER_DELAY_MIN &&
                     first_cycle - alloc_cycle <= RECOVER_DELAY_MAX + 3, $sformatf(
                     "%s: first BackInv %0d cycles after the allocation", what,
                     first_cycle - alloc_cycle));
      directed_check(last_cycle - first_cycle == NUM_CORES - 1, $sformatf(
                     "%s: 128 BackInvs took %0d cycles on a free port", what,
                     last_cycle - first_cycle + 1));

      // One core writes back blocks of the mask, and nothing outside it
      while (report_queue.size() != 0) @(negedge clk);
      repeat (2) @(negedge clk);
      expect_ack(make_ack(OP_WBDATA, 5, tid, gen, addr, '0, 0), 1,
                 $sformatf("%s: WbData of the first block", what));
      if (region) begin
        expect_ack(make_ack(OP_WBDATA, 5, tid, gen, base | BADDR_W'(size - 1), '0, 0), 1,
                   $sformatf("%s: WbData of the last block", what));
        expect_ack(make_ack(OP_WBDATA, 5, tid, gen, base | BADDR_W'(size / 2), '0, 0), 1,
                   $sformatf("%s: WbData of a middle block", what));
        if (rlog < int'(MAX_RLOG))
          expect_ack(make_ack(OP_WBDATA, 5, tid, gen, base + BADDR_W'(size), '0, 0), 0,
                     $sformatf("%s: WbData of the next region", what));
      end else if (rlog > 0) begin
        expect_ack(make_ack(OP_WBDATA, 5, tid, gen, base, '0, 0), 0,
                   $sformatf("%s: WbData of another block of the region", what));
      end
      expect_ack(make_ack(OP_INVACK, 5, tid, gen, addr, mask ^ 16'h0001, 0), 0,
                 $sformatf("%s: InvAck with another mask", what));
      answer_recovery(tid, gen, addr, mask, what);
    end
  end
  ctl.rlog = 3'd3;
  settle();
endtask

// A recovery waits for the older locks on its blocks, block and region grain and an older
// recovery, and for nothing else
task automatic case_recovery_hold();
  int request_tid;
  int victim_tid;
  int other_tid;
  int recover_tid;
  int second_tid;
  int first_cycle;
  int last_cycle;
  int from;
  bit [GEN_W-1:0] request_gen;
  bit [GEN_W-1:0] victim_gen;
  bit [GEN_W-1:0] other_gen;
  bit [GEN_W-1:0] recover_gen;
  bit [GEN_W-1:0] second_gen;
  bit [BADDR_W-1:0] base = block_addr(1, 6, 0, 3);
  bit [BADDR_W-1:0] block = base | BADDR_W'(3);
  bit [BADDR_W-1:0] elsewhere = block_addr(1, 7, 3, 3);
  bit [GROUP_BLOCKS-1:0] region_mask = expected_mask(base, 1, 3'd3);
  bit [GROUP_BLOCKS-1:0] block_mask = expected_mask(block, 0, 3'd3);
  bit [GROUP_BLOCKS-1:0] victim_blocks = (GROUP_BLOCKS'(1) << (base[3:0] + 1)) |
      (GROUP_BLOCKS'(1) << (base[3:0] + 6));
  bzd_trk_alloc_t victim = blank_alloc();
  $display("case: recovery held behind older block, region and recovery locks");
  auto_report = 1;

  // An older request on a block of the region and an older victim of the region both hold it,
  // and a lock on another region does not
  victim.kind = TRK_EVICT_REGION;
  victim.addr = base;
  victim.region_lock = 1'b1;
  victim.rlog = 3'd3;
  victim.set = test_set(1);
  victim.way_mask = NUM_WAYS'(1) << 9;
  victim.requester = 7'd20;
  victim.pending_cores = core_bit(20);
  victim.pending_blocks = victim_blocks;
  victim.count = 8'd2;
  s5_alloc(req_alloc(block, test_set(1), 2, 7, 70, FOLLOW_NONE, GRANT_E, '0), request_tid,
           request_gen);
  s5_alloc(victim, victim_tid, victim_gen);
  s5_alloc(req_alloc(elsewhere, test_set(1), 3, 8, 71, FOLLOW_NONE, GRANT_E, '0), other_tid,
           other_gen);
  from = pace_log.size();
  s5_alloc(recover_alloc_of(base, 1, 3'd3, test_set(1)), recover_tid, recover_gen);
  expect_held(recover_tid, recover_gen, 40, "region recovery behind a request and a victim");
  expect_ack(make_ack(OP_COMPACK, 7, request_tid, request_gen, block, '0, 0), 1,
             "CompAck of the older request");
  expect_held(recover_tid, recover_gen, 20, "region recovery behind the victim alone");
  retire_victim(victim_tid, victim_gen, 20, base, victim_blocks);
  directed_check(backinvs_of(recover_tid, recover_gen, from) == 0,
                 "recovery BackInv before the victim retired");
  expect_backinvs(recover_tid, recover_gen, from, base, region_mask, RECOVER_DELAY_MAX + 400, first_cycle, last_cycle);
  directed_check(model.trk[other_tid].active,
                 "the lock on another region retired before the recovery started");

  // A younger recovery of the same region waits for the older recovery and for an older victim
  // of another owner
  victim.requester = 7'd21;
  victim.pending_cores = core_bit(21);
  s5_alloc(victim, victim_tid, victim_gen);
  from = pace_log.size();
  s5_alloc(recover_alloc_of(base, 1, 3'd3, test_set(1)), second_tid, second_gen);
  expect_held(second_tid, second_gen, 30, "region recovery behind an older one and a victim");
  answer_recovery(recover_tid, recover_gen, base, region_mask, "older region recovery");
  expect_held(second_tid, second_gen, 10, "region recovery behind an older victim");
  retire_victim(victim_tid, victim_gen, 21, base, victim_blocks);
  expect_backinvs(second_tid, second_gen, from, base, region_mask, RECOVER_DELAY_MAX + 400, first_cycle, last_cycle);
  answer_recovery(second_tid, second_gen, base, region_mask, "younger region recovery");

  // A block recovery waits for an older region victim, and a victim taken after it does not
  // hold it back
  victim.requester = 7'd22;
  victim.pending_cores = core_bit(22);
  s5_alloc(victim, victim_tid, victim_gen);
  from = pace_log.size();
  s5_alloc(recover_alloc_of(block, 0, 3'd3, test_set(1)), recover_tid, recover_gen);
  expect_held(recover_tid, recover_gen, 20, "block recovery behind an older region victim");
  retire_victim(victim_tid, victim_gen, 22, base, victim_blocks);
  expect_backinvs(recover_tid, recover_gen, from, block, block_mask, RECOVER_DELAY_MAX + 400, first_cycle, last_cycle);
  answer_recovery(recover_tid, recover_gen, block, block_mask, "block recovery");
  from = pace_log.size();
  s5_alloc(recover_alloc_of(base, 1, 3'd3, test_set(1)), recover_tid, recover_gen);
  victim.requester = 7'd23;
  victim.pending_cores = core_bit(23);
  s5_alloc(victim, victim_tid, victim_gen);
  expect_backinvs(recover_tid, recover_gen, from, base, region_mask, RECOVER_DELAY_MAX + 200, first_cycle, last_cycle);
  answer_recovery(recover_tid, recover_gen, base, region_mask, "recovery beside a younger victim");
  retire_victim(victim_tid, victim_gen, 23, base, victim_blocks);
  expect_ack(make_ack(OP_COMPACK, 8, other_tid, other_gen, elsewhere, '0, 0), 1,
             "CompAck of the request on another region");
  settle();
endtask

// A region recovery whose mask leaves out blocks that other entries track takes WbData only for
// the blocks of its mask. A block of the mask may be written back again before the InvAck.
task automatic case_recovery_reduced_mask();
  int tid;
  int from;
  int first_cycle;
  int last_cycle;
  int rejected_before;
  bit [GEN_W-1:0] gen;
  bit [BADDR_W-1:0] base = block_addr(3, 5, 0, 3'd3);
  bit [GROUP_BLOCKS-1:0] region_mask = expected_mask(base, 1, 3'd3);
  bit [GROUP_BLOCKS-1:0] tracked = (GROUP_BLOCKS'(1) << (base[3:0] + 1)) |
      (GROUP_BLOCKS'(1) << (base[3:0] + 4));
  bit [GROUP_BLOCKS-1:0] mask = region_mask & ~tracked;
  bzd_trk_alloc_t d = recover_alloc_of(base, 1, 3'd3, test_set(3));
  $display("case: region recovery with blocks left out of its mask");
  auto_report = 1;
  d.pending_blocks = mask;

  // Send the reduced mask to every core
  from = pace_log.size();
  s5_alloc(d, tid, gen);
  expect_backinvs(tid, gen, from, base, mask, RECOVER_DELAY_MAX + 400, first_cycle, last_cycle);
  while (report_queue.size() != 0) @(negedge clk);
  repeat (2) @(negedge clk);

  // Take blocks of the mask, again if repeated, and refuse the blocks left out
  rejected_before = model.stat_rejected;
  expect_ack(make_ack(OP_WBDATA, 9, tid, gen, base | BADDR_W'(2), '0, 0), 1,
             "reduced recovery: WbData of a block of the mask");
  expect_ack(make_ack(OP_WBDATA, 9, tid, gen, base | BADDR_W'(1), '0, 0), 0,
             "reduced recovery: WbData of a block that another entry tracks");
  expect_ack(make_ack(OP_WBDATA, 9, tid, gen, base | BADDR_W'(4), '0, 0), 0,
             "reduced recovery: WbData of the other left-out block");
  expect_ack(make_ack(OP_WBDATA, 9, tid, gen, base | BADDR_W'(2), '0, 0), 1,
             "reduced recovery: second WbData of a block of the mask");
  expect_ack(make_ack(OP_WBDATA, 10, tid, gen, base | BADDR_W'(7), '0, 0), 1,
             "reduced recovery: WbData of the last block from another core");
  expect_ack(make_ack(OP_WBDATA, 10, tid, gen, base | BADDR_W'(1), '0, 0), 0,
             "reduced recovery: left-out block from another core");

  // Refuse an InvAck that echoes the whole region
  expect_ack(make_ack(OP_INVACK, 9, tid, gen, base, region_mask, 0), 0,
             "reduced recovery: InvAck with the region's mask");
  repeat (8) @(negedge clk);
  directed_check(model.stat_rejected - rejected_before == 4, $sformatf(
                 "reduced recovery: %0d answers rejected, expected 4",
                 model.stat_rejected - rejected_before));
  answer_recovery(tid, gen, base, mask, "reduced recovery");
  settle();
endtask
