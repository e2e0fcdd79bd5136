// Tracker unit testbench

module tb_bzd_tracker;
  import bzd_pkg::*;
  import bzd_tracker_ref_pkg::*;

  localparam bit [HOME_W-1:0] HOME = 7'd21;
  localparam int NUM_TEST_SETS = 4;
  localparam int LOOKUP_DEPTH = 5;

  typedef struct {
    int due;
    int serial;
    bzd_ack_t ack;
    bit early;
    bit legit;
    int use_serial;
    int report_serial;
  } ack_item_t;

  typedef struct {
    int due;
    int serial;
    bit [TRK_W-1:0] tid;
    bit [GEN_W-1:0] gen;
    bit [CORE_W-1:0] core;
    bit [GROUP_BLOCKS-1:0] mask;
  } report_item_t;

  typedef struct {
    bit valid;
    bit retried;
    bit [RQ_W-1:0] rq_id;
    bzd_req_t req;
    bit [SET_W-1:0] set;
    int issue_cycle;
    bit conflict;
    bzd_wait_t conflict_wait;
    bit [NUM_WAYS-1:0] extra_lock;
  } lookup_t;

  typedef struct {
    int cycle;
    int use_serial;
    bzd_ack_t ack;
  } sent_ack_t;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  bzd_ctl_if ctl ();
  bzd_search_if srch ();
  bzd_ack_if ack ();
  bzd_follow_if fol ();
  bzd_sent_if sent ();
  bzd_event_if ev ();
  bzd_recover_if rcv ();
  bzd_msg_if pace ();

  bzd_tracker u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .srch (srch),
      .ack  (ack),
      .fol  (fol),
      .sent (sent),
      .rcv  (rcv),
      .ev   (ev)
  );

  // Send recovery BackInvs through the pacer, which the hold gates
  logic recover_alloc;
  logic [GROUP_BLOCKS-1:0] recover_mask;

  assign recover_alloc = srch.alloc_valid[0] && (srch.alloc_data[0].kind == TRK_RECOVER);

  // Pace the mask that the recovery is allocated with, as the eviction unit does
  assign recover_mask = srch.alloc_data[0].pending_blocks;

  bzd_evict_pacer u_pacer (
      .clk            (clk),
      .rst_n          (rst_n),
      .interval       (ctl.pace),
      .capture_valid  (recover_alloc),
      .capture_recover(1'b1),
      .capture_tid    (srch.alloc_tid[0]),
      .capture_gen    (srch.alloc_gen[0]),
      .capture_owner  ('0),
      .capture_addr   (srch.alloc_data[0].addr),
      .capture_blocks (recover_mask),
      .hold           (rcv.hold),
      .pace           (pace)
  );

  bzd_tracker_ref model;
  string test_name;
  int errors = 0;
  int directed_checks = 0;

  // Acknowledgement stream and its results
  ack_item_t ack_queue[$];
  ack_item_t ack_current;
  bit ack_busy = 0;
  int ack_serial = 0;
  bit ack_result[int];
  bit ack_done[int];
  sent_ack_t sent_acks[$];
  int legit_rejected = 0;

  // Inv and BackInv reports, and hostile early acknowledgements that hold back a report
  report_item_t report_queue[$];
  int report_serial = 0;
  int report_cycle[int];
  int hostile_hold[int];

  // Recovery BackInvs taken from the pacer, reported to the trackers when auto_report is set
  int pace_ready_percent = 100;
  bit auto_report = 1;
  bit last_pace_stall = 0;
  bzd_msg_t last_pace_msg;
  int pace_cycle[$];
  bzd_msg_t pace_log[$];

  // Follow-up sink
  int ready_percent = 100;
  bit last_rsp_stall = 0;
  bit last_llc_stall = 0;
  bzd_msg_t last_rsp_msg;
  bzd_llc_cmd_t last_llc_cmd;
  int follow_seen_llc = 0;
  int follow_seen_rsp = 0;
  bzd_llc_cmd_t follow_llc_log[$];
  bzd_msg_t follow_rsp_log[$];

  // Stimulus controls
  int ack_delay_min = 3;
  int ack_delay_max = 40;
  int hostile_percent = 0;
  int marked_percent = 0;
  int need_way_percent = 30;
  int recover_permille = 4;
  int hot_set_percent = 0;
  int regions_in_use = 4;
  int issue_percent = 70;
  bit random_running = 0;
  bit random_issue = 0;
  lookup_t pipe[LOOKUP_DEPTH];
  int request_serial = 0;
  int recent_alloc_cycle[2];
  bzd_trk_alloc_t recent_alloc[2][2];
  bit recent_alloc_valid[2][2];

  sample_t previous;
  ack_item_t previous_item;
  int reset_cycles = 0;
  bit have_previous = 0;

  function automatic void directed_check(bit condition, string message);
    directed_checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Address of block `index` of region `region` in test set `set_index`
  function automatic bit [BADDR_W-1:0] block_addr(int set_index, int region, int index,
                                                  bit [RLOG_W-1:0] rlog);
    bit [BADDR_W-1:0] base;
    base = {BADDR_W'(region + 1), test_set(set_index), HOME} << rlog;
    return base | BADDR_W'(index);
  endfunction

  function automatic bit [SET_W-1:0] test_set(int set_index);
    case (set_index)
      0: return 10'd5;
      1: return 10'd300;
      2: return 10'd301;
      default: return 10'd1000;
    endcase
  endfunction

  function automatic bzd_trk_alloc_t blank_alloc();
    bzd_trk_alloc_t d;
    d = '0;
    d.rlog = ctl.rlog;
    return d;
  endfunction

  // A recovery carries its BackInv mask in its pending blocks, here the whole block or region
  function automatic bit [GROUP_BLOCKS-1:0] recover_blocks(bzd_trk_alloc_t d);
    return d.region_lock ? bzd_region_mask(d.addr, d.rlog) : GROUP_BLOCKS'(1) << d.addr[3:0];
  endfunction

  function automatic bit [NUM_CORES-1:0] core_bit(int core);
    return NUM_CORES'(1) << core;
  endfunction

  // Pulse inputs fall after every edge and payloads turn to junk
  initial begin
    forever begin
      @(posedge clk);
      #1;
      srch.srch_valid = 1'b0;
      srch.srch_rq_valid = 1'b0;
      srch.srch_addr = {$urandom(), $urandom()};
      srch.srch_set = 10'($urandom());
      srch.srch_rq_id = 5'($urandom());
      for (int slot = 0; slot < 2; slot++) begin
        srch.alloc_valid[slot] = 1'b0;
        srch.alloc_data[slot] = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
      end
      srch.park_valid = 1'b0;
      srch.park_rq_valid = 1'b0;
      srch.park_req = {$urandom(), $urandom(), $urandom()};
      srch.park_wait = $urandom();
      srch.done_valid = 1'b0;
      srch.done_rq_id = 5'($urandom());
      srch.rq_ready = 1'b0;
    end
  end

  // Sample every cycle just before the edge and run the model one cycle behind
  initial begin
    forever begin
      sample_t s;
      @(negedge clk);
      #4;
      s.cycle = cycle;
      s.rlog = ctl.rlog;
      s.srch_valid = srch.srch_valid;
      s.srch_addr = srch.srch_addr;
      s.srch_set = srch.srch_set;
      s.srch_rq_valid = srch.srch_rq_valid;
      s.srch_rq_id = srch.srch_rq_id;
      s.blk_hit = srch.blk_hit;
      s.blk_wait = srch.blk_wait;
      s.reg_hit = srch.reg_hit;
      s.reg_wait = srch.reg_wait;
      s.rq_hit = srch.rq_hit;
      s.rq_wait = srch.rq_wait;
      s.way_lock = srch.way_lock;
      s.free_count = int'(srch.free_count);
      for (int slot = 0; slot < 2; slot++) begin
        s.alloc_tid[slot]   = srch.alloc_tid[slot];
        s.alloc_gen[slot]   = srch.alloc_gen[slot];
        s.alloc_valid[slot] = srch.alloc_valid[slot];
        s.alloc_data[slot]  = srch.alloc_data[slot];
      end
      s.park_valid = srch.park_valid;
      s.park_req = srch.park_req;
      s.park_wait = srch.park_wait;
      s.park_rq_valid = srch.park_rq_valid;
      s.park_rq_id = srch.park_rq_id;
      s.done_valid = srch.done_valid;
      s.done_rq_id = srch.done_rq_id;
      s.rq_valid = srch.rq_valid;
      s.rq_ready = srch.rq_ready;
      s.rq_id = srch.rq_id;
      s.rq_req = srch.rq_req;
      s.rq_free = int'(srch.rq_free);
      s.rq_hold_new = srch.rq_hold_new;
      s.rq_pair = srch.rq_pair;
      s.retiring = srch.retiring;
      s.ack_valid = ack.valid;
      s.ack_ready = ack.ready;
      s.ack = ack.ack;
      s.ack_early = ack.early;
      s.ack_accept = ack.accept;
      s.sent_valid = sent.valid;
      s.sent_tid = sent.tid;
      s.sent_gen = sent.gen;
      s.sent_core = sent.core;
      s.sent_mask = sent.mask;
      s.fol_rsp_valid = fol.rsp_valid;
      s.fol_rsp_ready = fol.rsp_ready;
      s.fol_rsp_msg = fol.rsp_msg;
      s.fol_llc_valid = fol.llc_valid;
      s.fol_llc_ready = fol.llc_ready;
      s.fol_llc_cmd = fol.llc_cmd;
      s.ev = ev.ev;
      s.log_valid = ev.log_valid;
      s.log = ev.log;
      s.idle = ctl.idle;
      s.hold = rcv.hold;
      s.pace_valid = pace.valid;
      s.pace_ready = pace.ready;
      s.pace_msg = pace.msg;
      if (!rst_n) begin
        if (reset_cycles > 0) begin
          directed_check(ack.ready !== 1'b1, "ack ready high in reset");
          directed_check(fol.rsp_valid !== 1'b1 && fol.llc_valid !== 1'b1,
                         "follow-up valid in reset");
        end
        reset_cycles++;
        have_previous  = 0;
        last_rsp_stall = 0;
        last_llc_stall = 0;
        last_pace_stall = 0;
      end else begin
        reset_cycles = 0;
        check_handshakes(s);
        if (have_previous) model.step(previous, s.free_count);
        if (have_previous) after_step(previous, previous_item);
        previous = s;
        previous_item = ack_current;
        have_previous = 1;
      end
    end
  end

  // A waiting follow-up keeps its valid and payload
  function automatic void check_handshakes(sample_t s);
    if (last_rsp_stall)
      directed_check(s.fol_rsp_valid === 1'b1 && s.fol_rsp_msg == last_rsp_msg,
                     "GrantM follow-up changed while waiting");
    if (last_llc_stall)
      directed_check(s.fol_llc_valid === 1'b1 && s.fol_llc_cmd == last_llc_cmd,
                     "ReadSend follow-up changed while waiting");
    if (last_pace_stall)
      directed_check(s.pace_valid === 1'b1 && s.pace_msg == last_pace_msg,
                     "recovery BackInv changed while waiting");
    last_pace_stall = s.pace_valid && !s.pace_ready;
    last_pace_msg = s.pace_msg;
    last_rsp_stall = s.fol_rsp_valid && !s.fol_rsp_ready;
    last_llc_stall = s.fol_llc_valid && !s.fol_llc_ready;
    last_rsp_msg   = s.fol_rsp_msg;
    last_llc_cmd   = s.fol_llc_cmd;
    directed_check(!$isunknown(
                   {
                     s.ack_ready,
                     s.fol_rsp_valid,
                     s.fol_llc_valid,
                     s.rq_valid,
                     s.free_count,
                     s.rq_free,
                     s.rq_hold_new,
                     s.idle,
                     s.hold,
                     s.pace_valid
                   }
                   ), "unknown value on a control output");
    if (s.ack_valid) directed_check(!$isunknown(s.ack_accept) || !s.ack_ready, "unknown accept");
  endfunction

  // Acknowledgement results, follow-up records and the cache's answers
  function automatic void after_step(sample_t s, ack_item_t item);
    if (s.ack_valid && s.ack_ready) begin
      ack_result[item.serial] = model.last_screen;
      ack_done[item.serial]   = 1;
      if (item.legit && !model.last_screen) begin
        legit_rejected++;
        $display("cycle %0d: note, the model rejects the testbench's own %s", s.cycle,
                 model.ack_text(s.ack));
      end
      if (model.last_screen && s.ack.opcode != OP_FWDDATA && s.ack.opcode != OP_WBDATA) begin
        sent_ack_t sent;
        sent.cycle = s.cycle;
        sent.use_serial = item.use_serial;
        sent.ack = s.ack;
        sent_acks.push_back(sent);
        if (sent_acks.size() > 256) void'(sent_acks.pop_front());
      end
    end
    if (s.pace_valid && s.pace_ready) begin
      pace_cycle.push_back(s.cycle);
      pace_log.push_back(s.pace_msg);
      if (auto_report) answer_backinv(s.cycle, s.pace_msg);
    end
    if (s.fol_llc_valid && s.fol_llc_ready) begin
      follow_seen_llc++;
      follow_llc_log.push_back(s.fol_llc_cmd);
      if (random_running) schedule_compack(s.cycle, s.fol_llc_cmd.tracker);
    end
    if (s.fol_rsp_valid && s.fol_rsp_ready) begin
      follow_seen_rsp++;
      follow_rsp_log.push_back(s.fol_rsp_msg);
      if (random_running) schedule_compack(s.cycle, s.fol_rsp_msg.tracker);
    end
    if (random_running) begin
      for (int slot = 0; slot < 2; slot++)
      if (s.alloc_valid[slot])
        answer_allocation(s.cycle, s.alloc_tid[slot], s.alloc_gen[slot], s.alloc_data[slot]);
    end
  endfunction

  // Queue an acknowledgement, kept in due order
  function automatic int push_ack(int due, bzd_ack_t a, bit legit, int use_serial,
                                  int report = -1, bit early = 0);
    ack_item_t item;
    int position;
    item.due = due;
    item.serial = ack_serial++;
    item.ack = a;
    item.early = early;
    item.legit = legit;
    item.use_serial = use_serial;
    item.report_serial = report;
    position = ack_queue.size();
    while (position > 0 && ack_queue[position-1].due > due) position--;
    ack_queue.insert(position, item);
    return item.serial;
  endfunction

  function automatic bzd_ack_t make_ack(bzd_opcode_e opcode, int src, int tid, bit [GEN_W-1:0] gen,
                                        bit [BADDR_W-1:0] addr, bit [GROUP_BLOCKS-1:0] mask,
                                        bit data_sent);
    bzd_ack_t a;
    a.opcode = opcode;
    a.src = CORE_W'(src);
    a.tracker = TRK_W'(tid);
    a.gen = gen;
    a.addr = addr;
    a.mask = mask;
    a.data_sent = data_sent;
    return a;
  endfunction

  // Queue an Inv or BackInv report, kept in due order
  function automatic int push_report(int due, int tid, bit [GEN_W-1:0] gen,
                                     bit [GROUP_BLOCKS-1:0] mask, int core = 0);
    report_item_t item;
    int position;
    item.due = due;
    item.serial = report_serial++;
    item.tid = TRK_W'(tid);
    item.gen = gen;
    item.core = CORE_W'(core);
    item.mask = mask;
    position = report_queue.size();
    while (position > 0 && report_queue[position-1].due > due) position--;
    report_queue.insert(position, item);
    return item.serial;
  endfunction

  // Hold keys of a region victim's block and of a snooped core
  function automatic int block_key(int tid, int block);
    return tid * GROUP_BLOCKS + block;
  endfunction

  function automatic int core_key(int tid, int core);
    return NUM_TRACKERS * GROUP_BLOCKS + tid * NUM_CORES + core;
  endfunction

  // A report waits while a hostile early acknowledgement of its block or core is unanswered
  function automatic bit held(int key);
    return hostile_hold.exists(key) && !ack_done.exists(hostile_hold[key]);
  endfunction

  function automatic bit report_held(report_item_t item);
    foreach (item.mask[block]) begin
      if (item.mask[block] && held(block_key(item.tid, block))) return 1;
    end
    return held(core_key(item.tid, item.core));
  endfunction

  // Drive one due report per cycle
  initial begin
    sent.valid = 1'b0;
    forever begin
      int pick;
      @(negedge clk);
      pick = -1;
      if (!rst_n) begin
        sent.valid = 1'b0;
        continue;
      end
      foreach (report_queue[i]) begin
        if (pick < 0 && report_queue[i].due <= cycle && !report_held(report_queue[i])) pick = i;
      end
      if (pick >= 0) begin
        report_item_t item;
        item = report_queue[pick];
        report_queue.delete(pick);
        report_cycle[item.serial] = cycle;
        sent.valid = 1'b1;
        sent.tid = item.tid;
        sent.gen = item.gen;
        sent.core = item.core;
        sent.mask = item.mask;
      end else begin
        sent.valid = 1'b0;
        sent.tid = TRK_W'(cycle * 37);
        sent.gen = GEN_W'(cycle * 11);
        sent.core = CORE_W'(cycle * 13);
        sent.mask = GROUP_BLOCKS'(cycle * 40503);
      end
    end
  end

  // An acknowledgement of a reported BackInv may go only after the report's cycle
  function automatic bit ack_free(ack_item_t item);
    if (item.due > cycle) return 0;
    if (item.report_serial < 0) return 1;
    return report_cycle.exists(item.report_serial) && report_cycle[item.report_serial] < cycle;
  endfunction

  // Drive acknowledgements one at a time, holding each until ready
  initial begin
    ack.valid = 1'b0;
    ack.ack   = '0;
    ack.early = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        ack_busy  = 0;
        ack.valid = 1'b0;
        ack.early = 1'b0;
        continue;
      end
      if (ack_busy && have_previous && previous.ack_valid && previous.ack_ready) ack_busy = 0;
      if (!ack_busy) begin
        int pick;
        pick = -1;
        foreach (ack_queue[i]) if (pick < 0 && ack_free(ack_queue[i])) pick = i;
        if (pick >= 0) begin
          ack_current = ack_queue[pick];
          ack_busy = 1;

          // Offer first a copy that response in marked as taken ahead of its snoop
          if (random_running && ack_current.legit && ack_current.ack.opcode != OP_COMPACK &&
              $urandom_range(99) < marked_percent) begin
            ack_current.serial = ack_serial++;
            ack_current.legit = 0;
            ack_current.early = 1;
          end else begin
            ack_queue.delete(pick);
          end
        end
      end
      ack.valid = ack_busy;
      ack.ack   = ack_busy ? ack_current.ack : bzd_ack_t'({$urandom(), $urandom(), $urandom()});
      ack.early = ack_busy ? ack_current.early : 1'($urandom());
    end
  end

  // Snoop port with random ready for the recovery BackInvs
  initial begin
    pace.ready = 1'b0;
    forever begin
      @(negedge clk);
      pace.ready = ($urandom_range(99) < pace_ready_percent);
    end
  end

  // Follow-up sink with random ready
  initial begin
    fol.rsp_ready = 1'b0;
    fol.llc_ready = 1'b0;
    forever begin
      @(negedge clk);
      fol.rsp_ready = ($urandom_range(99) < ready_percent);
      fol.llc_ready = ($urandom_range(99) < ready_percent);
    end
  end

  // Reset for a few cycles and restart the model. Reset ends just after an edge, so the
  // drivers offer their first transfer in the first cycle out of reset.
  task automatic apply_reset(int cycles, bit fresh_model = 0);
    @(negedge clk);
    rst_n = 1'b0;
    ack_queue.delete();
    sent_acks.delete();
    pace_cycle.delete();
    pace_log.delete();
    report_queue.delete();
    hostile_hold.delete();
    repeat (cycles) @(posedge clk);
    #1;
    if (fresh_model) begin
      errors += model.errors;
      model = new();
      model.verbose = $test$plusargs("verbose");
    end
    model.reset();
    foreach (pipe[i]) pipe[i].valid = 0;
    rst_n = 1'b1;
  endtask

  // -------------------------------------------------------------------------------------------
  // Lookup-side helpers for the directed cases

  task automatic s5_alloc(input bzd_trk_alloc_t d0, output int tid, output bit [GEN_W-1:0] gen);
    @(negedge clk);
    directed_check(srch.free_count >= 1, "no free tracker for a directed allocation");
    tid = srch.alloc_tid[0];
    gen = srch.alloc_gen[0];
    srch.alloc_valid[0] = 1'b1;
    srch.alloc_data[0] = d0;
  endtask

  task automatic s5_alloc_pair(input bzd_trk_alloc_t d0, input bzd_trk_alloc_t d1, output int tid0,
                               output bit [GEN_W-1:0] gen0, output int tid1,
                               output bit [GEN_W-1:0] gen1);
    @(negedge clk);
    directed_check(srch.free_count >= 2, "fewer than two free trackers for a directed allocation");
    tid0 = srch.alloc_tid[0];
    gen0 = srch.alloc_gen[0];
    tid1 = srch.alloc_tid[1];
    gen1 = srch.alloc_gen[1];
    srch.alloc_valid[0] = 1'b1;
    srch.alloc_data[0] = d0;
    srch.alloc_valid[1] = 1'b1;
    srch.alloc_data[1] = d1;
  endtask

  task automatic s5_park(bzd_req_t req, bzd_wait_t w, bit own, bit [RQ_W-1:0] id);
    @(negedge clk);
    srch.park_valid = 1'b1;
    srch.park_req = req;
    srch.park_wait = w;
    srch.park_rq_valid = own;
    srch.park_rq_id = id;
  endtask

  task automatic s5_done(bit [RQ_W-1:0] id);
    @(negedge clk);
    srch.done_valid = 1'b1;
    srch.done_rq_id = id;
  endtask

  task automatic s1_search(bit [BADDR_W-1:0] addr, bit [SET_W-1:0] set, bit own, bit [RQ_W-1:0] id);
    @(negedge clk);
    srch.srch_valid = 1'b1;
    srch.srch_addr = addr;
    srch.srch_set = set;
    srch.srch_rq_valid = own;
    srch.srch_rq_id = id;
  endtask

  // Search and return the S3 result
  task automatic search_result(input bit [BADDR_W-1:0] addr, input bit [SET_W-1:0] set,
                               output bit blk_hit, output bit reg_hit, output bit rq_hit,
                               output bit [NUM_WAYS-1:0] way_lock);
    s1_search(addr, set, 1'b0, '0);
    repeat (2) @(negedge clk);
    blk_hit  = srch.blk_hit;
    reg_hit  = srch.reg_hit;
    rq_hit   = srch.rq_hit;
    way_lock = srch.way_lock;
  endtask

  // Issue the shown retry entry, waiting up to a bound. Unless the caller re-parks it, the
  // entry is completed at its S5.
  task automatic s1_issue(input int limit, output bit found, output bit [RQ_W-1:0] id,
                          output bzd_req_t req, input bit auto_done = 1);
    found = 0;
    for (int wait_cycles = 0; wait_cycles < limit && !found; wait_cycles++) begin
      @(negedge clk);
      if (srch.rq_valid) begin
        found = 1;
        id = srch.rq_id;
        req = srch.rq_req;
        srch.rq_ready = 1'b1;
      end
    end
    if (found && auto_done) begin
      fork
        automatic bit [RQ_W-1:0] done_id = id;
        begin
          repeat (3) @(negedge clk);
          s5_done(done_id);
        end
      join_none
    end
  endtask

  // No retry entry is shown for a number of cycles
  task automatic expect_not_ready(int cycles, string what);
    bit shown = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (srch.rq_valid) shown = 1;
    end
    directed_check(!shown, what);
  endtask

  // Send one acknowledgement now and return whether it was accepted
  task automatic send(input bzd_ack_t a, output bit accepted, input bit early = 0);
    int serial = push_ack(cycle, a, 0, -1, -1, early);
    int waited = 0;
    while (!ack_done.exists(
        serial
    ) && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    directed_check(ack_done.exists(serial), $sformatf(
                   "acknowledgement not taken within 50 cycles: %s", model.ack_text(a)));
    accepted = ack_done.exists(serial) ? ack_result[serial] : 0;
  endtask

  task automatic expect_ack(bzd_ack_t a, bit expected, string what);
    bit accepted;
    send(a, accepted);
    directed_check(accepted == expected, $sformatf(
                   "%s: accept %0d, expected %0d", what, accepted, expected));
  endtask

  // Wait for a follow-up on one port, or check that none comes
  task automatic wait_follow(input bit llc, input int limit, output bit seen,
                             output bzd_llc_cmd_t cmd, output bzd_msg_t msg);
    int llc_count_before = follow_seen_llc;
    int rsp_count_before = follow_seen_rsp;
    seen = 0;
    for (int i = 0; i < limit && !seen; i++) begin
      @(negedge clk);
      if (llc && follow_seen_llc > llc_count_before) begin
        seen = 1;
        cmd  = follow_llc_log[$];
      end
      if (!llc && follow_seen_rsp > rsp_count_before) begin
        seen = 1;
        msg  = follow_rsp_log[$];
      end
    end
  endtask

  // Send an answer that response in marked as taken ahead of its snoop
  task automatic expect_marked(bzd_ack_t a, string what);
    bit accepted;
    send(a, accepted, 1);
    directed_check(!accepted, $sformatf("%s: accepted though marked early", what));
  endtask

  task automatic expect_no_follow(int cycles, string what);
    int count_before = follow_seen_llc + follow_seen_rsp;
    repeat (cycles) @(negedge clk);
    directed_check(follow_seen_llc + follow_seen_rsp == count_before, $sformatf(
                   "%s: unexpected follow-up", what));
  endtask

  task automatic wait_free(int expected, int limit, string what);
    int waited = 0;
    while (srch.free_count != expected && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    directed_check(srch.free_count == expected, $sformatf(
                   "%s: free_count %0d, expected %0d", what, srch.free_count, expected));
  endtask

  task automatic settle();
    repeat (8) @(negedge clk);
    wait_free(NUM_TRACKERS, 400, "idle between cases");
    directed_check(srch.rq_free == RETRY_DEPTH, "retry queue not empty between cases");
    repeat (2) @(negedge clk);
    directed_check(ctl.idle === 1'b1, "idle low with every tracker free and the retry queue empty");
  endtask

  function automatic bzd_trk_alloc_t req_alloc(bit [BADDR_W-1:0] addr, bit [SET_W-1:0] set, int way,
                                               int requester, int txn, bit [1:0] follow,
                                               bit [1:0] grant, bit [NUM_CORES-1:0] pending);
    bzd_trk_alloc_t d = blank_alloc();
    d.kind = TRK_REQ;
    d.addr = addr;
    d.set = set;
    d.way_mask = NUM_WAYS'(1) << way;
    d.requester = CORE_W'(requester);
    d.txn = TXN_W'(txn);
    d.follow = follow;
    d.grant = grant;
    d.expect_compack = 1'b1;
    d.pending_cores = pending;
    d.count = PENDING_W'($countones(pending));
    return d;
  endfunction

  function automatic bzd_req_t make_req(bzd_opcode_e opcode, int src, int txn,
                                        bit [BADDR_W-1:0] addr);
    bzd_req_t r;
    r.opcode = opcode;
    r.src = CORE_W'(src);
    r.txn = TXN_W'(txn);
    r.addr = addr;
    r.buf_id = '0;
    return r;
  endfunction

  function automatic bzd_wait_t wait_on(bzd_wait_e kind, int tid, bit [GEN_W-1:0] gen,
                                        bit [SET_W-1:0] set);
    bzd_wait_t w;
    w.kind = kind;
    w.tid  = TRK_W'(tid);
    w.gen  = gen;
    w.set  = set;
    return w;
  endfunction

  `include "tb_bzd_tracker_directed.svh"
  `include "tb_bzd_tracker_recovery.svh"
  `include "tb_bzd_tracker_random.svh"
  `include "tb_bzd_tracker_fields.svh"

  // Run the selected test and report
  initial begin
    rst_n = 1'b0;
    ctl.rlog = 3'd3;
    ctl.hash = 1'b0;
    ctl.lazy = 1'b1;
    ctl.pace = 8'd8;
    ctl.req_stop = 1'b0;
    ctl.init_busy = 1'b0;
    model = new();
    model.verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    $display("tracker testbench: test %s", test_name);
    apply_reset(4);
    if (test_name == "directed" || test_name == "all") run_directed();
    if (test_name == "all") apply_reset(3, 1);
    if (test_name == "random" || test_name == "all") run_random();
    if (test_name == "fields") run_field_cases();
    repeat (4) @(negedge clk);
    errors += model.errors;
    $display("tracker testbench: %0d model checks, %0d directed checks, %0d errors", model.checks,
             directed_checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    int limit;
    if (!$value$plusargs("cycle_limit=%d", limit)) limit = 400000;
    wait (cycle >= limit);
    $error("cycle limit %0d reached", limit);
    $display("TEST FAILED: cycle limit");
    $finish;
  end

endmodule
