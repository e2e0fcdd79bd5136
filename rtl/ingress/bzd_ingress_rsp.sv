// Response-in reception and routing to the trackers

module bzd_ingress_rsp
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Response in
    input logic rsp_in_valid,
    output logic rsp_in_ready,
    input logic rsp_in_head,
    input logic rsp_in_tail,
    input logic [FLIT_W-1:0] rsp_in_flit,

    bzd_ack_if.ingress ack,
    bzd_sent_if.ingress sent,

    // Writes of response data toward the LLC port
    output logic wr_valid,
    input logic wr_ready,
    output bzd_llc_cmd_t wr_cmd,
    input logic sent_valid,

    // Log record, held until taken
    output logic log_valid,
    output bzd_elog_t log_record,
    input logic log_taken,

    // Response buffer pool
    input logic buf_avail,
    input logic [BUF_W-1:0] buf_free_id,
    output logic buf_alloc,
    output logic buf_write,
    output logic [BUF_W-1:0] buf_write_id,
    output logic [DATA_FLITS-1:0] buf_write_lane,
    output logic [FLIT_W-1:0] buf_write_data,
    output logic buf_release,
    output logic [BUF_W-1:0] buf_release_id,
    output logic buf_refuse,
    output logic [BUF_W-1:0] buf_refuse_id
);

  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_PTR_W = $clog2(EVENT_DEPTH);
  localparam logic [EVENT_PTR_W-1:0] EVENT_LAST = EVENT_PTR_W'(EVENT_DEPTH - 1);
  localparam int unsigned BLOCK_INDEX_W = $clog2(GROUP_BLOCKS);
  localparam int unsigned WRITE_DEPTH = 2;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(RSP_BUFS + 1);

  typedef struct packed {
    logic data;
    logic [BUF_W-1:0] buf_id;
    bzd_ack_t ack;
  } event_t;

  typedef struct packed {
    logic [BADDR_W-1:0] addr;
    logic [BUF_W-1:0]   buf_id;
  } write_t;

  // Responses use only some header fields, and a rejected response is only logged
  /* verilator lint_off UNUSEDSIGNAL */
  bzd_hdr_t msg_hdr;
  logic reject;
  logic [3:0] reject_type;
  /* verilator lint_on UNUSEDSIGNAL */
  logic deliver;
  logic deliver_data;

  logic event_push_ready;
  event_t event_entry;
  logic event_push;
  logic event_valid;
  logic event_pop;
  event_t event_head;
  logic event_head_early;
  event_t event_slot[EVENT_DEPTH];
  logic [EVENT_DEPTH-1:0] event_held;
  logic [EVENT_DEPTH-1:0] event_early;
  logic [EVENT_DEPTH-1:0] event_report_hit;
  logic [EVENT_PTR_W-1:0] event_write_ptr;
  logic [EVENT_PTR_W-1:0] event_read_ptr;
  // Only the queue flags are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WRITE_COUNT_W-1:0] write_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic present;
  logic handshake;

  logic write_push;
  logic write_push_ready;
  write_t write_entry;
  write_t write_head;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  bzd_ingress_framer #(
      .MSG_CLASS(CLASS_RSP_IN)
  ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .start_hold(1'b0),
      .out_ready(event_push_ready),
      .in_valid(rsp_in_valid),
      .in_ready(rsp_in_ready),
      .in_head(rsp_in_head),
      .in_tail(rsp_in_tail),
      .in_flit(rsp_in_flit),
      .home_bad(1'b0),
      .deliver(deliver),
      .deliver_data(deliver_data),
      .msg_hdr(msg_hdr),
      .reject(reject),
      .reject_type(reject_type),
      .log_valid(log_valid),
      .log_record(log_record),
      .log_taken(log_taken),
      .buf_avail(buf_avail),
      .buf_free_id(buf_free_id),
      .buf_alloc(buf_alloc),
      .buf_write(buf_write),
      .buf_write_id(buf_write_id),
      .buf_write_lane(buf_write_lane),
      .buf_write_data(buf_write_data),
      .buf_release(buf_release),
      .buf_release_id(buf_release_id)
  );

  // Queue events in arrival order
  always_comb begin
    event_entry = '0;
    event_entry.ack.opcode = msg_hdr.opcode;
    event_entry.ack.src = CORE_W'(msg_hdr.src);
    event_entry.ack.tracker = TRK_W'(msg_hdr.tracker);
    event_entry.ack.gen = msg_hdr.gen;
    event_entry.ack.addr = msg_hdr.addr;
    event_entry.ack.mask = msg_hdr.mask;
    event_entry.ack.data_sent = msg_hdr.data_sent;
    if (deliver_data) begin
      event_entry.data   = 1'b1;
      event_entry.buf_id = buf_write_id;
    end
  end

  // Keep events in fixed slots, so that a mark made while the head leaves stays on its entry
  assign event_push_ready = !event_held[event_write_ptr];
  assign event_push = deliver && event_push_ready;
  assign event_valid = event_held[event_read_ptr];
  assign event_head = event_slot[event_read_ptr];
  assign event_head_early = event_early[event_read_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_write_ptr <= '0;
      event_read_ptr  <= '0;
    end else begin
      if (event_push) begin
        event_write_ptr <= (event_write_ptr == EVENT_LAST) ? '0 : event_write_ptr + 1'b1;
      end
      if (event_pop) begin
        event_read_ptr <= (event_read_ptr == EVENT_LAST) ? '0 : event_read_ptr + 1'b1;
      end
    end
  end

  // Mark answers taken in or before the cycle in which their snoop left on snoop out. The
  // report comes a cycle after the flit, so it is compared only with the entries held at the
  // start of its cycle, and an entry written in the report's own cycle (taken a cycle after
  // the flit, the earliest legal answer) stays clear.
  for (genvar slot = 0; slot < EVENT_DEPTH; slot++) begin : gen_event_slot
    // The match reads every field of the entry but data_sent
    /* verilator lint_off UNUSEDSIGNAL */
    bzd_ack_t held_ack;
    /* verilator lint_on UNUSEDSIGNAL */
    logic answers_snoop;
    logic [GROUP_BLOCKS-1:0] answer_blocks;
    logic same_snoop;
    logic blocks_meet;

    assign held_ack = event_slot[slot].ack;

    // Take the blocks that the answer names: the echoed mask of an InvAck, the block of a
    // WbData, and none for a forward's answers, whose mask is ignored on receipt
    always_comb begin
      answers_snoop = 1'b0;
      answer_blocks = '0;
      case (held_ack.opcode)
        OP_INVACK: begin
          answers_snoop = 1'b1;
          answer_blocks = held_ack.mask;
        end
        OP_WBDATA: begin
          answers_snoop = 1'b1;
          answer_blocks = GROUP_BLOCKS'(1) << held_ack.addr[BLOCK_INDEX_W-1:0];
        end
        OP_FWDACK, OP_FWDDATA: answers_snoop = 1'b1;
        default: ;
      endcase
    end

    // Region victims snoop one owner block by block, so their blocks must meet as well. Every
    // other snoop goes once to its core and matches on the core alone.
    assign same_snoop = (held_ack.tracker == sent.tid) && (held_ack.gen == sent.gen) &&
        (held_ack.src == sent.core);
    assign blocks_meet = (sent.mask == '0) || (answer_blocks == '0) ||
        ((answer_blocks & sent.mask) != '0);
    assign event_report_hit[slot] = event_held[slot] && sent.valid && answers_snoop &&
        same_snoop && blocks_meet;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        event_held[slot]  <= 1'b0;
        event_early[slot] <= 1'b0;
      end else if (event_push && (event_write_ptr == EVENT_PTR_W'(slot))) begin
        event_held[slot]  <= 1'b1;
        event_early[slot] <= 1'b0;
      end else if (event_pop && (event_read_ptr == EVENT_PTR_W'(slot))) begin
        event_held[slot]  <= 1'b0;
        event_early[slot] <= 1'b0;
      end else if (event_report_hit[slot]) begin
        event_early[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (event_push && (event_write_ptr == EVENT_PTR_W'(slot))) event_slot[slot] <= event_entry;
    end
  end

  // Hold acknowledgements while a Write of earlier data has not left the LLC port
  assign present = event_valid && (event_head.data ? write_push_ready : outstanding_q == '0);
  assign ack.valid = present;
  assign ack.ack = event_head.ack;
  assign ack.early = event_head_early;
  assign handshake = present && ack.ready;
  assign event_pop = handshake;

  // Write accepted data, free refused data at once. An early answer is refused like any
  // other, so it queues no Write and adds nothing to the count that holds acknowledgements.
  assign write_push = handshake && event_head.data && ack.accept;
  assign write_entry = '{addr: event_head.ack.addr, buf_id: event_head.buf_id};

  assign buf_refuse = handshake && event_head.data && !ack.accept;
  assign buf_refuse_id = event_head.buf_id;

  bzd_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(write_push),
      .push_ready(write_push_ready),
      .push_data(write_entry),
      .pop_valid(wr_valid),
      .pop_ready(wr_ready),
      .pop_data(write_head),
      .count(write_count)
  );

  always_comb begin
    wr_cmd = '0;
    wr_cmd.op = LLC_WRITE;
    wr_cmd.addr = write_head.addr;
    wr_cmd.buf_id = write_head.buf_id;
  end

  // Count Writes queued or in the LLC port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(write_push) - OUTSTANDING_W'(sent_valid);
    end
  end

endmodule
