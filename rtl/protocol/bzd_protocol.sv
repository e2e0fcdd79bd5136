// Protocol decisions and egress

module bzd_protocol
  import bzd_pkg::*;
#(
    parameter int unsigned SNP_CREDITS = 8,
    parameter int unsigned RSP_CREDITS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [HOME_W-1:0] home_id,

    bzd_decide_if.protocol dec,
    bzd_egress_if.protocol egr,
    bzd_follow_if.protocol fol,
    bzd_sent_if.protocol sent,
    bzd_msg_if.sink pace,
    bzd_msg_if.sink err,
    bzd_buf_if.protocol buf_if,
    bzd_drain_if.llc drain,

    // Snoop out
    output logic snp_out_valid,
    output logic snp_out_head,
    output logic snp_out_tail,
    output logic [FLIT_W-1:0] snp_out_flit,
    input logic snp_out_credit,

    // Response out
    output logic rsp_out_valid,
    output logic rsp_out_head,
    output logic rsp_out_tail,
    output logic [FLIT_W-1:0] rsp_out_flit,
    input logic rsp_out_credit,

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
    input logic [BADDR_W-1:0] llc_rsp_addr,

    bzd_event_if.source ev
);

  localparam int unsigned FOLLOW_DEPTH = 2;
  localparam int unsigned SNP_CNT_W = $clog2(SNP_DEC_DEPTH + 1);
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEC_DEPTH + 1);
  localparam int unsigned LLC_CNT_W = $clog2(LLC_DEC_DEPTH + 1);
  localparam int unsigned FOLLOW_CNT_W = $clog2(FOLLOW_DEPTH + 1);
  localparam int unsigned SNP_SOURCES = 2;
  localparam int unsigned RSP_SOURCES = 3;
  localparam int unsigned WRITES_W = 16;

  logic snp_dec_valid;
  logic snp_dec_pop;
  bzd_msg_t snp_dec_msg;
  logic [SNP_CNT_W-1:0] snp_dec_count;
  logic [SNP_SOURCES-1:0] snp_src_valid;
  bzd_msg_t snp_src_msg[SNP_SOURCES];
  logic [SNP_SOURCES-1:0] snp_src_pop;
  logic snp_dir_inv;
  // verilator lint_off UNUSEDSIGNAL
  // The sent report reads only the tracker, target and mask fields of the flit.
  bzd_hdr_t snp_out_header;
  // verilator lint_on UNUSEDSIGNAL

  logic rsp_dec_valid;
  bzd_msg_t rsp_dec_msg;
  logic [RSP_CNT_W-1:0] rsp_dec_count;
  logic rsp_fol_valid;
  bzd_msg_t rsp_fol_msg;
  logic [RSP_SOURCES-1:0] rsp_src_valid;
  bzd_msg_t rsp_src_msg[RSP_SOURCES];
  logic [RSP_SOURCES-1:0] rsp_src_pop;
  // verilator lint_off UNUSEDSIGNAL
  // The response port never sends a dir_inv descriptor.
  logic rsp_dir_inv;
  // verilator lint_on UNUSEDSIGNAL

  logic llc_dec_valid;
  logic llc_dec_pop;
  bzd_llc_cmd_t llc_dec_cmd;
  logic [LLC_CNT_W-1:0] llc_dec_count;
  logic llc_fol_valid;
  logic llc_fol_pop;
  bzd_llc_cmd_t llc_fol_cmd;

  // verilator lint_off UNUSEDSIGNAL
  // Decision pushes have no ready, since the issue hold keeps room for them. The
  // checker asserts that they fit, and the follow-up queues only need their ready.
  logic rsp_dec_push_ready;
  logic llc_dec_push_ready;
  logic drop_push_ready;
  logic [FOLLOW_CNT_W-1:0] rsp_fol_count;
  logic [FOLLOW_CNT_W-1:0] llc_fol_count;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // Writes still waiting for their WriteDone, which the checker compares with its own
  // count from the LLC port
  logic [WRITES_W-1:0] llc_writes_pending;
  // verilator lint_on UNUSEDSIGNAL

  // Decision table
  bzd_proto_decide u_decide (
      .cls(dec.cls),
      .dec(dec.dec)
  );

  // Snoop decisions, up to two per cycle
  bzd_snoop_queue #(
      .DEPTH(SNP_DEC_DEPTH)
  ) u_snoop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(egr.snp_valid),
      .push_msg(egr.snp_msg),
      .pop_valid(snp_dec_valid),
      .pop_ready(snp_dec_pop),
      .pop_msg(snp_dec_msg),
      .count(snp_dec_count)
  );

  // Snoop out from decisions and paced BackInvs
  assign snp_src_valid = {pace.valid, snp_dec_valid};
  assign snp_src_msg[0] = snp_dec_msg;
  assign snp_src_msg[1] = pace.msg;
  assign snp_dec_pop = snp_src_pop[0];
  assign pace.ready = snp_src_pop[1];

  bzd_egress_flit #(
      .NUM_SOURCES(SNP_SOURCES),
      .CREDITS(SNP_CREDITS),
      .SINGLE_TARGET(2'b10)
  ) u_snoop_port (
      .clk(clk),
      .rst_n(rst_n),
      .home_id(home_id),
      .src_valid(snp_src_valid),
      .src_msg(snp_src_msg),
      .src_pop(snp_src_pop),
      .out_valid(snp_out_valid),
      .out_head(snp_out_head),
      .out_tail(snp_out_tail),
      .out_flit(snp_out_flit),
      .out_credit(snp_out_credit),
      .dir_inv_sent(snp_dir_inv)
  );

  // Report every snoop that has left on snoop out to the trackers. A tracker accepts a
  // core's answer only once this report has arrived. Every message on this port is a
  // one-flit snoop, so each valid flit is reported.
  assign snp_out_header = bzd_hdr_t'(snp_out_flit);

  always_ff @(posedge clk) begin
    if (!rst_n) sent.valid <= 1'b0;
    else sent.valid <= snp_out_valid;
  end

  always_ff @(posedge clk) begin
    sent.tid  <= TRK_W'(snp_out_header.tracker);
    sent.gen  <= snp_out_header.gen;
    sent.core <= snp_out_header.dst[CORE_W-1:0];
    sent.mask <= snp_out_header.mask;
  end

  // Response decisions
  bzd_fifo #(
      .WIDTH($bits(bzd_msg_t)),
      .DEPTH(RSP_DEC_DEPTH)
  ) u_response_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(egr.rsp_valid),
      .push_ready(rsp_dec_push_ready),
      .push_data(egr.rsp_msg),
      .pop_valid(rsp_dec_valid),
      .pop_ready(rsp_src_pop[0]),
      .pop_data(rsp_dec_msg),
      .count(rsp_dec_count)
  );

  // Register tracker follow-ups to keep their logic off the port
  bzd_fifo #(
      .WIDTH($bits(bzd_msg_t)),
      .DEPTH(FOLLOW_DEPTH)
  ) u_response_follow (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(fol.rsp_valid),
      .push_ready(fol.rsp_ready),
      .push_data(fol.rsp_msg),
      .pop_valid(rsp_fol_valid),
      .pop_ready(rsp_src_pop[1]),
      .pop_data(rsp_fol_msg),
      .count(rsp_fol_count)
  );

  // Response out from decisions, follow-ups and Errors
  assign rsp_src_valid = {err.valid, rsp_fol_valid, rsp_dec_valid};
  assign rsp_src_msg[0] = rsp_dec_msg;
  assign rsp_src_msg[1] = rsp_fol_msg;
  assign rsp_src_msg[2] = err.msg;
  assign err.ready = rsp_src_pop[2];

  bzd_egress_flit #(
      .NUM_SOURCES(RSP_SOURCES),
      .CREDITS(RSP_CREDITS),
      .SINGLE_TARGET(3'b111)
  ) u_response_port (
      .clk(clk),
      .rst_n(rst_n),
      .home_id(home_id),
      .src_valid(rsp_src_valid),
      .src_msg(rsp_src_msg),
      .src_pop(rsp_src_pop),
      .out_valid(rsp_out_valid),
      .out_head(rsp_out_head),
      .out_tail(rsp_out_tail),
      .out_flit(rsp_out_flit),
      .out_credit(rsp_out_credit),
      .dir_inv_sent(rsp_dir_inv)
  );

  // LLC decisions
  bzd_fifo #(
      .WIDTH($bits(bzd_llc_cmd_t)),
      .DEPTH(LLC_DEC_DEPTH)
  ) u_llc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(egr.llc_valid),
      .push_ready(llc_dec_push_ready),
      .push_data(egr.llc_cmd),
      .pop_valid(llc_dec_valid),
      .pop_ready(llc_dec_pop),
      .pop_data(llc_dec_cmd),
      .count(llc_dec_count)
  );

  bzd_fifo #(
      .WIDTH($bits(bzd_llc_cmd_t)),
      .DEPTH(FOLLOW_DEPTH)
  ) u_llc_follow (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(fol.llc_valid),
      .push_ready(fol.llc_ready),
      .push_data(fol.llc_cmd),
      .pop_valid(llc_fol_valid),
      .pop_ready(llc_fol_pop),
      .pop_data(llc_fol_cmd),
      .count(llc_fol_count)
  );

  // LLC port from decisions, follow-ups and response-data Writes
  bzd_egress_llc #(
      .WRITES_W(WRITES_W)
  ) u_llc_port (
      .clk(clk),
      .rst_n(rst_n),
      .dec_valid(llc_dec_valid),
      .dec_cmd(llc_dec_cmd),
      .dec_pop(llc_dec_pop),
      .fol_valid(llc_fol_valid),
      .fol_cmd(llc_fol_cmd),
      .fol_pop(llc_fol_pop),
      .drop_valid(egr.drop_valid),
      .drop_buf(egr.drop_buf),
      .drop_push_ready(drop_push_ready),
      .buf_if(buf_if),
      .llc_req_valid(llc_req_valid),
      .llc_req_ready(llc_req_ready),
      .llc_req_op(llc_req_op),
      .llc_req_addr(llc_req_addr),
      .llc_req_core(llc_req_core),
      .llc_req_txn(llc_req_txn),
      .llc_req_grant(llc_req_grant),
      .llc_req_tracker(llc_req_tracker),
      .llc_req_gen(llc_req_gen),
      .llc_req_data(llc_req_data),
      .llc_rsp_valid(llc_rsp_valid),
      .llc_rsp_ready(llc_rsp_ready),
      .llc_rsp_op(llc_rsp_op),
      .llc_rsp_addr(llc_rsp_addr),
      .writes_pending(llc_writes_pending),
      .flush_req(drain.flush_req),
      .flush_sent(drain.flush_sent),
      .flush_done(drain.flush_done),
      .writes_idle(drain.writes_idle)
  );

  // Free decision slots for the issue hold
  assign egr.snp_free = EGQ_CNT_W'(SNP_DEC_DEPTH) - EGQ_CNT_W'(snp_dec_count);
  assign egr.rsp_free = EGQ_CNT_W'(RSP_DEC_DEPTH) - EGQ_CNT_W'(rsp_dec_count);
  assign egr.llc_free = EGQ_CNT_W'(LLC_DEC_DEPTH) - EGQ_CNT_W'(llc_dec_count);

  // Events
  always_comb begin
    ev.ev = '0;
    ev.ev.dir_inv = 2'(snp_dir_inv);
  end

  assign ev.log_valid = 1'b0;
  assign ev.log = '0;
  assign ev.log_second = 1'b0;

endmodule
