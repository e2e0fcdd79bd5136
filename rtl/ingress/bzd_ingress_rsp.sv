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
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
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
  logic event_valid;
  logic event_pop;
  event_t event_head;
  // Only the queue flags are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EVENT_COUNT_W-1:0] event_count;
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

  bzd_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(deliver),
      .push_ready(event_push_ready),
      .push_data(event_entry),
      .pop_valid(event_valid),
      .pop_ready(event_pop),
      .pop_data(event_head),
      .count(event_count)
  );

  // Hold acknowledgements while a Write of earlier data has not left the LLC port
  assign present = event_valid && (event_head.data ? write_push_ready : outstanding_q == '0);
  assign ack.valid = present;
  assign ack.ack = event_head.ack;
  assign handshake = present && ack.ready;
  assign event_pop = handshake;

  // Write accepted data, free refused data at once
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
