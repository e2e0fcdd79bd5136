// Lookup pipeline and directory array testbench

module tb_bzd_lookup;
  import bzd_pkg::*;
  import bzd_lookup_ref_pkg::*;
  import bzd_lookup_board_pkg::*;

  localparam bit [HOME_W-1:0] HOME = 7'd37;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int SWEEP_CORE = 127;

  typedef struct {
    bzd_req_t req;
    int earliest;
  } pending_req_t;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  bzd_ctl_if ctl ();
  bzd_req_if req ();
  bzd_array_if arr ();
  bzd_search_if srch ();
  bzd_victim_if vic ();
  bzd_decide_if decide_table ();
  bzd_egress_if egr ();
  bzd_event_if ev_lookup ();
  bzd_event_if ev_array ();
  bzd_event_if ev_evict ();
  bzd_msg_if pace ();
  bzd_recover_if rcv ();

  bzd_lookup u_lookup (
      .clk    (clk),
      .rst_n  (rst_n),
      .home_id(HOME),
      .ctl    (ctl),
      .req    (req),
      .arr    (arr),
      .srch   (srch),
      .vic    (vic),
      .dec    (decide_table),
      .egr    (egr),
      .ev     (ev_lookup)
  );

  bzd_dirarray u_dirarray (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .arr  (arr),
      .ev   (ev_array)
  );

  bzd_evict u_evict (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .vic  (vic),
      .rcv  (rcv),
      .pace (pace),
      .ev   (ev_evict)
  );

  bzd_proto_decide u_decide (
      .cls(decide_table.cls),
      .dec(decide_table.dec)
  );

  bzd_lookup_board board;
  string test_name;
  int errors = 0;
  int checks = 0;
  bit [RLOG_W-1:0] mode_rlog;
  bit mode_hash;
  bit mode_lazy;

  // Request source
  pending_req_t request_queue[$];
  int request_serial = 0;
  int issue_cycle_of[bzd_req_t];

  function automatic void check(bit condition, string message);
    /*verilator no_inline_task*/
    board.check(condition, message);
  endfunction

  function automatic string req_text(bzd_req_t r);
    /*verilator no_inline_task*/
    return board.req_text(r);
  endfunction

  // Block address of block `index` of region `region` in set `set`
  function automatic bit [BADDR_W-1:0] block_addr(bit [SET_W-1:0] set, int region, int index);
    /*verilator no_inline_task*/
    return region_block_addr(HOME, mode_rlog, mode_hash, set, region, index);
  endfunction

  // Set of bank `bank` at row `row`, from the array's layout
  function automatic bit [SET_W-1:0] bank_set(int bank, int row);
    bit [7:0] r = 8'(row);
    return {r, 2'(bank) ^ r[1:0] ^ r[3:2] ^ r[5:4] ^ r[7:6]};
  endfunction

  function automatic bzd_req_t make_req(bzd_opcode_e opcode, int src, bit [BADDR_W-1:0] addr);
    /*verilator no_inline_task*/
    bzd_req_t r = serial_req(opcode, src, addr, request_serial);
    request_serial++;
    return r;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Drive the request source at the falling edge

  initial begin
    req.valid = 1'b0;
    req.req   = '0;
    forever begin
      @(negedge clk);
      req.valid = rst_n && request_queue.size() > 0 && request_queue[0].earliest <= cycle;
      req.req = req.valid ? request_queue[0].req : bzd_req_t'({$urandom(), $urandom(), $urandom()});
    end
  end

  // Drive the tracker side and the egress free counts just after each edge
  initial begin
    egr.snp_free = EGQ_CNT_W'(SNP_DEC_DEPTH);
    egr.rsp_free = EGQ_CNT_W'(RSP_DEC_DEPTH);
    egr.llc_free = EGQ_CNT_W'(LLC_DEC_DEPTH);
    pace.ready   = 1'b1;
    rcv.hold     = '0;
    forever begin
      @(posedge clk);
      #1;
      drive_tracker_side();
    end
  end

  function automatic void drive_tracker_side();
    bit [TRK_W-1:0] tid[2];
    bit [GEN_W-1:0] gen[2];
    int oldest;
    int at = cycle;
    board.stub.offer(tid, gen);
    srch.free_count = TRK_CNT_W'(board.stub.free_count());
    for (int slot = 0; slot < 2; slot++) begin
      srch.alloc_tid[slot] = tid[slot];
      srch.alloc_gen[slot] = gen[slot];
    end
    oldest = board.stub.oldest_ready();
    srch.rq_valid = rst_n && oldest >= 0;
    srch.rq_id = (oldest >= 0) ? board.stub.rq[oldest].id : '0;
    srch.rq_req = (oldest >= 0) ? board.stub.rq[oldest].req : '0;
    srch.rq_free = RQ_CNT_W'(RETRY_DEPTH - board.stub.rq.size());
    srch.rq_hold_new = board.stub.hold_new();
    srch.rq_pair = oldest >= 0 && board.stub.rq[oldest].wait_on.kind == WAIT_FREE;
    srch.retiring = board.any_retiring(at);
    if (board.result_valid.exists(at)) begin
      srch.blk_hit  = board.result_blk_hit[at];
      srch.blk_wait = board.result_blk_wait[at];
      srch.reg_hit  = board.result_reg_hit[at];
      srch.reg_wait = board.result_reg_wait[at];
      srch.rq_hit   = board.result_rq_hit[at];
      srch.rq_wait  = board.result_rq_wait[at];
      srch.way_lock = board.result_way_lock[at];
      board.result_valid.delete(at);
    end else begin
      srch.blk_hit  = 1'($urandom());
      srch.blk_wait = $urandom();
      srch.reg_hit  = 1'($urandom());
      srch.reg_wait = $urandom();
      srch.rq_hit   = 1'($urandom());
      srch.rq_wait  = $urandom();
      srch.way_lock = 16'($urandom());
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Sample every cycle just before the edge and hand the cycle to the checks

  initial begin
    forever begin
      lookup_sample_t x;
      @(negedge clk);
      #4;
      if (!rst_n) continue;
      x.cycle = cycle;
      x.new_issue = req.valid && req.ready;
      x.req = req.req;
      x.retry_issue = srch.rq_valid && srch.rq_ready;
      x.rq_id = srch.rq_id;
      x.rq_req = srch.rq_req;
      x.init_busy = ctl.init_busy;
      x.pace_interval = (ctl.pace == 0) ? 1 : int'(ctl.pace);
      x.srch_valid = srch.srch_valid;
      x.srch_addr = srch.srch_addr;
      x.srch_set = srch.srch_set;
      x.srch_rq_valid = srch.srch_rq_valid;
      x.srch_rq_id = srch.srch_rq_id;
      for (int slot = 0; slot < 2; slot++) begin
        x.alloc_tid[slot]   = srch.alloc_tid[slot];
        x.alloc_gen[slot]   = srch.alloc_gen[slot];
        x.alloc_valid[slot] = srch.alloc_valid[slot];
        x.alloc_data[slot]  = srch.alloc_data[slot];
      end
      x.park_valid = srch.park_valid;
      x.park_req = srch.park_req;
      x.park_wait = srch.park_wait;
      x.park_rq_valid = srch.park_rq_valid;
      x.park_rq_id = srch.park_rq_id;
      x.done_valid = srch.done_valid;
      x.done_rq_id = srch.done_rq_id;
      x.rq_free = int'(srch.rq_free);
      x.rq_hold_new = srch.rq_hold_new;
      x.rq_pair = srch.rq_pair;
      x.free_count = int'(srch.free_count);
      x.retiring = srch.retiring;
      for (int bank = 0; bank < NUM_BANKS; bank++) x.wb_free[bank] = int'(arr.wb_free[bank]);
      x.trace = u_lookup.trace;
      for (int slot = 0; slot < SNP_SLOTS_PER_LOOKUP; slot++) begin
        x.snp_valid[slot] = egr.snp_valid[slot];
        x.snp_msg[slot]   = egr.snp_msg[slot];
      end
      x.rsp_valid = egr.rsp_valid;
      x.rsp_msg = egr.rsp_msg;
      x.llc_valid = egr.llc_valid;
      x.llc_cmd = egr.llc_cmd;
      x.drop_valid = egr.drop_valid;
      x.drop_buf = egr.drop_buf;
      x.wr_valid = arr.wr_valid;
      x.wr_set = arr.wr_set;
      x.wr_mask = arr.wr_mask;
      for (int way = 0; way < NUM_WAYS; way++) x.wr_entry[way] = arr.wr_entry[way];
      x.pace_valid = pace.valid && pace.ready;
      x.pace_msg = pace.msg;
      x.ev_lookup = ev_lookup.ev;
      x.lookup_log_valid = ev_lookup.log_valid;
      x.lookup_log = ev_lookup.log;
      x.ev_array = ev_array.ev;
      x.array_log_valid = ev_array.log_valid;
      x.array_log = ev_array.log;
      x.array_log_second = ev_array.log_second;
      x.ev_evict = ev_evict.ev;
      x.evict_log_valid = ev_evict.log_valid;
      x.flush_issue = vic.flush_take;
      x.flush_set = vic.flush_set;
      x.report_valid = vic.report_valid;
      x.report_set = vic.report_set;
      x.report_result = vic.report_result;
      if (x.new_issue) begin
        issue_cycle_of[req.req] = cycle;
        void'(request_queue.pop_front());
      end
      board.step(x);
    end
  end

  // Count rewrites of buffered ways and the fewest free write records
  int wbuf_rewrites = 0;
  int wbuf_fewest_free = WB_DEPTH;
  int wbuf_hold_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dirarray.u_wbuf.rewrite) wbuf_rewrites++;
      if (int'(u_dirarray.u_wbuf.free_records) < wbuf_fewest_free)
        wbuf_fewest_free = int'(u_dirarray.u_wbuf.free_records);
    end
  end

  event dump_now;
  logic [WAY_WORD_W-1:0] dump_words[NUM_WAYS][NUM_BANKS][ROWS_PER_BANK];

  // Copy every macro word of the array for the read-back
  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_dump_way
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_dump_bank
      always @(dump_now) begin
        for (int row = 0; row < ROWS_PER_BANK; row++)
        dump_words[way][bank][row] =
              u_dirarray.gen_way[way].u_way.gen_bank[bank].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.memory[row];
      end
    end
  end

  event inject_now;
  int   inject_way;
  int   inject_bank;
  int   inject_row;
  int   inject_bit;

  // Flip one stored bit of a way macro
  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_inject_way
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_inject_bank
      always @(inject_now) begin
        if (inject_way == way && inject_bank == bank)
          u_dirarray.gen_way[way].u_way.gen_bank[bank].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro.inject_flip(
              inject_row, inject_bit);
      end
    end
  end

  `include "tb_bzd_lookup_cases.svh"

  // Run the selected test and report
  initial begin
    int value;
    rst_n = 1'b0;
    mode_rlog = $value$plusargs("rlog=%d", value) ? RLOG_W'(value) : 3'd3;
    mode_hash = $value$plusargs("hash=%d", value) ? 1'(value) : 1'b0;
    mode_lazy = $value$plusargs("lazy=%d", value) ? 1'(value) : 1'b1;
    ctl.rlog = mode_rlog;
    ctl.hash = mode_hash;
    ctl.lazy = mode_lazy;
    ctl.pace = 8'd4;
    ctl.req_stop = 1'b0;
    ctl.walk_start = 1'b0;
    ctl.idle = 1'b0;
    board = new(HOME, mode_rlog, mode_hash, mode_lazy);
    if (!$value$plusargs("test=%s", test_name)) test_name = "hazards";
    board.verbose = $test$plusargs("verbose");
    $display("lookup testbench: test %s, region size %0d, hash %0d, lazy merge %0d", test_name,
             1 << mode_rlog, mode_hash, mode_lazy);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    run_test(test_name);
    wbuf_hold_cycles += board.write_hold_cycles;
    $display(
        "write buffer: %0d rewrites of buffered ways, %0d cycles held for write records, fewest free records %0d",
        wbuf_rewrites, wbuf_hold_cycles, wbuf_fewest_free);
    if (test_name == "all" || test_name == "hazards") begin
      check(wbuf_rewrites > 0, "no capture rewrote a buffered way");
      check(wbuf_hold_cycles > 0, "the write buffer never held an issue");
    end
    errors += board.errors + board.stub.errors;
    $display("lookup testbench: %0d checks, %0d errors", board.checks + checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    int limit;
    if (!$value$plusargs("cycle_limit=%d", limit)) limit = 300000;
    wait (cycle >= limit);
    $error("cycle limit %0d reached", limit);
    $display("TEST FAILED: cycle limit");
    $finish;
  end

endmodule
