// LLC request and response port

module bzd_egress_llc
  import bzd_pkg::*;
#(
    parameter int unsigned WRITES_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Decision queue and tracker follow-ups
    input logic dec_valid,
    input bzd_llc_cmd_t dec_cmd,
    output logic dec_pop,
    input logic fol_valid,
    input bzd_llc_cmd_t fol_cmd,
    output logic fol_pop,

    // Stale PutM buffers from the decision
    input logic drop_valid,
    input logic [BUF_W-1:0] drop_buf,
    output logic drop_push_ready,

    bzd_buf_if.protocol buf_if,

    // LLC request
    output logic llc_req_valid,
    input logic llc_req_ready,
    output logic [1:0] llc_req_op,
    output logic [BADDR_W-1:0] llc_req_addr,
    output logic [CORE_W-1:0] llc_req_core,
    output logic [TXN_W-1:0] llc_req_txn,
    output logic [1:0] llc_req_grant,
    output logic [TRK_W-1:0] llc_req_tracker,
    output logic [GEN_W-1:0] llc_req_gen,
    output logic [BLOCK_BITS-1:0] llc_req_data,

    // LLC response
    input logic llc_rsp_valid,
    output logic llc_rsp_ready,
    input logic [1:0] llc_rsp_op,
    // verilator lint_off UNUSEDSIGNAL
    // Writes complete by count, so the address of a WriteDone is not needed.
    input logic [BADDR_W-1:0] llc_rsp_addr,
    // verilator lint_on UNUSEDSIGNAL

    output logic [WRITES_W-1:0] writes_pending,

    // Flush of a mode change
    input logic flush_req,
    output logic flush_sent,
    output logic flush_done,
    output logic writes_idle
);

  localparam int unsigned NUM_SOURCES = 4;
  localparam int unsigned SRC_DEC = 0;
  localparam int unsigned SRC_FOL = 1;
  localparam int unsigned SRC_WR = 2;
  localparam int unsigned SRC_FLUSH = 3;
  localparam int unsigned DROP_CNT_W = $clog2(REQ_BUFS + 1);

  logic [NUM_SOURCES-1:0] src_valid;
  bzd_llc_cmd_t src_cmd[NUM_SOURCES];
  logic flush_valid;
  bzd_llc_cmd_t flush_cmd;
  logic [NUM_SOURCES-1:0] arb_req;
  logic [NUM_SOURCES-1:0] grant;
  logic hold_valid;
  logic [NUM_SOURCES-1:0] hold_grant;
  bzd_llc_cmd_t cmd;
  logic is_write;
  logic is_readsend;
  logic transfer;

  logic write_free_valid;
  logic [BUF_W-1:0] write_free_id;
  logic wr_sent;
  logic drop_pop_valid;
  logic drop_pop_ready;
  logic [BUF_W-1:0] drop_pop_id;
  // verilator lint_off UNUSEDSIGNAL
  // Drops never outnumber the request buffers, so the queue needs no occupancy.
  logic [DROP_CNT_W-1:0] drop_count;
  // verilator lint_on UNUSEDSIGNAL
  logic write_done;

  // Offer the Flush only behind every other command and every WriteDone
  assign writes_idle = writes_pending == '0;
  assign flush_valid = flush_req && !dec_valid && !fol_valid && !buf_if.wr_valid && writes_idle;

  always_comb begin
    flush_cmd = '0;
    flush_cmd.op = LLC_FLUSH;
  end

  assign src_valid = {flush_valid, buf_if.wr_valid, fol_valid, dec_valid};
  assign src_cmd[SRC_DEC] = dec_cmd;
  assign src_cmd[SRC_FOL] = fol_cmd;
  assign src_cmd[SRC_WR] = buf_if.wr_cmd;
  assign src_cmd[SRC_FLUSH] = flush_cmd;

  // Hold the grant while the LLC bank stalls, so the payload stays put
  assign arb_req = hold_valid ? hold_grant : src_valid;

  bzd_arb_rr #(
      .N(NUM_SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req),
      .advance(transfer),
      .gnt(grant)
  );

  // Record a stalled command. The hold needs no reset of its own, because llc_req_valid is low
  // in reset and clears it at the first edge.
  always_ff @(posedge clk) begin
    hold_valid <= llc_req_valid && !llc_req_ready;
    hold_grant <= grant;
  end

  // Select the granted command
  always_comb begin
    cmd = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (grant[s]) cmd = cmd | src_cmd[s];
    end
  end

  assign is_write = (cmd.op == LLC_WRITE);
  assign is_readsend = (cmd.op == LLC_READSEND);

  // Drive the command, with ReadSend fields and data only where used
  assign llc_req_valid = rst_n && (grant != '0);
  assign llc_req_op = cmd.op;
  assign llc_req_addr = cmd.addr;
  assign llc_req_core = is_readsend ? cmd.core : '0;
  assign llc_req_txn = is_readsend ? cmd.txn : '0;
  assign llc_req_grant = is_readsend ? cmd.grant : '0;
  assign llc_req_tracker = is_readsend ? cmd.tracker : '0;
  assign llc_req_gen = is_readsend ? cmd.gen : '0;
  assign buf_if.rd_id = cmd.buf_id;
  assign llc_req_data = is_write ? buf_if.rd_data : '0;

  assign transfer = llc_req_valid && llc_req_ready;
  assign dec_pop = transfer && grant[SRC_DEC];
  assign fol_pop = transfer && grant[SRC_FOL];
  assign buf_if.wr_ready = transfer && grant[SRC_WR];
  assign flush_sent = transfer && grant[SRC_FLUSH];

  // Free the buffer of a Write in the cycle after it leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_free_valid <= 1'b0;
      wr_sent <= 1'b0;
    end else begin
      write_free_valid <= transfer && is_write;
      wr_sent <= transfer && is_write && grant[SRC_WR];
    end
  end

  always_ff @(posedge clk) begin
    if (transfer && is_write) write_free_id <= cmd.buf_id;
  end

  assign buf_if.sent_valid = wr_sent;

  // Queue drops and free them in cycles without a Write free
  bzd_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(REQ_BUFS)
  ) u_drop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(drop_valid),
      .push_ready(drop_push_ready),
      .push_data(drop_buf),
      .pop_valid(drop_pop_valid),
      .pop_ready(drop_pop_ready),
      .pop_data(drop_pop_id),
      .count(drop_count)
  );

  assign drop_pop_ready = !write_free_valid;
  assign buf_if.free_valid = write_free_valid || drop_pop_valid;
  assign buf_if.free_id = write_free_valid ? write_free_id : drop_pop_id;

  // Count Writes that still wait for their WriteDone
  assign llc_rsp_ready = rst_n;
  assign write_done = llc_rsp_valid && llc_rsp_ready && (llc_rsp_op == LLCR_WRITE_DONE);
  assign flush_done = llc_rsp_valid && llc_rsp_ready && (llc_rsp_op == LLCR_FLUSH_DONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_pending <= '0;
    end else begin
      writes_pending <= writes_pending + WRITES_W'(transfer && is_write) - WRITES_W'(write_done);
    end
  end

endmodule
