// Protocol and egress checker

module bzd_protocol_chk
  import bzd_pkg::*;
#(
    parameter int unsigned SNP_CREDITS = 8,
    parameter int unsigned RSP_CREDITS = 8,
    parameter int unsigned WRITES_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [HOME_W-1:0] home_id,

    // Decision queues
    input logic snp_push_valid[SNP_SLOTS_PER_LOOKUP],
    input bzd_msg_t snp_push_msg[SNP_SLOTS_PER_LOOKUP],
    input logic [$clog2(SNP_DEC_DEPTH+1)-1:0] snp_dec_count,
    input logic rsp_push_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the targets of a response descriptor are checked here.
    input bzd_msg_t rsp_push_msg,
    // verilator lint_on UNUSEDSIGNAL
    input logic rsp_push_ready,
    input logic llc_push_valid,
    input logic llc_push_ready,
    input logic drop_valid,
    input logic drop_push_ready,

    // Side inputs
    input logic fol_rsp_valid,
    input logic fol_rsp_ready,
    input bzd_msg_t fol_rsp_msg,
    input logic fol_llc_valid,
    input logic fol_llc_ready,
    input bzd_llc_cmd_t fol_llc_cmd,
    input logic err_valid,
    input logic err_ready,
    input bzd_msg_t err_msg,
    input logic wr_valid,
    input logic wr_ready,
    input bzd_llc_cmd_t wr_cmd,
    input logic sent_valid,
    input logic [BUF_W-1:0] rd_id,
    input logic free_valid,
    input logic [BUF_W-1:0] free_id,

    // Ports
    input logic snp_out_valid,
    input logic snp_out_head,
    input logic snp_out_tail,
    input logic [FLIT_W-1:0] snp_out_flit,
    input logic snp_out_credit,
    input logic rsp_out_valid,
    input logic rsp_out_head,
    input logic rsp_out_tail,
    input logic [FLIT_W-1:0] rsp_out_flit,
    input logic rsp_out_credit,
    input logic llc_req_valid,
    input logic llc_req_ready,
    input logic [1:0] llc_req_op,
    input logic [BADDR_W-1:0] llc_req_addr,
    input logic [CORE_W-1:0] llc_req_core,
    input logic [TXN_W-1:0] llc_req_txn,
    input logic [1:0] llc_req_grant,
    input logic [TRK_W-1:0] llc_req_tracker,
    input logic [GEN_W-1:0] llc_req_gen,
    input logic [BLOCK_BITS-1:0] llc_req_data,
    input logic llc_rsp_valid,
    input logic llc_rsp_ready,
    input logic [1:0] llc_rsp_op,
    input logic [WRITES_W-1:0] writes_pending_count
);

  // verilator lint_off UNUSEDSIGNAL
  // The header checks cover the fields common to every opcode.
  bzd_hdr_t snp_hdr;
  bzd_hdr_t rsp_hdr;
  // verilator lint_on UNUSEDSIGNAL
  int snp_credits;
  int rsp_credits;
  int writes_pending;
  int snp_pushes;
  logic llc_write_sent;
  logic write_done;
  logic wr_sent;
  logic snp_class_ok;
  logic rsp_class_ok;
  logic snp_fields_ok;
  logic rsp_fields_ok;
  logic rsp_target_ok;
  logic fol_target_ok;
  logic err_target_ok;
  logic [$bits(bzd_llc_cmd_t)+BLOCK_BITS-1:0] llc_payload;

  // Previous cycle, for the hold and free checks
  logic fol_rsp_waited;
  logic fol_llc_waited;
  logic err_waited;
  logic wr_waited;
  logic llc_waited;
  logic write_sent_q;
  logic [BUF_W-1:0] write_id_q;
  bzd_msg_t fol_rsp_msg_q;
  bzd_llc_cmd_t fol_llc_cmd_q;
  bzd_msg_t err_msg_q;
  bzd_llc_cmd_t wr_cmd_q;
  logic [$bits(bzd_llc_cmd_t)+BLOCK_BITS-1:0] llc_payload_q;
  logic fol_rsp_kept;
  logic fol_llc_kept;
  logic err_kept;
  logic wr_kept;
  logic llc_kept;

  assign snp_hdr = snp_out_flit;
  assign rsp_hdr = rsp_out_flit;
  assign snp_pushes = int'(snp_push_valid[0]) + int'(snp_push_valid[1]);
  assign llc_write_sent = llc_req_valid && llc_req_ready && (llc_req_op == LLC_WRITE);
  assign write_done = llc_rsp_valid && llc_rsp_ready && (llc_rsp_op == LLCR_WRITE_DONE);
  assign wr_sent = wr_valid && wr_ready;

  // Header fields that every outbound flit carries
  assign snp_class_ok = (bzd_class(snp_hdr.opcode) == CLASS_SNOOP);
  assign rsp_class_ok = (bzd_class(rsp_hdr.opcode) == CLASS_RSP_OUT);
  assign snp_fields_ok = (snp_hdr.src == NODE_W'(home_id)) && (snp_hdr.dst < NODE_W'(NUM_CORES)) &&
      (snp_hdr.reserved == '0) && !snp_hdr.data_sent;
  assign rsp_fields_ok = (rsp_hdr.src == NODE_W'(home_id)) && (rsp_hdr.dst < NODE_W'(NUM_CORES)) &&
      (rsp_hdr.reserved == '0) && !rsp_hdr.data_sent;

  assign rsp_target_ok = $onehot(rsp_push_msg.targets);
  assign fol_target_ok = $onehot(fol_rsp_msg.targets);
  assign err_target_ok = $onehot(err_msg.targets);

  assign llc_payload = {
    llc_req_op,
    llc_req_addr,
    llc_req_core,
    llc_req_txn,
    llc_req_grant,
    llc_req_tracker,
    llc_req_gen,
    rd_id,
    llc_req_data
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fol_rsp_waited <= 1'b0;
      fol_llc_waited <= 1'b0;
      err_waited <= 1'b0;
      wr_waited <= 1'b0;
      llc_waited <= 1'b0;
      write_sent_q <= 1'b0;
    end else begin
      fol_rsp_waited <= fol_rsp_valid && !fol_rsp_ready;
      fol_llc_waited <= fol_llc_valid && !fol_llc_ready;
      err_waited <= err_valid && !err_ready;
      wr_waited <= wr_valid && !wr_ready;
      llc_waited <= llc_req_valid && !llc_req_ready;
      write_sent_q <= llc_write_sent;
    end
  end

  always_ff @(posedge clk) begin
    write_id_q <= rd_id;
    fol_rsp_msg_q <= fol_rsp_msg;
    fol_llc_cmd_q <= fol_llc_cmd;
    err_msg_q <= err_msg;
    wr_cmd_q <= wr_cmd;
    llc_payload_q <= llc_payload;
  end

  assign fol_rsp_kept = fol_rsp_valid && (fol_rsp_msg == fol_rsp_msg_q);
  assign fol_llc_kept = fol_llc_valid && (fol_llc_cmd == fol_llc_cmd_q);
  assign err_kept = err_valid && (err_msg == err_msg_q);
  assign wr_kept = wr_valid && (wr_cmd == wr_cmd_q);
  assign llc_kept = llc_req_valid && (llc_payload == llc_payload_q);

  // Keep credit and Write counts from the ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_credits <= int'(SNP_CREDITS);
      rsp_credits <= int'(RSP_CREDITS);
      writes_pending <= 0;
    end else begin
      snp_credits <= snp_credits + int'(snp_out_credit) - int'(snp_out_valid);
      rsp_credits <= rsp_credits + int'(rsp_out_credit) - int'(rsp_out_valid);
      writes_pending <= writes_pending + int'(llc_write_sent) - int'(write_done);
    end
  end

  // Outputs in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !snp_out_valid && !rsp_out_valid && !llc_req_valid);
  a_llc_rsp_ready :
  assert property (@(posedge clk) llc_rsp_ready == rst_n);

  // Credits
  a_snp_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n) snp_out_valid |-> snp_credits > 0);
  a_rsp_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_out_valid |-> rsp_credits > 0);
  a_snp_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) snp_credits <= int'(SNP_CREDITS));
  a_rsp_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_credits <= int'(RSP_CREDITS));

  // Flit framing and header
  a_snp_single_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_out_valid |-> snp_out_head && snp_out_tail);
  a_rsp_single_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_out_valid |-> rsp_out_head && rsp_out_tail);
  a_snp_class :
  assert property (@(posedge clk) disable iff (!rst_n) snp_out_valid |-> snp_class_ok);
  a_rsp_class :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_out_valid |-> rsp_class_ok);
  a_snp_fields :
  assert property (@(posedge clk) disable iff (!rst_n) snp_out_valid |-> snp_fields_ok);
  a_rsp_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_out_valid |-> rsp_fields_ok);

  // Decision queues never overflow, because the issue hold keeps room
  a_snp_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(snp_dec_count) + snp_pushes <= int'(SNP_DEC_DEPTH));
  a_rsp_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push_valid |-> rsp_push_ready);
  a_llc_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) llc_push_valid |-> llc_push_ready);
  a_drop_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> drop_push_ready);

  // Descriptors name their destinations
  for (genvar slot = 0; slot < SNP_SLOTS_PER_LOOKUP; slot++) begin : g_snp_slot
    a_snp_targets :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_push_valid[slot] |-> snp_push_msg[slot].targets != '0);
  end

  a_rsp_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push_valid |-> rsp_target_ok);
  a_fol_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) fol_rsp_valid |-> fol_target_ok);
  a_err_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_target_ok);

  // Offers stay put until taken
  a_fol_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fol_rsp_waited |-> fol_rsp_kept);
  a_fol_llc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fol_llc_waited |-> fol_llc_kept);
  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n) err_waited |-> err_kept);
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wr_waited |-> wr_kept);
  a_llc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) llc_waited |-> llc_kept);
  a_llc_op_known :
  assert property (@(posedge clk) disable iff (!rst_n) llc_req_valid |-> llc_req_op != LLC_NONE);

  // Buffers are freed after their Write and reported when they came from response in
  a_write_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_sent_q |-> free_valid && (free_id == write_id_q));
  a_sent_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sent |-> llc_write_sent);
  a_sent_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sent |=> sent_valid);
  a_sent_only_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_sent |=> !sent_valid);

  // WriteDone only answers a Write, and the unit counts Writes in flight
  a_write_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> writes_pending > 0);
  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(writes_pending_count) == writes_pending);

endmodule

bind bzd_protocol bzd_protocol_chk #(
    .SNP_CREDITS(SNP_CREDITS),
    .RSP_CREDITS(RSP_CREDITS),
    .WRITES_W(WRITES_W)
) u_bzd_protocol_chk (
    .clk(clk),
    .rst_n(rst_n),
    .home_id(home_id),
    .snp_push_valid(egr.snp_valid),
    .snp_push_msg(egr.snp_msg),
    .snp_dec_count(snp_dec_count),
    .rsp_push_valid(egr.rsp_valid),
    .rsp_push_msg(egr.rsp_msg),
    .rsp_push_ready(rsp_dec_push_ready),
    .llc_push_valid(egr.llc_valid),
    .llc_push_ready(llc_dec_push_ready),
    .drop_valid(egr.drop_valid),
    .drop_push_ready(drop_push_ready),
    .fol_rsp_valid(fol.rsp_valid),
    .fol_rsp_ready(fol.rsp_ready),
    .fol_rsp_msg(fol.rsp_msg),
    .fol_llc_valid(fol.llc_valid),
    .fol_llc_ready(fol.llc_ready),
    .fol_llc_cmd(fol.llc_cmd),
    .err_valid(err.valid),
    .err_ready(err.ready),
    .err_msg(err.msg),
    .wr_valid(buf_if.wr_valid),
    .wr_ready(buf_if.wr_ready),
    .wr_cmd(buf_if.wr_cmd),
    .sent_valid(buf_if.sent_valid),
    .rd_id(buf_if.rd_id),
    .free_valid(buf_if.free_valid),
    .free_id(buf_if.free_id),
    .snp_out_valid(snp_out_valid),
    .snp_out_head(snp_out_head),
    .snp_out_tail(snp_out_tail),
    .snp_out_flit(snp_out_flit),
    .snp_out_credit(snp_out_credit),
    .rsp_out_valid(rsp_out_valid),
    .rsp_out_head(rsp_out_head),
    .rsp_out_tail(rsp_out_tail),
    .rsp_out_flit(rsp_out_flit),
    .rsp_out_credit(rsp_out_credit),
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
    .writes_pending_count(llc_writes_pending)
);
