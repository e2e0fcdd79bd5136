// Ingress checker

module bzd_ingress_chk
  import bzd_pkg::*;
#(
    parameter int unsigned EVENT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,
    input logic req_in_ready,
    input logic rsp_in_ready,

    // Unit outputs
    input logic req_valid,
    input logic req_ready,
    input bzd_req_t req_data,
    input logic ack_valid,
    input logic ack_ready,
    input logic ack_accept,
    input bzd_ack_t ack_data,
    input logic err_valid,
    input logic err_ready,
    input bzd_msg_t err_msg,
    input logic wr_valid,
    input logic wr_ready,
    input bzd_llc_cmd_t wr_cmd,
    input logic sent_valid,
    input logic ack_early,

    // Response event queue and the snoop reports
    input logic event_deliver,
    input logic event_push_ready,
    input bzd_ack_t event_push_ack,
    input logic [EVENT_DEPTH-1:0] event_held,
    input logic [EVENT_DEPTH-1:0] event_early,
    input logic [EVENT_DEPTH-1:0] event_report_hit,
    input logic [$clog2(EVENT_DEPTH)-1:0] event_read_ptr,
    input logic report_valid,
    input logic [TRK_W-1:0] report_tracker,
    input logic [GEN_W-1:0] report_gen,
    input logic [CORE_W-1:0] report_core,
    input logic [GROUP_BLOCKS-1:0] report_mask,

    // Buffer pool
    input logic [REQ_BUFS+RSP_BUFS-1:0] busy,
    input logic req_alloc,
    input logic [BUF_W-1:0] req_alloc_id,
    input logic rsp_alloc,
    input logic [BUF_W-1:0] rsp_alloc_id,
    input logic req_release,
    input logic [BUF_W-1:0] req_release_id,
    input logic rsp_release,
    input logic [BUF_W-1:0] rsp_release_id,
    input logic rsp_refuse,
    input logic [BUF_W-1:0] rsp_refuse_id,
    input logic free_valid,
    input logic [BUF_W-1:0] free_id
);

  localparam int unsigned NUM_BUFS = REQ_BUFS + RSP_BUFS;
  localparam int unsigned OUTSTANDING_W = $clog2(RSP_BUFS + 1);
  localparam int unsigned SHADOW_COUNT_W = $clog2(EVENT_DEPTH + 1);

  typedef struct packed {
    logic [31:0] taken;
    bzd_ack_t ack;
    logic early;
  } shadow_t;

  bzd_req_t req_data_q;
  bzd_ack_t ack_data_q;
  bzd_msg_t err_msg_q;
  bzd_llc_cmd_t wr_cmd_q;
  logic req_alloc_ok;
  logic rsp_alloc_ok;
  logic req_release_ok;
  logic rsp_release_ok;
  logic rsp_refuse_ok;
  logic putm_buffer_ok;
  logic write_buffer_ok;
  logic req_class_ok;
  logic ack_class_ok;
  logic err_message_ok;
  logic ack_is_data;
  logic write_taken;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [31:0] now;
  logic ack_taken;
  shadow_t shadow[EVENT_DEPTH];
  logic [SHADOW_COUNT_W-1:0] shadow_count;
  shadow_t shadow_next[EVENT_DEPTH+1];
  int shadow_next_count;

  function automatic logic in_req_pool(input logic [BUF_W-1:0] id);
    return id < BUF_W'(REQ_BUFS);
  endfunction

  function automatic logic in_rsp_pool(input logic [BUF_W-1:0] id);
    return id >= BUF_W'(REQ_BUFS) && 32'(id) < NUM_BUFS;
  endfunction

  // Keep last cycle's payloads
  always_ff @(posedge clk) begin
    req_data_q <= req_data;
    ack_data_q <= ack_data;
    err_msg_q  <= err_msg;
    wr_cmd_q   <= wr_cmd;
  end

  // Handshakes hold until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && req_data == req_data_q);
  a_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid && !ack_ready |=> ack_valid && ack_data == ack_data_q);
  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !err_ready |=> err_valid && err_msg == err_msg_q);
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && wr_cmd == wr_cmd_q);

  // Inputs closed in reset and during the reset walk
  a_req_in_closed :
  assert property (@(posedge clk) !rst_n || init_busy |-> !req_in_ready);
  a_rsp_in_closed :
  assert property (@(posedge clk) !rst_n |-> !rsp_in_ready);

  // Allocation takes a free id of its own pool
  assign req_alloc_ok = in_req_pool(req_alloc_id) && !busy[req_alloc_id];
  assign rsp_alloc_ok = in_rsp_pool(rsp_alloc_id) && !busy[rsp_alloc_id];

  a_req_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) req_alloc |-> req_alloc_ok);
  a_rsp_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_alloc |-> rsp_alloc_ok);

  // Every release names a busy id, and no id is released twice in a cycle
  assign req_release_ok = in_req_pool(req_release_id) && busy[req_release_id];
  assign rsp_release_ok = in_rsp_pool(rsp_release_id) && busy[rsp_release_id];
  assign rsp_refuse_ok  = in_rsp_pool(rsp_refuse_id) && busy[rsp_refuse_id];

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> busy[free_id]);
  a_req_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) req_release |-> req_release_ok);
  a_rsp_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_release |-> rsp_release_ok);
  a_rsp_refuse_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_refuse |-> rsp_refuse_ok);
  a_free_not_req_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && req_release |-> free_id != req_release_id);
  a_free_not_rsp_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && rsp_release |-> free_id != rsp_release_id);
  a_free_not_rsp_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && rsp_refuse |-> free_id != rsp_refuse_id);
  a_release_not_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_release && rsp_refuse |-> rsp_release_id != rsp_refuse_id);

  // Buffers named outside are allocated and in their pools
  assign putm_buffer_ok = in_req_pool(req_data.buf_id) && busy[req_data.buf_id];
  assign write_buffer_ok = in_rsp_pool(
      wr_cmd.buf_id
  ) && busy[wr_cmd.buf_id] && wr_cmd.op == LLC_WRITE;

  a_putm_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_data.opcode == OP_PUTM |-> putm_buffer_ok);
  a_write_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> write_buffer_ok);

  // Only valid requests, responses and Errors leave
  assign req_class_ok = bzd_class(req_data.opcode) == CLASS_REQUEST;
  assign ack_class_ok = bzd_class(ack_data.opcode) == CLASS_RSP_IN;
  assign err_message_ok = err_msg.opcode == OP_ERROR && $onehot(
      err_msg.targets
  ) && err_msg.err_code != ERRC_NONE && err_msg.err_code <= ERRC_MALFORMED;

  a_req_class :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_class_ok);
  a_ack_class :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> ack_class_ok);
  a_err_message :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_message_ok);

  // Count Writes of accepted data until the LLC port reports them sent
  assign ack_is_data = ack_data.opcode == OP_FWDDATA || ack_data.opcode == OP_WBDATA;
  assign write_taken = ack_valid && ack_ready && ack_accept && ack_is_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(write_taken) - OUTSTANDING_W'(sent_valid);
    end
  end

  // An acknowledgement waits for every earlier Write to leave
  a_ack_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid && !ack_is_data |-> outstanding_q == '0);
  a_sent_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid |-> outstanding_q != '0);

  // Judge early answers by cycle stamps. Each queued message keeps the cycle in which its last
  // flit was taken, and a report names the snoop flit of the cycle before. A message is early
  // when a report of its snoop names a flit of its own cycle or later, and the report arrives
  // before the message is screened.
  // verilator lint_off UNUSEDSIGNAL
  // The match reads every field but data_sent.
  function automatic logic names_snoop(input bzd_ack_t a, input logic [TRK_W-1:0] tracker,
                                       input logic [GEN_W-1:0] gen, input logic [CORE_W-1:0] core,
                                       input logic [GROUP_BLOCKS-1:0] mask);
    logic [GROUP_BLOCKS-1:0] blocks;
    logic answer;
    answer = 1'b1;
    blocks = '0;
    case (a.opcode)
      OP_INVACK: blocks = a.mask;
      OP_WBDATA: blocks[a.addr[$clog2(GROUP_BLOCKS)-1:0]] = 1'b1;
      OP_FWDACK, OP_FWDDATA: ;
      default: answer = 1'b0;
    endcase
    return answer && a.tracker == tracker && a.gen == gen && a.src == core &&
        (mask == '0 || blocks == '0 || (blocks & mask) != '0);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign ack_taken = ack_valid && ack_ready;

  always_comb begin
    for (int k = 0; k <= EVENT_DEPTH; k++) shadow_next[k] = '0;
    shadow_next_count = 0;
    for (int k = 0; k < EVENT_DEPTH; k++) begin
      if (k < int'(shadow_count) && !(k == 0 && ack_taken)) begin
        shadow_next[shadow_next_count] = shadow[k];
        shadow_next_count++;
      end
    end
    if (event_deliver && event_push_ready) begin
      shadow_next[shadow_next_count] = '{taken: now, ack: event_push_ack, early: 1'b0};
      shadow_next_count++;
    end
    for (int k = 0; k <= EVENT_DEPTH; k++) begin
      if (k < shadow_next_count && report_valid && shadow_next[k].taken + 1 <= now &&
          names_snoop(shadow_next[k].ack, report_tracker, report_gen, report_core, report_mask))
        shadow_next[k].early = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      shadow_count <= '0;
      for (int k = 0; k < EVENT_DEPTH; k++) shadow[k] <= '0;
    end else begin
      now <= now + 1;
      shadow_count <= SHADOW_COUNT_W'(shadow_next_count);
      for (int k = 0; k < EVENT_DEPTH; k++) shadow[k] <= shadow_next[k];
    end
  end

  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_deliver |-> event_push_ready);
  a_event_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid |-> shadow_count != '0 && ack_data == shadow[0].ack);
  a_early_by_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid |-> ack_early == shadow[0].early);
  a_early_held :
  assert property (@(posedge clk) disable iff (!rst_n) (event_early & ~event_held) == '0);
  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(event_held) == int'(shadow_count));

  // Cover early answers, and a mark behind a head that leaves in the same cycle
  c_early_screened :
  cover property (@(posedge clk) disable iff (!rst_n) ack_taken && ack_early);
  c_early_mark_behind_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_taken && (event_report_hit & ~(EVENT_DEPTH'(1) << event_read_ptr)) != '0);
  c_early_data :
  cover property (@(posedge clk) disable iff (!rst_n) ack_taken && ack_early && ack_is_data);

  // Cover framing corner cases
  c_putm_request :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready && req_data.opcode == OP_PUTM);
  c_data_refused :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_refuse);
  c_ack_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_valid && !ack_is_data && !ack_ready && outstanding_q == '0);
  c_write_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding_q > OUTSTANDING_W'(1'b1));

endmodule

bind bzd_ingress bzd_ingress_chk u_bzd_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_busy(ctl.init_busy),
    .req_in_ready(req_in_ready),
    .rsp_in_ready(rsp_in_ready),
    .req_valid(req.valid),
    .req_ready(req.ready),
    .req_data(req.req),
    .ack_valid(ack.valid),
    .ack_ready(ack.ready),
    .ack_accept(ack.accept),
    .ack_data(ack.ack),
    .err_valid(err.valid),
    .err_ready(err.ready),
    .err_msg(err.msg),
    .wr_valid(buf_if.wr_valid),
    .wr_ready(buf_if.wr_ready),
    .wr_cmd(buf_if.wr_cmd),
    .sent_valid(buf_if.sent_valid),
    .ack_early(ack.early),
    .event_deliver(u_rsp.deliver),
    .event_push_ready(u_rsp.event_push_ready),
    .event_push_ack(u_rsp.event_entry.ack),
    .event_held(u_rsp.event_held),
    .event_early(u_rsp.event_early),
    .event_report_hit(u_rsp.event_report_hit),
    .event_read_ptr(u_rsp.event_read_ptr),
    .report_valid(sent.valid),
    .report_tracker(sent.tid),
    .report_gen(sent.gen),
    .report_core(sent.core),
    .report_mask(sent.mask),
    .busy(u_bufs.busy_q),
    .req_alloc(req_buf_alloc),
    .req_alloc_id(req_buf_free_id),
    .rsp_alloc(rsp_buf_alloc),
    .rsp_alloc_id(rsp_buf_free_id),
    .req_release(req_buf_release),
    .req_release_id(req_buf_release_id),
    .rsp_release(rsp_buf_release),
    .rsp_release_id(rsp_buf_release_id),
    .rsp_refuse(rsp_buf_refuse),
    .rsp_refuse_id(rsp_buf_refuse_id),
    .free_valid(buf_if.free_valid),
    .free_id(buf_if.free_id)
);
