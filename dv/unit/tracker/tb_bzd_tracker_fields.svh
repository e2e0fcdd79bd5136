// Unused acknowledgement fields

// A region victim must ignore the mask of a WbData, which that message does not use
task automatic case_wbdata_mask_ignored();
  int tid;
  bit [GEN_W-1:0] gen;
  bit [BADDR_W-1:0] base = block_addr(2, 5, 0, 3);
  bit [3:0] first = base[3:0];
  bzd_trk_alloc_t d = blank_alloc();
  $display("case: WbData with a nonzero mask field to a region victim");
  d.kind = TRK_EVICT_REGION;
  d.addr = base;
  d.region_lock = 1'b1;
  d.rlog = 3'd3;
  d.set = test_set(2);
  d.way_mask = NUM_WAYS'(1) << 3;
  d.requester = 7'd12;
  d.pending_cores = core_bit(12);
  d.pending_blocks = (GROUP_BLOCKS'(1) << (first + 2)) | (GROUP_BLOCKS'(1) << (first + 5));
  d.count = 8'd2;
  s5_alloc(d, tid, gen);
  report_backinvs(tid, gen, d.pending_blocks);

  // Send the written-back block with every mask bit set, then answer both BackInvs
  expect_ack(make_ack(OP_WBDATA, 12, tid, gen, base + 5, '1, 0), 1,
             "WbData of a present block with a nonzero mask");
  expect_ack(make_ack(OP_INVACK, 12, tid, gen, base, GROUP_BLOCKS'(1) << (first + 2), 0), 1,
             "InvAck of the other block after the WbData");
  expect_ack(make_ack(OP_INVACK, 12, tid, gen, base, GROUP_BLOCKS'(1) << (first + 5), 0), 1,
             "InvAck of the written-back block");
  expect_no_follow(6, "region victim");
  wait_free(NUM_TRACKERS, 10, "region victim retire");
  settle();
endtask

// Forwarded requests must ignore the mask of their FwdAck, FwdData and CompAck
task automatic case_forward_mask_ignored();
  int tid;
  bit [GEN_W-1:0] gen;
  bit [BADDR_W-1:0] addr = block_addr(3, 1, 4, 3);
  bzd_trk_alloc_t d;
  bit seen;
  bzd_llc_cmd_t cmd;
  bzd_msg_t msg;
  $display("case: forward acknowledgements with a nonzero mask field");
  d = req_alloc(addr, test_set(3), 4, 20, 9, FOLLOW_FWD, GRANT_S, core_bit(21));
  s5_alloc(d, tid, gen);
  report_snoops(tid, gen, core_bit(21), '0);
  expect_ack(make_ack(OP_FWDDATA, 21, tid, gen, addr, '1, 0), 1, "FwdData with a nonzero mask");
  expect_ack(make_ack(OP_FWDACK, 21, tid, gen, addr, '1, 1), 1, "FwdAck with a nonzero mask");
  expect_ack(make_ack(OP_COMPACK, 20, tid, gen, addr, '1, 0), 1, "CompAck with a nonzero mask");
  wait_follow(1'b1, 20, seen, cmd, msg);
  directed_check(!seen, "a forward sent a ReadSend");
  wait_free(NUM_TRACKERS, 10, "forward retire");
  settle();
endtask

task automatic run_field_cases();
  case_wbdata_mask_ignored();
  case_forward_mask_ignored();
  $display("fields: %0d allocations, %0d retirements, %0d accepted, %0d rejected", model.stat_allocs,
           model.stat_retires, model.stat_accepted, model.stat_rejected);
  directed_check(model.stat_allocs == model.stat_retires, "allocations and retirements differ");
endtask
