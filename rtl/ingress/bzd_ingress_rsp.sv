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

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_GATHER,
    RX_DROP
  } rx_state_e;

  typedef struct packed {
    logic data;
    logic [BUF_W-1:0] buf_id;
    bzd_ack_t ack;
  } event_t;

  typedef struct packed {
    logic [BADDR_W-1:0] addr;
    logic [BUF_W-1:0]   buf_id;
  } write_t;

  rx_state_e state_q;
  rx_state_e next_state;
  logic [DATA_FLITS-1:0] lane_q;
  logic [BUF_W-1:0] buf_q;
  bzd_ack_t ack_q;

  // Responses use only some header fields
  /* verilator lint_off UNUSEDSIGNAL */
  bzd_hdr_t hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  bzd_ack_t hdr_ack;
  logic [2:0] msg_class;
  logic range_bad;
  logic is_data;
  logic length_bad;
  logic gathering;
  logic starts;
  logic continues;
  logic skips;
  logic last_lane;
  logic room;
  logic start_ok;
  logic accept;
  logic abort;

  logic event_push;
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

  logic log_push;
  logic [3:0] log_type;
  logic [NODE_W-1:0] msg_src;
  logic [BADDR_W-1:0] msg_addr;

  // Decode the flit as a header
  assign hdr = bzd_hdr_t'(rsp_in_flit);
  assign msg_class = bzd_class(hdr.opcode);
  assign range_bad = hdr.src >= NODE_W'(NUM_CORES);
  assign is_data = hdr.opcode == OP_FWDDATA || hdr.opcode == OP_WBDATA;

  always_comb begin
    hdr_ack = '0;
    hdr_ack.opcode = hdr.opcode;
    hdr_ack.src = CORE_W'(hdr.src);
    hdr_ack.tracker = hdr.tracker;
    hdr_ack.gen = hdr.gen;
    hdr_ack.addr = hdr.addr;
    hdr_ack.mask = hdr.mask;
    hdr_ack.data_sent = hdr.data_sent;
  end

  // A data message must not end at its header and an acknowledgement must
  assign length_bad = !rsp_in_head || (is_data == rsp_in_tail);

  // Classify the flit against the framing state
  assign gathering = state_q == RX_GATHER;
  assign starts = !gathering && (rsp_in_head || state_q == RX_IDLE);
  assign continues = gathering && !rsp_in_head;
  assign skips = state_q == RX_DROP && !rsp_in_head;
  assign last_lane = lane_q[DATA_FLITS-1];

  // Accept when the event queue and the log have room
  assign room = event_push_ready && (!log_valid || log_taken);
  assign start_ok = !(rsp_in_head && is_data) || buf_avail;
  assign rsp_in_ready = rst_n && room && (continues || skips || (starts && start_ok));
  assign accept = rsp_in_valid && rsp_in_ready;

  // A head inside a data message ends it as malformed and waits one cycle
  assign abort = rst_n && room && gathering && rsp_in_valid && rsp_in_head;

  assign msg_src = starts ? hdr.src : NODE_W'(ack_q.src);
  assign msg_addr = starts ? hdr.addr : ack_q.addr;

  // Decide the outcome of the flit
  always_comb begin
    next_state = state_q;
    event_push = 1'b0;
    log_push = 1'b0;
    log_type = ELOG_NONE;
    buf_alloc = 1'b0;
    buf_write = 1'b0;
    buf_release = 1'b0;

    if (abort) begin
      log_push = 1'b1;
      log_type = ELOG_MALFORMED;
      buf_release = 1'b1;
      next_state = RX_IDLE;
    end else if (accept && starts) begin
      next_state = rsp_in_tail ? RX_IDLE : RX_DROP;
      if (range_bad) begin
        log_push = 1'b1;
        log_type = ELOG_RANGE;
      end else if (msg_class == CLASS_RESERVED) begin
        log_push = 1'b1;
        log_type = ELOG_RESERVED;
      end else if (msg_class != CLASS_RSP_IN) begin
        log_push = 1'b1;
        log_type = ELOG_CLASS;
      end else if (length_bad) begin
        log_push = 1'b1;
        log_type = ELOG_MALFORMED;
      end else if (is_data) begin
        buf_alloc  = 1'b1;
        next_state = RX_GATHER;
      end else begin
        event_push = 1'b1;
      end
    end else if (accept && continues) begin
      if (last_lane != rsp_in_tail) begin
        log_push = 1'b1;
        log_type = ELOG_MALFORMED;
        buf_release = 1'b1;
        next_state = rsp_in_tail ? RX_IDLE : RX_DROP;
      end else begin
        buf_write = 1'b1;
        if (last_lane) begin
          event_push = 1'b1;
          next_state = RX_IDLE;
        end
      end
    end
  end

  // Framing state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RX_DROP;
      lane_q  <= '0;
      buf_q   <= '0;
    end else begin
      state_q <= next_state;
      if (buf_alloc) begin
        lane_q <= DATA_FLITS'(1);
        buf_q  <= buf_free_id;
      end else if (buf_write) begin
        lane_q <= lane_q << 1;
      end
    end
  end

  // Keep the data message header
  always_ff @(posedge clk) begin
    if (buf_alloc) ack_q <= hdr_ack;
  end

  // Gather data flits
  assign buf_write_id   = buf_q;
  assign buf_write_lane = lane_q;
  assign buf_write_data = rsp_in_flit;

  // Queue events in arrival order
  always_comb begin
    event_entry = '0;
    if (gathering) begin
      event_entry.data = 1'b1;
      event_entry.buf_id = buf_q;
      event_entry.ack = ack_q;
    end else begin
      event_entry.ack = hdr_ack;
    end
  end

  bzd_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(event_push),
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

  assign buf_release_id = buf_q;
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

  // Hold the log record until the merge takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
    end else if (log_push) begin
      log_valid <= 1'b1;
    end else if (log_taken) begin
      log_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (log_push) begin
      log_record <= '{etype: log_type, source: msg_src, addr: msg_addr};
    end
  end

endmodule
