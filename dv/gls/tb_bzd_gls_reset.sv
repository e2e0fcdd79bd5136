// Netlist reset from unknown state

`timescale 1ns / 1ps

module tb_bzd_gls_reset;

  localparam int unsigned FLIT_W = 128;
  localparam int unsigned RESET_CYCLES = 2;
  localparam int unsigned WALK_CYCLES = 256;
  localparam int unsigned RUN_CYCLES = 800;
  localparam int unsigned REQUEST_CYCLE = 400;
  localparam int unsigned FIRST_FLIT_LIMIT = 8;
  localparam int unsigned STATUS_PERIOD = 16;

  localparam logic [6:0] HOME = 7'd5;
  localparam logic [7:0] CORE = 8'd17;
  localparam logic [7:0] TXN = 8'd33;
  localparam logic [41:0] BLOCK = {22'd1, 10'd3, HOME, 3'd2};
  localparam logic [31:0] ID_VALUE = 32'h425A_4401;
  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [11:0] STATUS_ADDR = 12'h008;
  localparam logic [4:0] OP_GETS = 5'd1;
  localparam logic [1:0] LLC_READ_SEND = 2'd1;
  localparam logic [1:0] GRANT_E = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic req_in_valid = 1'b0;
  logic req_in_ready;
  logic req_in_head = 1'b0;
  logic req_in_tail = 1'b0;
  logic [FLIT_W-1:0] req_in_flit = '0;
  logic rsp_in_valid = 1'b0;
  logic rsp_in_ready;
  logic rsp_in_head = 1'b0;
  logic rsp_in_tail = 1'b0;
  logic [FLIT_W-1:0] rsp_in_flit = '0;
  logic snp_out_valid;
  logic snp_out_head;
  logic snp_out_tail;
  logic [FLIT_W-1:0] snp_out_flit;
  logic rsp_out_valid;
  logic rsp_out_head;
  logic rsp_out_tail;
  logic [FLIT_W-1:0] rsp_out_flit;
  logic llc_req_valid;
  logic [1:0] llc_req_op;
  logic [41:0] llc_req_addr;
  logic [6:0] llc_req_core;
  logic [7:0] llc_req_txn;
  logic [1:0] llc_req_grant;
  logic [5:0] llc_req_tracker;
  logic [7:0] llc_req_gen;
  logic [511:0] llc_req_data;
  logic llc_rsp_ready;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int errors = 0;
  int cycle = 0;
  bit out_of_reset = 1'b0;
  bit reset_edge_seen = 1'b0;
  int ready_cycle = -1;
  int walk_end_cycle = -1;
  int accept_cycle = -1;
  int llc_cycle = -1;
  int apb_reads = 0;

  always #1.39 clk = ~clk;

  bzd_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .home_id(HOME),
      .req_in_valid(req_in_valid),
      .req_in_ready(req_in_ready),
      .req_in_head(req_in_head),
      .req_in_tail(req_in_tail),
      .req_in_flit(req_in_flit),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_ready(rsp_in_ready),
      .rsp_in_head(rsp_in_head),
      .rsp_in_tail(rsp_in_tail),
      .rsp_in_flit(rsp_in_flit),
      .snp_out_valid(snp_out_valid),
      .snp_out_head(snp_out_head),
      .snp_out_tail(snp_out_tail),
      .snp_out_flit(snp_out_flit),
      .snp_out_credit(1'b0),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_head(rsp_out_head),
      .rsp_out_tail(rsp_out_tail),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_credit(1'b0),
      .llc_req_valid(llc_req_valid),
      .llc_req_ready(1'b1),
      .llc_req_op(llc_req_op),
      .llc_req_addr(llc_req_addr),
      .llc_req_core(llc_req_core),
      .llc_req_txn(llc_req_txn),
      .llc_req_grant(llc_req_grant),
      .llc_req_tracker(llc_req_tracker),
      .llc_req_gen(llc_req_gen),
      .llc_req_data(llc_req_data),
      .llc_rsp_valid(1'b0),
      .llc_rsp_ready(llc_rsp_ready),
      .llc_rsp_op(2'd0),
      .llc_rsp_addr(42'd0),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(32'd0),
      .pstrb(4'd0),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // Report one failed check with its cycle
  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // Check every control output at mid-cycle, after the outputs have settled
  always @(negedge clk) begin
    if (!rst_n && reset_edge_seen) begin
      if (req_in_ready !== 1'b0) fail($sformatf("req_in_ready is %b in reset", req_in_ready));
      if (rsp_in_ready !== 1'b0) fail($sformatf("rsp_in_ready is %b in reset", rsp_in_ready));
      if (llc_rsp_ready !== 1'b0) fail($sformatf("llc_rsp_ready is %b in reset", llc_rsp_ready));
      if (snp_out_valid !== 1'b0) fail($sformatf("snp_out_valid is %b in reset", snp_out_valid));
      if (rsp_out_valid !== 1'b0) fail($sformatf("rsp_out_valid is %b in reset", rsp_out_valid));
      if (llc_req_valid !== 1'b0) fail($sformatf("llc_req_valid is %b in reset", llc_req_valid));
      if (irq !== 1'b0) fail($sformatf("irq is %b in reset", irq));
    end
    if (out_of_reset) begin
      check_known("req_in_ready", req_in_ready);
      check_known("rsp_in_ready", rsp_in_ready);
      check_known("llc_rsp_ready", llc_rsp_ready);
      check_known("snp_out_valid", snp_out_valid);
      check_known("snp_out_head", snp_out_head);
      check_known("snp_out_tail", snp_out_tail);
      check_known("rsp_out_valid", rsp_out_valid);
      check_known("rsp_out_head", rsp_out_head);
      check_known("rsp_out_tail", rsp_out_tail);
      check_known("llc_req_valid", llc_req_valid);
      check_known("pready", pready);
      check_known("pslverr", pslverr);
      check_known("irq", irq);
      if (snp_out_valid === 1'b1 && $isunknown(snp_out_flit)) fail("snp_out_flit unknown while valid");
      if (rsp_out_valid === 1'b1 && $isunknown(rsp_out_flit)) fail("rsp_out_flit unknown while valid");
      if (llc_req_valid === 1'b1 && $isunknown(
              {llc_req_op, llc_req_addr, llc_req_core, llc_req_txn, llc_req_grant, llc_req_tracker, llc_req_gen}
          )) begin
        fail("llc_req command unknown while valid");
      end
      if (cycle < WALK_CYCLES && req_in_ready !== 1'b0) fail("req_in_ready high during the reset walk");
      if (req_in_ready === 1'b1 && ready_cycle < 0) ready_cycle = cycle;
    end
  end

  task automatic check_known(input string name, input logic value);
    if ($isunknown(value)) fail($sformatf("%s is %b", name, value));
  endtask

  // Read one register over APB, setup then access phase
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (pready !== 1'b1) fail($sformatf("pready is %b in the access phase of 0x%03h", pready, address));
    if (pslverr !== 1'b0) fail($sformatf("pslverr is %b on a read of 0x%03h", pslverr, address));
    if ($isunknown(prdata)) fail($sformatf("prdata of 0x%03h is %h", address, prdata));
    data = prdata;
    apb_reads++;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Send one GetS header flit and wait for its acceptance
  task automatic send_gets();
    logic [FLIT_W-1:0] flit;
    flit = '0;
    flit[4:0] = OP_GETS;
    flit[12:5] = CORE;
    flit[20:13] = {1'b0, HOME};
    flit[36:29] = TXN;
    flit[92:51] = BLOCK;
    req_in_valid <= 1'b1;
    req_in_head  <= 1'b1;
    req_in_tail  <= 1'b1;
    req_in_flit  <= flit;
    do @(negedge clk); while (req_in_ready !== 1'b1 && cycle < RUN_CYCLES);
    if (req_in_ready === 1'b1) accept_cycle = cycle;
    @(posedge clk);
    req_in_valid <= 1'b0;
    req_in_head  <= 1'b0;
    req_in_tail  <= 1'b0;
    req_in_flit  <= '0;
  endtask

  // Count cycles from the end of reset
  always @(posedge clk) begin
    if (out_of_reset) cycle <= cycle + 1;
    if (!rst_n) reset_edge_seen <= 1'b1;
  end

  // Check the first LLC command after the GetS against the decision table
  always @(negedge clk) begin
    if (accept_cycle >= 0 && llc_cycle < 0 && llc_req_valid === 1'b1) begin
      llc_cycle = cycle;
      if (llc_req_op !== LLC_READ_SEND) fail($sformatf("llc_req_op %0d, expected ReadSend", llc_req_op));
      if (llc_req_addr !== BLOCK) fail($sformatf("llc_req_addr 0x%h, expected 0x%h", llc_req_addr, BLOCK));
      if (llc_req_core !== CORE[6:0]) fail($sformatf("llc_req_core %0d, expected %0d", llc_req_core, CORE));
      if (llc_req_txn !== TXN) fail($sformatf("llc_req_txn %0d, expected %0d", llc_req_txn, TXN));
      if (llc_req_grant !== GRANT_E) fail($sformatf("llc_req_grant %0d, expected E", llc_req_grant));
      if (llc_req_gen !== 8'd1) fail($sformatf("llc_req_gen %0d, expected 1", llc_req_gen));
    end
  end

  initial begin
    logic [31:0] data;

    // Hold reset from time 0 with every input known
    $display("Reset for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    out_of_reset <= 1'b1;

    // Read ID in the first cycle after reset
    apb_read(ID_ADDR, data);
    if (data !== ID_VALUE) fail($sformatf("ID reads 0x%08h, expected 0x%08h", data, ID_VALUE));
    $display("cycle %0d: ID 0x%08h", cycle, data);

    // Poll STATUS through the reset walk
    while (cycle < REQUEST_CYCLE) begin
      repeat (STATUS_PERIOD) @(posedge clk);
      apb_read(STATUS_ADDR, data);
      if (!data[0] && walk_end_cycle < 0) begin
        walk_end_cycle = cycle;
        $display("cycle %0d: reset walk done, STATUS 0x%08h", cycle, data);
      end
    end

    // Send one GetS to an empty directory and wait for its ReadSend
    $display("cycle %0d: GetS from core %0d for block 0x%h", cycle, CORE, BLOCK);
    send_gets();
    if (accept_cycle < 0) fail("the GetS was never accepted");
    else $display("cycle %0d: GetS accepted", accept_cycle);
    while (cycle < RUN_CYCLES) @(posedge clk);

    // Judge the run
    if (ready_cycle < 0) fail("req_in_ready never rose, so normal operation was not reached");
    if (walk_end_cycle < 0) fail("STATUS never showed the reset walk done");
    if (llc_cycle < 0) fail("no LLC command after the GetS");
    else if (llc_cycle - accept_cycle > FIRST_FLIT_LIMIT) begin
      fail($sformatf("ReadSend %0d cycles after the GetS, limit %0d", llc_cycle - accept_cycle, FIRST_FLIT_LIMIT));
    end
    $display("req_in_ready rose at cycle %0d, ReadSend at cycle %0d, %0d APB reads, %0d cycles checked", ready_cycle,
             llc_cycle, apb_reads, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
