// Tracker directed cases

task automatic case_compack_first();
  int tid;
  bit [GEN_W-1:0] gen;
  bit [BADDR_W-1:0] addr = block_addr(0, 0, 1, 3);
  $display("case: CompAck before FwdAck");
  s5_alloc(req_alloc(addr, test_set(0), 2, 5, 11, FOLLOW_FWD, GRANT_S, core_bit(9)), tid, gen);
  repeat (2) @(negedge clk);
  expect_ack(make_ack(OP_COMPACK, 5, tid, gen, addr, '0, 0), 1, "CompAck ahead of the FwdAck");
  expect_ack(make_ack(OP_COMPACK, 5, tid, gen, addr, '0, 0), 0, "second CompAck of one use");
  repeat (6) @(negedge clk);
  directed_check(srch.free_count == NUM_TRACKERS - 1, "tracker retired before its FwdAck");
  report_snoops(tid, gen, core_bit(9), '0);
  expect_ack(make_ack(OP_FWDACK, 9, tid, gen, addr, '0, 1), 1, "FwdAck after the CompAck");
  expect_no_follow(8, "FwdAck with data sent");
  wait_free(NUM_TRACKERS, 10, "retire after CompAck and FwdAck");
  settle();
endtask

task automatic case_forward_follow();
  bit [1:0] grants[4] = '{GRANT_S, GRANT_M, GRANT_M, GRANT_S};
  bit sent[4] = '{0, 0, 1, 1};
  $display("case: FwdAck with and without data");
  ready_percent = 40;
  for (int variant = 0; variant < 4; variant++) begin
    int tid;
    bit [GEN_W-1:0] gen;
    bit seen;
    bzd_llc_cmd_t cmd;
    bzd_msg_t msg;
    bit [BADDR_W-1:0] addr = block_addr(1, variant, 3, 3);
    s5_alloc(req_alloc(
             addr, test_set(1), variant, 3, 40 + variant, FOLLOW_FWD, grants[variant], core_bit(12)
             ), tid, gen);
    report_snoops(tid, gen, core_bit(12), '0);
    if (variant == 3)
      expect_ack(make_ack(OP_FWDDATA, 12, tid, gen, addr, '0, 0), 1, "FwdData before FwdAck");
    expect_ack(make_ack(OP_FWDACK, 12, tid, gen, addr, '0, sent[variant]), 1, "FwdAck");
    if (!sent[variant]) begin
      wait_follow(1, 40, seen, cmd, msg);
      directed_check(seen, $sformatf(
                     "no ReadSend after FwdAck with data_sent 0 (grant %0d)", grants[variant]));
      if (seen)
        directed_check(cmd.grant == grants[variant] && cmd.core == 3 && cmd.tracker == tid,
                       $sformatf(
                       "ReadSend grant %0d core %0d tracker %0d, expected grant %0d core 3 tracker %0d",
                       cmd.grant,
                       cmd.core,
                       cmd.tracker,
                       grants[variant],
                       tid
                       ));
    end else begin
      expect_no_follow(10, "FwdAck with data_sent 1");
    end
    expect_ack(make_ack(OP_COMPACK, 3, tid, gen, addr, '0, 0), 1, "CompAck after the data");
    wait_free(NUM_TRACKERS, 10, "forward retire");
  end
  ready_percent = 100;
  settle();
endtask

task automatic case_inv_follow();
  int tid;
  bit [GEN_W-1:0] gen;
  bit seen;
  bzd_llc_cmd_t cmd;
  bzd_msg_t msg;
  bit [BADDR_W-1:0] addr = block_addr(2, 1, 4, 3);
  $display("case: follow-ups after the last Inv acknowledgement, random ready");
  ready_percent = 30;

  // Send ReadSend M after three InvAcks
  s5_alloc(
      req_alloc(
      addr, test_set(2), 4, 0, 77, FOLLOW_READSEND, GRANT_M, core_bit(1) | core_bit(2) | core_bit(3)
      ), tid, gen);
  report_snoops(tid, gen, core_bit(1) | core_bit(2) | core_bit(3), '0);
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 1, "first InvAck");
  expect_ack(make_ack(OP_INVACK, 1, tid, gen, addr, '0, 0), 1, "second InvAck");
  expect_no_follow(6, "two of three InvAcks");
  expect_ack(make_ack(OP_INVACK, 3, tid, gen, addr, '0, 0), 1, "last InvAck");
  wait_follow(1, 60, seen, cmd, msg);
  directed_check(
      seen && cmd.op == LLC_READSEND && cmd.grant == GRANT_M && cmd.core == 0 && cmd.txn == 77,
      "ReadSend M after the last InvAck");
  expect_ack(make_ack(OP_COMPACK, 0, tid, gen, addr, '0, 0), 1, "CompAck after ReadSend");
  wait_free(NUM_TRACKERS, 10, "GetM retire");

  // Send GrantM after two InvAcks of an Upgrade
  s5_alloc(req_alloc(addr, test_set(2), 4, 6, 78, FOLLOW_GRANTM, GRANT_M, core_bit(4) | core_bit(5)
           ), tid, gen);
  report_snoops(tid, gen, core_bit(4) | core_bit(5), '0);
  expect_ack(make_ack(OP_INVACK, 5, tid, gen, addr, '0, 0), 1, "Upgrade first InvAck");
  expect_no_follow(4, "one of two InvAcks");
  expect_ack(make_ack(OP_INVACK, 4, tid, gen, addr, '0, 0), 1, "Upgrade last InvAck");
  wait_follow(0, 60, seen, cmd, msg);
  directed_check(
      seen && msg.opcode == OP_GRANTM && msg.txn == 78 && msg.tracker == tid && msg.gen == gen,
      "GrantM after the last InvAck");
  expect_ack(make_ack(OP_COMPACK, 6, tid, gen, addr, '0, 0), 1, "CompAck after GrantM");
  wait_free(NUM_TRACKERS, 10, "Upgrade retire");
  ready_percent = 100;
  settle();
endtask

task automatic case_never_snooped();
  int tid;
  bit [GEN_W-1:0] gen;
  bit seen;
  bzd_llc_cmd_t cmd;
  bzd_msg_t msg;
  bit [BADDR_W-1:0] addr = block_addr(3, 0, 0, 3);
  int rejected_before = model.stat_rejected;
  $display("case: acknowledgements that were never asked for");
  s5_alloc(req_alloc(addr, test_set(3), 9, 8, 5, FOLLOW_READSEND, GRANT_M, core_bit(4)), tid, gen);
  report_snoops(tid, gen, core_bit(4), '0);
  expect_ack(make_ack(OP_INVACK, 6, tid, gen, addr, '0, 0), 0, "InvAck from a core never snooped");
  expect_ack(make_ack(OP_COMPACK, 7, tid, gen, addr, '0, 0), 0, "CompAck from another core");
  expect_ack(make_ack(OP_INVACK, 4, tid, gen, addr + 1, '0, 0), 0, "InvAck for another block");
  expect_ack(make_ack(OP_INVACK, 4, tid, gen + 1, addr, '0, 0), 0, "InvAck of a later generation");
  expect_ack(make_ack(OP_INVACK, 4, (tid + 1) % NUM_TRACKERS, gen, addr, '0, 0), 0,
             "InvAck to an idle tracker");
  expect_ack(make_ack(OP_WBDATA, 6, tid, gen, addr, '0, 0), 0, "WbData from a core never snooped");
  expect_no_follow(4, "rejected acknowledgements");
  expect_ack(make_ack(OP_INVACK, 4, tid, gen, addr, '0, 0), 1, "InvAck from the snooped core");
  wait_follow(1, 20, seen, cmd, msg);
  directed_check(seen, "ReadSend after the snooped core answered");
  expect_ack(make_ack(OP_INVACK, 4, tid, gen, addr, '0, 0), 0, "duplicate InvAck");
  expect_ack(make_ack(OP_COMPACK, 8, tid, gen, addr, '0, 0), 1, "CompAck");
  expect_ack(make_ack(OP_COMPACK, 8, tid, gen, addr, '0, 0), 0,
             "duplicate CompAck after retirement");
  repeat (REJECT_MAX + 2) @(negedge clk);
  directed_check(model.stat_rejected - rejected_before == 8, $sformatf(
                 "%0d rejections, expected 8", model.stat_rejected - rejected_before));
  settle();
endtask

// A duplicate InvAck delayed past the tracker's reuse must not clear the new use's bit
task automatic case_stale_generation();
  int tid;
  int reuse_tid = -1;
  bit [GEN_W-1:0] gen;
  bit [GEN_W-1:0] reuse_gen;
  bit seen;
  bzd_llc_cmd_t cmd;
  bzd_msg_t msg;
  int dummy_tid[$];
  bit [GEN_W-1:0] dummy_gen[$];
  bit [BADDR_W-1:0] addr = block_addr(0, 2, 5, 3);
  $display("case: duplicate InvAck after the tracker is reused");
  s5_alloc(req_alloc(
           addr, test_set(0), 1, 2, 90, FOLLOW_READSEND, GRANT_M, core_bit(1) | core_bit(3)), tid,
           gen);
  report_snoops(tid, gen, core_bit(1) | core_bit(3), '0);
  expect_ack(make_ack(OP_INVACK, 1, tid, gen, addr, '0, 0), 1, "InvAck from core 1");
  expect_ack(make_ack(OP_INVACK, 3, tid, gen, addr, '0, 0), 1, "InvAck from core 3");
  wait_follow(1, 20, seen, cmd, msg);
  expect_ack(make_ack(OP_COMPACK, 2, tid, gen, addr, '0, 0), 1, "CompAck");
  wait_free(NUM_TRACKERS, 10, "first use retires");

  // Allocate until the pool offers the same tracker again
  for (int n = 0; n < NUM_TRACKERS && reuse_tid < 0; n++) begin
    @(negedge clk);
    if (srch.alloc_tid[0] == tid) begin
      reuse_tid = tid;
      reuse_gen = srch.alloc_gen[0];
      srch.alloc_valid[0] = 1'b1;
      srch.alloc_data[0] = req_alloc(addr, test_set(0), 1, 4, 91, FOLLOW_READSEND, GRANT_M,
                                     core_bit(1) | core_bit(3));
    end else begin
      dummy_tid.push_back(srch.alloc_tid[0]);
      dummy_gen.push_back(srch.alloc_gen[0]);
      srch.alloc_valid[0] = 1'b1;
      srch.alloc_data[0] = req_alloc(
          block_addr(
              1, 3, n % 8, 3
          ) + BADDR_W'(n / 8) * 64,
          test_set(
              1
          ),
          n % 16,
          20,
          n,
          FOLLOW_NONE,
          GRANT_E,
          '0
      );
    end
  end
  directed_check(reuse_tid == tid, "the pool never offered the retired tracker again");
  directed_check(reuse_gen == GEN_W'(gen + 1), $sformatf(
                 "generation %0d on reuse, expected %0d", reuse_gen, GEN_W'(gen + 1)));
  repeat (2) @(negedge clk);
  report_snoops(tid, reuse_gen, core_bit(1) | core_bit(3), '0);
  expect_ack(make_ack(OP_INVACK, 1, tid, gen, addr, '0, 0), 0,
             "delayed duplicate InvAck of the first use");
  expect_ack(make_ack(OP_INVACK, 3, tid, reuse_gen, addr, '0, 0), 1,
             "InvAck from core 3, second use");
  expect_no_follow(8, "core 1 still pending in the second use");
  expect_ack(make_ack(OP_INVACK, 1, tid, reuse_gen, addr, '0, 0), 1,
             "InvAck from core 1, second use");
  wait_follow(1, 20, seen, cmd, msg);
  directed_check(seen && cmd.gen == reuse_gen, "ReadSend of the second use");
  expect_ack(make_ack(OP_COMPACK, 4, tid, reuse_gen, addr, '0, 0), 1, "CompAck, second use");
  foreach (dummy_tid[i]) begin
    bzd_trk_alloc_t d = req_alloc(
        block_addr(
            1, 3, i % 8, 3
        ) + BADDR_W'(i / 8) * 64,
        test_set(
            1
        ),
        i % 16,
        20,
        i,
        FOLLOW_NONE,
        GRANT_E,
        '0
    );
    expect_ack(make_ack(OP_COMPACK, 20, dummy_tid[i], dummy_gen[i], d.addr, '0, 0), 1,
               "CompAck of a filler");
  end
  settle();
endtask

// Drive BackInv reports, one a cycle, and wait until the last can be acknowledged
task automatic report_backinvs(int tid, bit [GEN_W-1:0] gen, bit [GROUP_BLOCKS-1:0] blocks);
  int last = -1;
  foreach (blocks[block]) if (blocks[block]) last = push_report(cycle, tid, gen, GROUP_BLOCKS'(1) << block);
  while (last >= 0 && !report_cycle.exists(last)) @(negedge clk);
  @(negedge clk);
endtask

// Drive an Inv or BackInv report for each core, one a cycle, and wait until the last can be
// acknowledged
task automatic report_snoops(int tid, bit [GEN_W-1:0] gen, bit [NUM_CORES-1:0] cores,
                             bit [GROUP_BLOCKS-1:0] mask);
  int last = -1;
  foreach (cores[core]) if (cores[core]) last = push_report(cycle, tid, gen, mask, core);
  while (last >= 0 && !report_cycle.exists(last)) @(negedge clk);
  @(negedge clk);
endtask

// Region victim acknowledgements come only from the owner and only for pending blocks
task automatic case_region_victim();
  int tid;
  bit [GEN_W-1:0] gen;
  bit [BADDR_W-1:0] base = block_addr(1, 2, 0, 3);
  bit [3:0] first = base[3:0];
  bit [GROUP_BLOCKS-1:0] presence;
  bzd_trk_alloc_t d = blank_alloc();
  bit blk_hit, reg_hit, rq_hit;
  bit [NUM_WAYS-1:0] way_lock;
  $display("case: region victim acknowledgements");
  presence = (GROUP_BLOCKS'(1) << (first + 1)) | (GROUP_BLOCKS'(1) << (first + 4)) |
             (GROUP_BLOCKS'(1) << (first + 6));
  d.kind = TRK_EVICT_REGION;
  d.addr = base;
  d.region_lock = 1'b1;
  d.rlog = 3'd3;
  d.set = test_set(1);
  d.way_mask = NUM_WAYS'(1) << 6;
  d.requester = 7'd7;
  d.pending_cores = core_bit(7);
  d.pending_blocks = presence;
  d.count = 8'd3;
  s5_alloc(d, tid, gen);

  // Search the locked region and a neighbour
  search_result(base + 5, test_set(1), blk_hit, reg_hit, rq_hit, way_lock);
  directed_check(reg_hit && !blk_hit, "region lock not found for a block of the victim region");
  directed_check(way_lock == NUM_WAYS'(1) << 6, "victim way not locked");
  search_result(block_addr(1, 3, 5, 3), test_set(1), blk_hit, reg_hit, rq_hit, way_lock);
  directed_check(!reg_hit && !blk_hit, "region lock found for another region");
  report_backinvs(tid, gen, presence);

  // Screen acknowledgements by owner and pending block
  expect_ack(make_ack(OP_INVACK, 7, tid, gen, base, GROUP_BLOCKS'(1) << (first + 2), 0), 0,
             "InvAck for a block that is not present");
  expect_ack(make_ack(OP_INVACK, 8, tid, gen, base, GROUP_BLOCKS'(1) << (first + 1), 0), 0,
             "InvAck from a core other than the owner");
  expect_ack(make_ack(OP_WBDATA, 7, tid, gen, base + 4, '0, 0), 1, "WbData of a present block");
  expect_ack(make_ack(OP_WBDATA, 7, tid, gen, base + 3, '0, 0), 0,
             "WbData of a block that is not present");
  expect_ack(make_ack(OP_WBDATA, 9, tid, gen, base + 4, '0, 0), 0, "WbData from another core");
  expect_ack(make_ack(OP_INVACK, 7, tid, gen, base, GROUP_BLOCKS'(1) << (first + 1), 0), 1,
             "InvAck, first block");
  expect_ack(make_ack(OP_INVACK, 7, tid, gen, base, GROUP_BLOCKS'(1) << (first + 1), 0), 0,
             "duplicate InvAck");
  expect_ack(make_ack(OP_WBDATA, 7, tid, gen, base + 1, '0, 0), 0,
             "WbData of an acknowledged block");
  expect_ack(make_ack(OP_INVACK, 7, tid, gen, base, GROUP_BLOCKS'(1) << (first + 4), 0), 1,
             "InvAck, second block");
  repeat (6) @(negedge clk);
  directed_check(srch.free_count == NUM_TRACKERS - 1, "region victim retired with a block pending");
  expect_ack(make_ack(OP_INVACK, 7, tid, gen, base, GROUP_BLOCKS'(1) << (first + 6), 0), 1,
             "InvAck, last block");
  expect_no_follow(6, "region victim");
  wait_free(NUM_TRACKERS, 10, "region victim retire");

  // Evict a block in EM and a block in S
  d = blank_alloc();
  d.kind = TRK_EVICT_BLOCK;
  d.addr = block_addr(1, 3, 2, 3);
  d.set = test_set(1);
  d.way_mask = NUM_WAYS'(1) << 9;
  d.pending_cores = core_bit(30);
  d.count = 8'd1;
  s5_alloc(d, tid, gen);
  report_snoops(tid, gen, core_bit(30), GROUP_BLOCKS'(1) << d.addr[3:0]);
  expect_ack(make_ack(OP_WBDATA, 31, tid, gen, d.addr, '0, 0), 0,
             "WbData from a core that is not the owner");
  expect_ack(make_ack(OP_WBDATA, 30, tid, gen, d.addr, '0, 0), 1, "WbData from the owner");
  expect_ack(make_ack(OP_INVACK, 30, tid, gen, d.addr, GROUP_BLOCKS'(1) << d.addr[3:0], 0), 1,
             "BackInv answer");
  wait_free(NUM_TRACKERS, 10, "EM victim retire");
  d.pending_cores = core_bit(2) | core_bit(5);
  d.count = 8'd2;
  s5_alloc(d, tid, gen);
  report_snoops(tid, gen, core_bit(2) | core_bit(3) | core_bit(5), '0);
  expect_ack(make_ack(OP_INVACK, 5, tid, gen, d.addr, '0, 0), 1, "S victim first InvAck");
  expect_ack(make_ack(OP_INVACK, 3, tid, gen, d.addr, '0, 0), 0,
             "S victim InvAck from a non-sharer");
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, d.addr, '0, 0), 1, "S victim last InvAck");
  wait_free(NUM_TRACKERS, 10, "S victim retire");
  settle();
endtask

// The owner of a region victim may answer a block only after that block's BackInv has left
task automatic case_region_early_ack();
  int tid;
  int other_tid;
  bit [GEN_W-1:0] gen;
  bit [GEN_W-1:0] other_gen;
  bit [BADDR_W-1:0] base = block_addr(2, 1, 0, 3);
  bit [3:0] first = base[3:0];
  bit [GROUP_BLOCKS-1:0] bit1;
  bit [GROUP_BLOCKS-1:0] bit4;
  bit [GROUP_BLOCKS-1:0] bit6;
  bzd_trk_alloc_t d = blank_alloc();
  int report;
  int serial;
  $display("case: region victim acknowledgements ahead of their BackInvs");
  bit1 = GROUP_BLOCKS'(1) << (first + 1);
  bit4 = GROUP_BLOCKS'(1) << (first + 4);
  bit6 = GROUP_BLOCKS'(1) << (first + 6);
  d.kind = TRK_EVICT_REGION;
  d.addr = base;
  d.region_lock = 1'b1;
  d.rlog = 3'd3;
  d.set = test_set(2);
  d.way_mask = NUM_WAYS'(1) << 3;
  d.requester = 7'd44;
  d.pending_cores = core_bit(44);
  d.pending_blocks = bit1 | bit4 | bit6;
  d.count = 8'd3;
  s5_alloc(d, tid, gen);
  s5_alloc(req_alloc(block_addr(2, 2, 0, 3), test_set(2), 4, 9, 3, FOLLOW_NONE, GRANT_E, '0),
           other_tid, other_gen);
  repeat (2) @(negedge clk);

  // Answer before any BackInv has left
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit1, 0), 0,
             "InvAck of a block whose BackInv has not left");
  expect_ack(make_ack(OP_WBDATA, 44, tid, gen, base + 1, '0, 0), 0,
             "WbData of a block whose BackInv has not left");

  // Reports of another use or another tracker count for nothing
  report_backinvs(tid, gen - 1, bit1);
  report_backinvs(other_tid, other_gen, bit1);
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit1, 0), 0,
             "InvAck after reports of another generation and tracker");

  // A report counts from the cycle after it
  report = push_report(cycle + 1, tid, gen, bit1);
  serial = push_ack(cycle + 1, make_ack(OP_INVACK, 44, tid, gen, base, bit1, 0), 0, -1);
  while (!ack_done.exists(serial)) @(negedge clk);
  directed_check(report_cycle.exists(report), "report not driven");
  directed_check(ack_result[serial] == 0, "InvAck accepted in the cycle of its BackInv report");
  expect_ack(make_ack(OP_WBDATA, 44, tid, gen, base + 1, '0, 0), 1,
             "WbData after the BackInv report");
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit1, 0), 1,
             "InvAck after the BackInv report");

  // The remaining blocks still wait for their own reports
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit6, 0), 0,
             "InvAck of the last block while its BackInv waits");
  report_backinvs(tid, gen, bit4);
  expect_ack(make_ack(OP_WBDATA, 44, tid, gen, base + 6, '0, 0), 0,
             "WbData of the last block while its BackInv waits");
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit4, 0), 1, "InvAck, second block");
  repeat (6) @(negedge clk);
  directed_check(srch.free_count == NUM_TRACKERS - 2,
                 "region victim retired with a BackInv not yet sent");
  report_backinvs(tid, gen, bit6);
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit6, 0), 1, "InvAck, last block");
  expect_ack(make_ack(OP_COMPACK, 9, other_tid, other_gen, block_addr(2, 2, 0, 3), '0, 0), 1,
             "CompAck of the other tracker");
  wait_free(NUM_TRACKERS, 10, "region victim retire");

  // A report for the retired use does not carry over to the next use of the id
  report_backinvs(tid, gen, bit1);
  s5_alloc(d, tid, gen);
  repeat (2) @(negedge clk);
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit1, 0), 0,
             "InvAck of a new use after a report of the old one");
  report_backinvs(tid, gen, bit1 | bit4 | bit6);
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit1, 0), 1, "new use, first block");
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit4, 0), 1, "new use, second block");
  expect_ack(make_ack(OP_INVACK, 44, tid, gen, base, bit6, 0), 1, "new use, last block");
  wait_free(NUM_TRACKERS, 10, "new use retire");
  settle();
endtask

// Recovery awaits one InvAck from every core
task automatic case_recovery();
  int tid;
  bit [GEN_W-1:0] gen;
  bit [BADDR_W-1:0] base = block_addr(2, 3, 0, 3);
  bzd_trk_alloc_t d = blank_alloc();
  bit [GROUP_BLOCKS-1:0] mask = bzd_region_mask(base, 3'd3);
  int serial;
  $display("case: recovery of a region entry");
  auto_report = 0;
  d.kind = TRK_RECOVER;
  d.addr = base;
  d.region_lock = 1'b1;
  d.rlog = 3'd3;
  d.set = test_set(2);
  d.pending_cores = '1;
  d.pending_blocks = recover_blocks(d);
  d.count = 8'(NUM_CORES);
  s5_alloc(d, tid, gen);
  report_snoops(tid, gen, '1, mask);
  for (int core = 0; core < NUM_CORES - 1; core++)
    serial = push_ack(cycle, make_ack(OP_INVACK, (core * 37) % NUM_CORES, tid, gen, base, mask, 0),
                      1, -1);
  while (!ack_done.exists(serial)) @(negedge clk);
  expect_ack(make_ack(OP_INVACK, 0, tid, gen, base, mask, 0), 0, "second InvAck from core 0");
  repeat (6) @(negedge clk);
  directed_check(srch.free_count == NUM_TRACKERS - 1, "recovery retired before the 128th InvAck");
  expect_ack(make_ack(OP_INVACK, (127 * 37) % NUM_CORES, tid, gen, base, mask, 0), 1,
             "128th InvAck");
  wait_free(NUM_TRACKERS, 10, "recovery retire");
  auto_report = 1;
  settle();
endtask

// Block victims and recoveries take a core's answer only after its own Inv or BackInv has left
task automatic case_snoop_early_ack();
  int tid;
  int serial;
  int report;
  bit [GEN_W-1:0] gen;
  bzd_trk_alloc_t d = blank_alloc();
  bit [BADDR_W-1:0] addr = block_addr(3, 2, 5, 3);
  bit [GROUP_BLOCKS-1:0] own = GROUP_BLOCKS'(1) << addr[3:0];
  bit [NUM_CORES-1:0] first_ten = NUM_CORES'(16'h03ff);
  $display("case: block victim and recovery acknowledgements ahead of their snoops");
  d.kind = TRK_EVICT_BLOCK;
  d.addr = addr;
  d.set = test_set(3);
  d.way_mask = NUM_WAYS'(1) << 4;
  d.requester = 7'd30;
  d.pending_cores = core_bit(30);
  d.count = 8'd1;
  s5_alloc(d, tid, gen);
  repeat (2) @(negedge clk);

  // Answer an EM victim before its BackInv has left
  expect_ack(make_ack(OP_INVACK, 30, tid, gen, addr, own, 0), 0,
             "EM victim InvAck before its BackInv");
  expect_ack(make_ack(OP_INVACK, 30, tid, gen, addr, '0, 0), 0,
             "EM victim InvAck with an Inv mask before its BackInv");
  expect_ack(make_ack(OP_WBDATA, 30, tid, gen, addr, '0, 0), 0,
             "EM victim WbData before its BackInv");

  // Reports of another use or another core count for nothing
  report_snoops(tid, gen - 1, core_bit(30), own);
  report_snoops(tid, gen, core_bit(31), own);
  expect_ack(make_ack(OP_INVACK, 30, tid, gen, addr, own, 0), 0,
             "EM victim InvAck after reports of another generation and core");

  // A report counts from the cycle after it
  report = push_report(cycle + 1, tid, gen, own, 30);
  serial = push_ack(cycle + 1, make_ack(OP_WBDATA, 30, tid, gen, addr, '0, 0), 0, -1);
  while (!ack_done.exists(serial)) @(negedge clk);
  directed_check(report_cycle.exists(report), "report not driven");
  directed_check(ack_result[serial] == 0, "WbData accepted in the cycle of its BackInv report");
  expect_ack(make_ack(OP_WBDATA, 30, tid, gen, addr, '0, 0), 1, "EM victim WbData");
  expect_ack(make_ack(OP_INVACK, 30, tid, gen, addr, own, 0), 1, "EM victim InvAck");
  wait_free(NUM_TRACKERS, 10, "EM victim retire");

  // An S victim takes each sharer's InvAck after that sharer's Inv
  d.requester = 7'd0;
  d.pending_cores = core_bit(2) | core_bit(5);
  d.count = 8'd2;
  s5_alloc(d, tid, gen);
  report_snoops(tid, gen, core_bit(5), '0);
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 0, "S victim InvAck before its Inv");
  expect_ack(make_ack(OP_INVACK, 5, tid, gen, addr, '0, 0), 1, "S victim InvAck after its Inv");
  report_snoops(tid, gen, core_bit(2), '0);
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 1, "S victim last InvAck");
  wait_free(NUM_TRACKERS, 10, "S victim retire");

  // A recovery takes each core's answer after that core's BackInv
  auto_report = 0;
  d = blank_alloc();
  d.kind = TRK_RECOVER;
  d.addr = addr;
  d.set = test_set(3);
  d.pending_cores = '1;
  d.pending_blocks = recover_blocks(d);
  d.count = 8'(NUM_CORES);
  s5_alloc(d, tid, gen);
  report_snoops(tid, gen, first_ten, own);
  expect_ack(make_ack(OP_INVACK, 10, tid, gen, addr, own, 0), 0,
             "recovery InvAck of a core whose BackInv waits");
  expect_ack(make_ack(OP_WBDATA, 10, tid, gen, addr, '0, 0), 0,
             "recovery WbData of a core whose BackInv waits");
  expect_ack(make_ack(OP_WBDATA, 3, tid, gen, addr, '0, 0), 1, "recovery WbData after its BackInv");
  for (int core = 0; core < 10; core++)
    expect_ack(make_ack(OP_INVACK, core, tid, gen, addr, own, 0), 1,
               "recovery InvAck after its BackInv");
  repeat (6) @(negedge clk);
  directed_check(srch.free_count == NUM_TRACKERS - 1,
                 "recovery retired with BackInvs not yet sent");
  report_snoops(tid, gen, ~first_ten, own);
  for (int core = 10; core < NUM_CORES; core++)
    serial = push_ack(cycle, make_ack(OP_INVACK, core, tid, gen, addr, own, 0), 1, -1);
  while (!ack_done.exists(serial)) @(negedge clk);
  wait_free(NUM_TRACKERS, 10, "recovery retire");
  auto_report = 1;
  settle();
endtask

// A request takes a core's InvAck, FwdAck or FwdData only after its own snoop to that core
// has left
task automatic case_request_early_ack();
  int tid;
  int serial;
  int report;
  int rejected_before;
  bit [GEN_W-1:0] gen;
  bit seen;
  bzd_llc_cmd_t cmd;
  bzd_msg_t msg;
  bit [BADDR_W-1:0] addr = block_addr(2, 3, 6, 3);
  $display("case: request acknowledgements ahead of their snoops");
  rejected_before = model.stat_rejected;

  // Answer a GetM on S before its Invs have left
  s5_alloc(req_alloc(addr, test_set(2), 6, 11, 60, FOLLOW_READSEND, GRANT_M,
                     core_bit(2) | core_bit(5)), tid, gen);
  repeat (2) @(negedge clk);
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 0, "InvAck before its Inv");
  expect_ack(make_ack(OP_INVACK, 5, tid, gen, addr, '0, 0), 0, "second InvAck before its Inv");

  // Reports of another use or another core count for nothing
  report_snoops(tid, gen - 1, core_bit(2), '0);
  report_snoops(tid, gen, core_bit(5), '0);
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 0,
             "InvAck after reports of another generation and core");
  expect_ack(make_ack(OP_INVACK, 5, tid, gen, addr, '0, 0), 1, "InvAck after its Inv");
  expect_no_follow(6, "one InvAck of two after its early copies");

  // A report counts from the cycle after it
  report = push_report(cycle + 1, tid, gen, '0, 2);
  serial = push_ack(cycle + 1, make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 0, -1);
  while (!ack_done.exists(serial)) @(negedge clk);
  directed_check(report_cycle.exists(report), "Inv report not driven");
  directed_check(ack_result[serial] == 0, "InvAck accepted in the cycle of its Inv report");
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 1, "last InvAck after its Inv");
  wait_follow(1, 40, seen, cmd, msg);
  directed_check(seen && cmd.op == LLC_READSEND && cmd.core == 11 && cmd.txn == 60,
                 "ReadSend M after the InvAcks that followed their Invs");
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 0, "duplicate InvAck after its Inv");
  expect_ack(make_ack(OP_COMPACK, 11, tid, gen, addr, '0, 0), 1, "CompAck of the GetM");
  wait_free(NUM_TRACKERS, 10, "GetM retire");

  // Answer a forward before it has left, then after
  s5_alloc(req_alloc(addr, test_set(2), 6, 12, 61, FOLLOW_FWD, GRANT_M, core_bit(9)), tid, gen);
  repeat (2) @(negedge clk);
  expect_ack(make_ack(OP_FWDDATA, 9, tid, gen, addr, '0, 0), 0, "FwdData before its FwdGetM");
  expect_ack(make_ack(OP_FWDACK, 9, tid, gen, addr, '0, 0), 0, "FwdAck before its FwdGetM");
  expect_no_follow(6, "FwdAck before its FwdGetM");
  expect_ack(make_ack(OP_COMPACK, 12, tid, gen, addr, '0, 0), 1, "CompAck ahead of the forward");
  repeat (6) @(negedge clk);
  directed_check(srch.free_count == NUM_TRACKERS - 1, "forward retired on an early FwdAck");
  report = push_report(cycle + 1, tid, gen, '0, 9);
  serial = push_ack(cycle + 1, make_ack(OP_FWDACK, 9, tid, gen, addr, '0, 0), 0, -1);
  while (!ack_done.exists(serial)) @(negedge clk);
  directed_check(report_cycle.exists(report), "forward report not driven");
  directed_check(ack_result[serial] == 0, "FwdAck accepted in the cycle of its forward report");
  expect_ack(make_ack(OP_FWDDATA, 9, tid, gen, addr, '0, 0), 1, "FwdData after its FwdGetM");
  expect_ack(make_ack(OP_FWDACK, 9, tid, gen, addr, '0, 0), 1, "FwdAck after its FwdGetM");
  wait_follow(1, 40, seen, cmd, msg);
  directed_check(seen && cmd.op == LLC_READSEND && cmd.core == 12 && cmd.grant == GRANT_M,
                 "ReadSend M after the FwdAck with data_sent 0");
  expect_ack(make_ack(OP_FWDACK, 9, tid, gen, addr, '0, 0), 0, "duplicate FwdAck");
  wait_free(NUM_TRACKERS, 10, "forward retire");
  repeat (REJECT_MAX + 2) @(negedge clk);
  directed_check(model.stat_rejected - rejected_before == 9, $sformatf(
                 "%0d rejections, expected 9", model.stat_rejected - rejected_before));
  settle();
endtask

// An answer that response in marked as taken no later than its snoop's flit is rejected even
// when the tracker awaits it, and the tracker still takes the real answer. A block victim's
// InvAck must echo the mask of the snoop that its core received.
task automatic case_marked_answers();
  int tid;
  bit [GEN_W-1:0] gen;
  bit seen;
  bzd_llc_cmd_t cmd;
  bzd_msg_t msg;
  bzd_trk_alloc_t d;
  bit [BADDR_W-1:0] addr = block_addr(0, 2, 7, 3);
  bit [BADDR_W-1:0] base = block_addr(0, 3, 0, 3);
  bit [3:0] first = base[3:0];
  bit [GROUP_BLOCKS-1:0] own = GROUP_BLOCKS'(1) << addr[3:0];
  bit [GROUP_BLOCKS-1:0] presence;
  int rejected_before = model.stat_rejected;
  int awaited_before = model.stat_marked_awaited;
  $display("case: answers marked as taken ahead of their snoops");

  // Mark InvAcks of a GetM on S after their Invs have left
  s5_alloc(req_alloc(addr, test_set(0), 7, 11, 90, FOLLOW_READSEND, GRANT_M,
                     core_bit(2) | core_bit(5)), tid, gen);
  report_snoops(tid, gen, core_bit(2) | core_bit(5), '0);
  expect_marked(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), "marked InvAck to a request");
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 1, "InvAck after its marked copy");
  expect_marked(make_ack(OP_INVACK, 5, tid, gen, addr, '0, 0), "marked last InvAck");
  expect_no_follow(6, "last InvAck marked");
  expect_ack(make_ack(OP_INVACK, 5, tid, gen, addr, '0, 0), 1, "last InvAck after its marked copy");
  wait_follow(1, 40, seen, cmd, msg);
  directed_check(seen && cmd.op == LLC_READSEND && cmd.core == 11 && cmd.txn == 90,
                 "ReadSend M after the unmarked InvAcks");
  expect_ack(make_ack(OP_COMPACK, 11, tid, gen, addr, '0, 0), 1, "CompAck of the GetM");
  wait_free(NUM_TRACKERS, 10, "GetM retire");

  // Mark the FwdData and FwdAck of a forward
  s5_alloc(req_alloc(addr, test_set(0), 7, 12, 91, FOLLOW_FWD, GRANT_M, core_bit(9)), tid, gen);
  report_snoops(tid, gen, core_bit(9), '0);
  expect_marked(make_ack(OP_FWDDATA, 9, tid, gen, addr, '0, 0), "marked FwdData");
  expect_marked(make_ack(OP_FWDACK, 9, tid, gen, addr, '0, 1), "marked FwdAck");
  expect_ack(make_ack(OP_COMPACK, 12, tid, gen, addr, '0, 0), 1, "CompAck ahead of the FwdAck");
  repeat (6) @(negedge clk);
  directed_check(srch.free_count == NUM_TRACKERS - 1, "forward retired on a marked FwdAck");
  expect_ack(make_ack(OP_FWDDATA, 9, tid, gen, addr, '0, 0), 1, "FwdData after its marked copy");
  expect_ack(make_ack(OP_FWDACK, 9, tid, gen, addr, '0, 1), 1, "FwdAck after its marked copy");
  expect_no_follow(6, "FwdAck with data sent");
  wait_free(NUM_TRACKERS, 10, "forward retire");

  // Mark an EM victim's answers, and refuse an InvAck that drops the BackInv's mask
  d = blank_alloc();
  d.kind = TRK_EVICT_BLOCK;
  d.addr = addr;
  d.set = test_set(0);
  d.way_mask = NUM_WAYS'(1) << 7;
  d.requester = 7'd30;
  d.pending_cores = core_bit(30);
  d.count = 8'd1;
  s5_alloc(d, tid, gen);
  report_snoops(tid, gen, core_bit(30), own);
  expect_marked(make_ack(OP_WBDATA, 30, tid, gen, addr, '0, 0), "marked EM victim WbData");
  expect_marked(make_ack(OP_INVACK, 30, tid, gen, addr, own, 0), "marked EM victim InvAck");
  expect_ack(make_ack(OP_INVACK, 30, tid, gen, addr, '0, 0), 0,
             "EM victim InvAck with a zero mask after its BackInv");
  expect_ack(make_ack(OP_WBDATA, 30, tid, gen, addr, '0, 0), 1, "EM victim WbData");
  expect_ack(make_ack(OP_INVACK, 30, tid, gen, addr, own, 0), 1, "EM victim InvAck");
  wait_free(NUM_TRACKERS, 10, "EM victim retire");

  // Refuse an S victim's InvAck that carries the block's bit, and mark one
  d.requester = 7'd0;
  d.pending_cores = core_bit(2) | core_bit(5);
  d.count = 8'd2;
  s5_alloc(d, tid, gen);
  report_snoops(tid, gen, core_bit(2) | core_bit(5), '0);
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, own, 0), 0,
             "S victim InvAck with the block's bit after its Inv");
  expect_marked(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), "marked S victim InvAck");
  expect_ack(make_ack(OP_INVACK, 2, tid, gen, addr, '0, 0), 1, "S victim InvAck");
  expect_ack(make_ack(OP_INVACK, 5, tid, gen, addr, '0, 0), 1, "S victim last InvAck");
  wait_free(NUM_TRACKERS, 10, "S victim retire");

  // Mark a region victim's answers for a block whose BackInv has left
  presence = (GROUP_BLOCKS'(1) << (first + 2)) | (GROUP_BLOCKS'(1) << (first + 5));
  d = blank_alloc();
  d.kind = TRK_EVICT_REGION;
  d.addr = base;
  d.region_lock = 1'b1;
  d.rlog = 3'd3;
  d.set = test_set(0);
  d.way_mask = NUM_WAYS'(1) << 8;
  d.requester = 7'd7;
  d.pending_cores = core_bit(7);
  d.pending_blocks = presence;
  d.count = 8'd2;
  s5_alloc(d, tid, gen);
  report_backinvs(tid, gen, presence);
  expect_marked(make_ack(OP_WBDATA, 7, tid, gen, base + 2, '0, 0), "marked region WbData");
  expect_marked(make_ack(OP_INVACK, 7, tid, gen, base, GROUP_BLOCKS'(1) << (first + 2), 0),
                "marked region InvAck");
  expect_ack(make_ack(OP_WBDATA, 7, tid, gen, base + 2, '0, 0), 1, "region WbData");
  expect_ack(make_ack(OP_INVACK, 7, tid, gen, base, GROUP_BLOCKS'(1) << (first + 2), 0), 1,
             "region InvAck, first block");
  expect_ack(make_ack(OP_INVACK, 7, tid, gen, base, GROUP_BLOCKS'(1) << (first + 5), 0), 1,
             "region InvAck, last block");
  wait_free(NUM_TRACKERS, 10, "region victim retire");

  repeat (REJECT_MAX + 2) @(negedge clk);
  directed_check(model.stat_rejected - rejected_before == 11, $sformatf(
                 "%0d rejections, expected 11", model.stat_rejected - rejected_before));
  directed_check(model.stat_marked_awaited - awaited_before == 9, $sformatf(
                 "%0d marked answers otherwise awaited, expected 9",
                 model.stat_marked_awaited - awaited_before));
  settle();
endtask

// A park naming a tracker that retired up to a few cycles earlier is ready at once
task automatic case_park_after_retire();
  $display("case: park behind a tracker that has just retired");
  for (int gap = 0; gap <= 4; gap++) begin
    int tid;
    bit [GEN_W-1:0] gen;
    bit found;
    bit [RQ_W-1:0] id;
    bzd_req_t shown;
    bit [BADDR_W-1:0] addr = block_addr(3, 1, gap, 3);
    bzd_req_t req = make_req(OP_GETS, 40 + gap, gap, addr);
    s5_alloc(req_alloc(addr, test_set(3), gap, 9, gap, FOLLOW_NONE, GRANT_E, '0), tid, gen);
    repeat (3) @(negedge clk);
    void'(push_ack(cycle + 1, make_ack(OP_COMPACK, 9, tid, gen, addr, '0, 0), 0, -1));
    @(negedge clk);
    repeat (gap) @(negedge clk);
    s5_park(req, wait_on(WAIT_TRACKER, tid, gen, test_set(3)), 0, '0);
    s1_issue(8, found, id, shown);
    directed_check(found && shown == req, $sformatf(
                   "entry parked %0d cycles after the CompAck was not issued", gap));
    repeat (5) @(negedge clk);
  end

  // Park behind an older generation of a reused tracker, behind WAIT_NONE and behind an empty set
  begin
    int tid;
    bit [GEN_W-1:0] gen;
    bit found;
    bit [RQ_W-1:0] id;
    bzd_req_t shown;
    bzd_wait_t waits[3];
    bit [BADDR_W-1:0] addr = block_addr(3, 2, 0, 3);
    s5_alloc(req_alloc(addr, test_set(3), 0, 9, 1, FOLLOW_NONE, GRANT_E, '0), tid, gen);
    waits[0] = wait_on(WAIT_TRACKER, tid, gen - 1, test_set(3));
    waits[1] = wait_on(WAIT_NONE, 0, 0, test_set(3));
    waits[2] = wait_on(WAIT_SET, 0, 0, test_set(2));
    for (int i = 0; i < 3; i++) begin
      bzd_req_t req = make_req(OP_GETM, 50 + i, i, block_addr(3, 3, i, 3));
      s5_park(req, waits[i], 0, '0);
      s1_issue(8, found, id, shown);
      directed_check(found && shown == req, $sformatf(
                     "entry waiting on %s not ready at once", model.wait_text(waits[i])));
      repeat (4) @(negedge clk);
    end
    expect_ack(make_ack(OP_COMPACK, 9, tid, gen, addr, '0, 0), 1, "CompAck");
  end
  settle();
endtask

// Wake by tracker, by set and for free trackers, with the hold on new requests
task automatic case_wake();
  int t1, t2, t3;
  bit [GEN_W-1:0] g1, g2, g3;
  bit found;
  bit [RQ_W-1:0] id;
  bzd_req_t shown;
  bzd_req_t req;
  bit [BADDR_W-1:0] a1 = block_addr(0, 1, 0, 3);
  bit [BADDR_W-1:0] a2 = block_addr(0, 1, 1, 3);
  bit [BADDR_W-1:0] a3 = block_addr(2, 1, 0, 3);
  $display("case: wake by tracker, by set and for free trackers");

  // Wake on the named tracker only
  s5_alloc(req_alloc(a1, test_set(0), 0, 1, 1, FOLLOW_NONE, GRANT_E, '0), t1, g1);
  s5_alloc(req_alloc(a2, test_set(0), 1, 2, 2, FOLLOW_NONE, GRANT_E, '0), t2, g2);
  req = make_req(OP_GETS, 60, 1, a1);
  s5_park(req, wait_on(WAIT_TRACKER, t1, g1, test_set(0)), 0, '0);
  expect_not_ready(10, "entry shown before its tracker retired");
  expect_ack(make_ack(OP_COMPACK, 2, t2, g2, a2, '0, 0), 1, "CompAck of another tracker");
  expect_not_ready(8, "entry woken by another tracker's retirement");
  expect_ack(make_ack(OP_COMPACK, 1, t1, g1, a1, '0, 0), 1, "CompAck of the named tracker");
  s1_issue(8, found, id, shown);
  directed_check(found && shown == req, "entry not woken by its tracker");
  repeat (4) @(negedge clk);

  // Wake on any tracker of the set
  s5_alloc(req_alloc(a1, test_set(0), 0, 1, 3, FOLLOW_NONE, GRANT_E, '0), t1, g1);
  s5_alloc(req_alloc(a2, test_set(0), 1, 2, 4, FOLLOW_NONE, GRANT_E, '0), t2, g2);
  s5_alloc(req_alloc(a3, test_set(2), 1, 3, 5, FOLLOW_NONE, GRANT_E, '0), t3, g3);
  req = make_req(OP_GETM, 61, 2, block_addr(0, 3, 3, 3));
  s5_park(req, wait_on(WAIT_SET, 0, 0, test_set(0)), 0, '0);
  expect_not_ready(8, "set entry shown with its set locked");
  expect_ack(make_ack(OP_COMPACK, 3, t3, g3, a3, '0, 0), 1, "CompAck in another set");
  expect_not_ready(8, "set entry woken by another set");
  expect_ack(make_ack(OP_COMPACK, 2, t2, g2, a2, '0, 0), 1, "CompAck in the set");
  s1_issue(8, found, id, shown);
  directed_check(found && shown == req, "set entry not woken by a retirement in its set");
  repeat (4) @(negedge clk);
  expect_ack(make_ack(OP_COMPACK, 1, t1, g1, a1, '0, 0), 1, "CompAck");
  settle();

  // With every tracker taken, wait for any retirement and hold new requests meanwhile
  fill_pool(NUM_TRACKERS);
  directed_check(srch.free_count == 0, $sformatf(
                 "free_count %0d with the pool full", srch.free_count));
  req = make_req(OP_GETS, 62, 3, block_addr(0, 3, 4, 3));
  s5_park(req, wait_on(WAIT_FREE, 0, 0, test_set(0)), 0, '0);
  repeat (3) @(negedge clk);
  directed_check(srch.rq_hold_new === 1'b1,
                 "rq_hold_new low while the oldest entry waits for free trackers");
  expect_not_ready(6, "free entry shown before any retirement");
  for (int i = 0; i < NUM_TRACKERS; i++) begin
    if (model.trk[i].active && model.trk[i].data.set == test_set(3)) begin
      expect_ack(make_ack(
                 OP_COMPACK,
                 model.trk[i].data.requester,
                 i,
                 model.trk[i].gen,
                 model.trk[i].data.addr,
                 '0,
                 0
                 ), 1, "CompAck of any tracker");
      break;
    end
  end
  s1_issue(8, found, id, shown);
  directed_check(found && shown == req, "free entry not woken by a retirement");
  repeat (6) @(negedge clk);
  directed_check(srch.rq_hold_new === 1'b0, "rq_hold_new high with the retry queue empty");
  finish_compacks();
  settle();
endtask

// Take trackers until `count` are active, one simple request tracker per block
task automatic fill_pool(int count);
  int needed;
  @(negedge clk);
  needed = count - (NUM_TRACKERS - int'(srch.free_count));
  for (int n = 0; n < needed; n++) begin
    int tid;
    bit [GEN_W-1:0] gen;
    s5_alloc(req_alloc(
             block_addr(
                 3, n / 8 % 4, n % 8, 3
             ) + BADDR_W'(n / 32) * 64,
             test_set(
                 3
             ),
             n % 16,
             30 + n % 64,
             n,
             FOLLOW_NONE,
             GRANT_E,
             '0
             ), tid, gen);
  end
  repeat (2) @(negedge clk);
endtask

// Ready entries issue oldest first, whatever order they woke in
task automatic case_oldest_first();
  int tids[3];
  bit [GEN_W-1:0] gens[3];
  bit [BADDR_W-1:0] addrs[3];
  bzd_req_t reqs[5];
  int waits_on[5] = '{0, 1, 0, -1, 2};
  bit found;
  bit [RQ_W-1:0] id;
  bzd_req_t shown;
  $display("case: oldest ready entry first");
  for (int i = 0; i < 3; i++) begin
    addrs[i] = block_addr(1, 0, i, 3);
    s5_alloc(req_alloc(addrs[i], test_set(1), i, 10 + i, i, FOLLOW_NONE, GRANT_E, '0), tids[i],
             gens[i]);
  end
  for (int i = 0; i < 5; i++) begin
    reqs[i] = make_req(OP_GETS, 70 + i, i, block_addr(2, 2, i, 3));
    if (waits_on[i] < 0) s5_park(reqs[i], wait_on(WAIT_NONE, 0, 0, '0), 0, '0);
    else
      s5_park(reqs[i], wait_on(WAIT_TRACKER, tids[waits_on[i]], gens[waits_on[i]], test_set(1)), 0,
              '0);
  end

  // Issue the one that needs nothing
  s1_issue(6, found, id, shown);
  directed_check(found && shown == reqs[3], "WAIT_NONE entry not issued first");

  // Wake entry 1, then entries 0 and 2 while entry 1 waits unissued
  expect_ack(make_ack(OP_COMPACK, 11, tids[1], gens[1], addrs[1], '0, 0), 1,
             "CompAck of tracker 1");
  repeat (4) @(negedge clk);
  directed_check(srch.rq_valid && srch.rq_req == reqs[1], "entry woken first is not shown");
  expect_ack(make_ack(OP_COMPACK, 10, tids[0], gens[0], addrs[0], '0, 0), 1,
             "CompAck of tracker 0");
  repeat (4) @(negedge clk);
  for (int n = 0; n < 3; n++) begin
    s1_issue(4, found, id, shown);
    directed_check(found && shown == reqs[n], $sformatf("issue %0d is not the oldest ready entry", n
                   ));
  end
  expect_ack(make_ack(OP_COMPACK, 12, tids[2], gens[2], addrs[2], '0, 0), 1,
             "CompAck of tracker 2");
  s1_issue(8, found, id, shown);
  directed_check(found && shown == reqs[4], "last entry not issued");
  settle();
endtask

// A retried lookup re-parks into its own entry while the queue is full
task automatic case_full_queue_repark();
  int tid;
  bit [GEN_W-1:0] gen;
  bit found;
  bit [RQ_W-1:0] id;
  bzd_req_t shown;
  bzd_req_t reqs[RETRY_DEPTH];
  bzd_req_t order[$];
  bit [BADDR_W-1:0] addr = block_addr(3, 3, 7, 3);
  $display("case: re-park into a full retry queue");
  s5_alloc(req_alloc(addr, test_set(3), 3, 1, 1, FOLLOW_NONE, GRANT_E, '0), tid, gen);
  for (int i = 0; i < RETRY_DEPTH; i++) begin
    reqs[i] = make_req(OP_GETS, i, 100 + i, block_addr(i % 4, i / 8, i % 8, 3));
    if (i == RETRY_DEPTH - 1) s5_park(reqs[i], wait_on(WAIT_NONE, 0, 0, '0), 0, '0);
    else s5_park(reqs[i], wait_on(WAIT_TRACKER, tid, gen, test_set(3)), 0, '0);
  end
  repeat (2) @(negedge clk);
  directed_check(srch.rq_free == 0, $sformatf("rq_free %0d with 32 entries parked", srch.rq_free));

  // Issue the youngest, search as a retried lookup and re-park it
  s1_issue(6, found, id, shown, 0);
  directed_check(found && shown == reqs[RETRY_DEPTH-1],
                 "WAIT_NONE entry not issued from the full queue");
  s1_search(reqs[RETRY_DEPTH-1].addr, test_set(3), 1'b1, id);
  repeat (2) @(negedge clk);
  directed_check(srch.rq_hit === 1'b1, "retried lookup does not see the older entry of its region");
  s5_park(reqs[RETRY_DEPTH-1], wait_on(WAIT_TRACKER, tid, gen, test_set(3)), 1'b1, id);
  repeat (2) @(negedge clk);
  directed_check(srch.rq_free == 0, "re-park changed the free count of a full queue");
  directed_check(!srch.rq_valid, "entry ready again without its tracker retiring");

  // Release everything and issue in age order
  expect_ack(make_ack(OP_COMPACK, 1, tid, gen, addr, '0, 0), 1, "CompAck");
  for (int n = 0; n < RETRY_DEPTH; n++) begin
    s1_issue(6, found, id, shown);
    if (found) order.push_back(shown);
  end
  directed_check(order.size() == RETRY_DEPTH, $sformatf("%0d of 32 entries issued", order.size()));
  foreach (order[i])
    directed_check(order[i] == reqs[i], $sformatf("issue %0d out of age order", i));
  settle();
endtask

// Locks, way masks and the S2 sampling point of the search
task automatic case_search_locks();
  int tids[4];
  bit [GEN_W-1:0] gens[4];
  int late_tid;
  bit [GEN_W-1:0] late_gen;
  bit blk_hit, reg_hit, rq_hit;
  bit [NUM_WAYS-1:0] way_lock;
  bit [BADDR_W-1:0] addr = block_addr(2, 0, 2, 3);
  bit [BADDR_W-1:0] late_addr = block_addr(0, 0, 7, 3);
  int ways[4] = '{0, 3, 5, 7};
  $display("case: search results and their timing");
  for (int i = 0; i < 3; i++)
    s5_alloc(req_alloc(
             block_addr(2, 0, i + 2, 3), test_set(2), ways[i], 1, i, FOLLOW_NONE, GRANT_E, '0),
             tids[i], gens[i]);
  s5_alloc(req_alloc(block_addr(3, 0, 0, 3), test_set(3), ways[3], 1, 3, FOLLOW_NONE, GRANT_E, '0),
           tids[3], gens[3]);
  search_result(addr, test_set(2), blk_hit, reg_hit, rq_hit, way_lock);
  directed_check(blk_hit && !reg_hit && way_lock == 16'h0029, $sformatf(
                 "search: blk %0d reg %0d ways %h", blk_hit, reg_hit, way_lock));
  search_result(addr + 4, test_set(2), blk_hit, reg_hit, rq_hit, way_lock);
  directed_check(!blk_hit, "block lock matched another block of its region");

  // Search one cycle before, in and after the cycle of an allocation
  fork
    begin
      @(negedge clk);
      s5_alloc(req_alloc(late_addr, test_set(0), 11, 2, 9, FOLLOW_NONE, GRANT_E, '0), late_tid,
               late_gen);
    end
    for (int i = 0; i < 3; i++) s1_search(late_addr, test_set(0), 1'b0, '0);
  join
  repeat (4) @(negedge clk);
  expect_ack(make_ack(OP_COMPACK, 2, late_tid, late_gen, late_addr, '0, 0), 1, "CompAck");

  // Search every cycle around a retirement
  fork
    expect_ack(make_ack(OP_COMPACK, 1, tids[1], gens[1], block_addr(2, 0, 3, 3), '0, 0), 1,
               "CompAck");
    for (int i = 0; i < 8; i++) s1_search(block_addr(2, 0, 3, 3), test_set(2), 1'b0, '0);
  join
  expect_ack(make_ack(OP_COMPACK, 1, tids[1], gens[1], block_addr(2, 0, 3, 3), '0, 0), 0,
             "late CompAck");
  repeat (4) @(negedge clk);
  finish_compacks();
  settle();
endtask

// Send the CompAck of every tracker that waits only for it
task automatic finish_compacks();
  foreach (model.trk[i]) begin
    if (model.trk[i].active && model.trk[i].data.kind == TRK_REQ && model.trk[i].data.expect_compack &&
        !model.trk[i].compack_seen && model.trk[i].count == 0 && !model.trk[i].follow_owed)
      void'(push_ack(
          cycle,
          make_ack(
              OP_COMPACK,
              model.trk[i].data.requester,
              i,
              model.trk[i].gen,
              model.trk[i].data.addr,
              '0,
              0
          ),
          1,
          -1
      ));
  end
endtask

task automatic run_directed();
  case_compack_first();
  case_forward_follow();
  case_inv_follow();
  case_never_snooped();
  case_stale_generation();
  case_region_victim();
  case_marked_answers();
  case_region_early_ack();
  case_snoop_early_ack();
  case_request_early_ack();
  case_recovery();
  case_recovery_sizes();
  case_recovery_hold();
  case_recovery_reduced_mask();
  case_park_after_retire();
  case_wake();
  case_oldest_first();
  case_full_queue_repark();
  case_search_locks();
  foreach (model.stat_wait_kind[i])
    $display(
        "parks waiting on kind %0d: %0d, woken: %0d",
        i,
        model.stat_wait_kind[i],
        model.stat_wake_kind[i]
    );
  $display(
      "directed: %0d allocations, %0d retirements, %0d accepted, %0d rejected, %0d ReadSend, %0d GrantM",
      model.stat_allocs, model.stat_retires, model.stat_accepted, model.stat_rejected,
      model.stat_follow_llc, model.stat_follow_rsp);
  directed_check(model.stat_allocs == model.stat_retires, "allocations and retirements differ");
endtask
