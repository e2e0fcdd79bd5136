// Request-in reception and validation

module bzd_ingress_req
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [HOME_W-1:0] home_id,

    // Request in
    input logic req_in_valid,
    output logic req_in_ready,
    input logic req_in_head,
    input logic req_in_tail,
    input logic [FLIT_W-1:0] req_in_flit,

    bzd_ctl_if.user ctl,
    bzd_req_if.ingress req,
    bzd_msg_if.source err,

    // Log record, held until taken
    output logic log_valid,
    output bzd_elog_t log_record,
    input logic log_taken,

    // Request buffer pool
    input logic buf_avail,
    input logic [BUF_W-1:0] buf_free_id,
    output logic buf_alloc,
    output logic buf_write,
    output logic [BUF_W-1:0] buf_write_id,
    output logic [DATA_FLITS-1:0] buf_write_lane,
    output logic [FLIT_W-1:0] buf_write_data,
    output logic buf_release,
    output logic [BUF_W-1:0] buf_release_id
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_GATHER,
    RX_DROP
  } rx_state_e;

  typedef struct packed {
    logic [CORE_W-1:0] src;
    logic [TXN_W-1:0] txn;
    logic [BADDR_W-1:0] addr;
    logic [ERR_CODE_W-1:0] code;
  } err_entry_t;

  rx_state_e state_q;
  rx_state_e next_state;
  logic [DATA_FLITS-1:0] lane_q;
  logic [BUF_W-1:0] buf_q;
  logic home_bad_q;
  logic [CORE_W-1:0] src_q;
  logic [TXN_W-1:0] txn_q;
  logic [BADDR_W-1:0] addr_q;

  // Requests use only some header fields and the home of the map
  /* verilator lint_off UNUSEDSIGNAL */
  bzd_hdr_t hdr;
  bzd_amap_t amap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] msg_class;
  logic range_bad;
  logic is_putm;
  logic length_bad;
  logic home_bad;
  logic gathering;
  logic starts;
  logic continues;
  logic skips;
  logic last_lane;
  logic room;
  logic open;
  logic start_ok;
  logic accept;
  logic abort;

  logic req_push;
  logic req_push_ready;
  bzd_req_t req_entry;
  logic err_push;
  logic err_push_ready;
  logic [ERR_CODE_W-1:0] err_code;
  err_entry_t err_entry;
  err_entry_t err_head;
  bzd_msg_t err_msg;
  logic log_push;
  logic [3:0] log_type;
  logic [NODE_W-1:0] msg_src;
  logic [TXN_W-1:0] msg_txn;
  logic [BADDR_W-1:0] msg_addr;
  // Only the queue flags are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] req_count;
  logic [QUEUE_COUNT_W-1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the flit as a header
  assign hdr = bzd_hdr_t'(req_in_flit);
  assign amap = bzd_map(hdr.addr, ctl.rlog, ctl.hash);
  assign msg_class = bzd_class(hdr.opcode);
  assign range_bad = hdr.src >= NODE_W'(NUM_CORES);
  assign is_putm = hdr.opcode == OP_PUTM;
  assign home_bad = amap.home != home_id;

  // A PutM must not end at its header and a one-flit request must
  assign length_bad = !req_in_head || (is_putm == req_in_tail);

  // Classify the flit against the framing state
  assign gathering = state_q == RX_GATHER;
  assign starts = !gathering && (req_in_head || state_q == RX_IDLE);
  assign continues = gathering && !req_in_head;
  assign skips = state_q == RX_DROP && !req_in_head;
  assign last_lane = lane_q[DATA_FLITS-1];

  // Accept when every output of the flit has room
  assign room = req_push_ready && err_push_ready && (!log_valid || log_taken);
  assign open = rst_n && !ctl.init_busy;
  assign start_ok = !ctl.req_stop && (!(req_in_head && is_putm) || buf_avail);
  assign req_in_ready = open && room && (continues || skips || (starts && start_ok));
  assign accept = req_in_valid && req_in_ready;

  // A head inside a PutM ends it as malformed and waits one cycle
  assign abort = open && room && gathering && req_in_valid && req_in_head;

  // Choose the fields that an error or log record reports
  assign msg_src = starts ? hdr.src : NODE_W'(src_q);
  assign msg_txn = starts ? hdr.txn : txn_q;
  assign msg_addr = starts ? hdr.addr : addr_q;

  // Decide the outcome of the flit
  always_comb begin
    next_state = state_q;
    req_push = 1'b0;
    err_push = 1'b0;
    err_code = ERRC_NONE;
    log_push = 1'b0;
    log_type = ELOG_NONE;
    buf_alloc = 1'b0;
    buf_write = 1'b0;
    buf_release = 1'b0;

    if (abort) begin
      err_push = 1'b1;
      err_code = ERRC_MALFORMED;
      log_push = 1'b1;
      log_type = ELOG_MALFORMED;
      buf_release = 1'b1;
      next_state = RX_IDLE;
    end else if (accept && starts) begin
      next_state = req_in_tail ? RX_IDLE : RX_DROP;
      if (range_bad) begin
        log_push = 1'b1;
        log_type = ELOG_RANGE;
      end else if (msg_class == CLASS_RESERVED) begin
        err_push = 1'b1;
        err_code = ERRC_RESERVED;
        log_push = 1'b1;
        log_type = ELOG_RESERVED;
      end else if (msg_class != CLASS_REQUEST) begin
        err_push = 1'b1;
        err_code = ERRC_CLASS;
        log_push = 1'b1;
        log_type = ELOG_CLASS;
      end else if (length_bad) begin
        err_push = 1'b1;
        err_code = ERRC_MALFORMED;
        log_push = 1'b1;
        log_type = ELOG_MALFORMED;
      end else if (is_putm) begin
        buf_alloc  = 1'b1;
        next_state = RX_GATHER;
      end else if (home_bad) begin
        err_push = 1'b1;
        err_code = ERRC_HOME;
        log_push = 1'b1;
        log_type = ELOG_HOME;
      end else begin
        req_push = 1'b1;
      end
    end else if (accept && continues) begin
      if (last_lane != req_in_tail) begin
        err_push = 1'b1;
        err_code = ERRC_MALFORMED;
        log_push = 1'b1;
        log_type = ELOG_MALFORMED;
        buf_release = 1'b1;
        next_state = req_in_tail ? RX_IDLE : RX_DROP;
      end else begin
        buf_write = 1'b1;
        if (last_lane) begin
          next_state = RX_IDLE;
          if (home_bad_q) begin
            err_push = 1'b1;
            err_code = ERRC_HOME;
            log_push = 1'b1;
            log_type = ELOG_HOME;
            buf_release = 1'b1;
          end else begin
            req_push = 1'b1;
          end
        end
      end
    end
  end

  // Framing state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RX_DROP;
      lane_q <= '0;
      buf_q <= '0;
      home_bad_q <= 1'b0;
    end else begin
      state_q <= next_state;
      if (buf_alloc) begin
        lane_q <= DATA_FLITS'(1);
        buf_q <= buf_free_id;
        home_bad_q <= home_bad;
      end else if (buf_write) begin
        lane_q <= lane_q << 1;
      end
    end
  end

  // Keep the PutM header
  always_ff @(posedge clk) begin
    if (buf_alloc) begin
      src_q  <= CORE_W'(hdr.src);
      txn_q  <= hdr.txn;
      addr_q <= hdr.addr;
    end
  end

  // Gather PutM data
  assign buf_write_id   = buf_q;
  assign buf_write_lane = lane_q;
  assign buf_write_data = req_in_flit;
  assign buf_release_id = buf_q;

  // Queue decoded requests toward the pipeline
  always_comb begin
    req_entry = '0;
    req_entry.src = CORE_W'(msg_src);
    req_entry.txn = msg_txn;
    req_entry.addr = msg_addr;
    if (gathering) begin
      req_entry.opcode = OP_PUTM;
      req_entry.buf_id = buf_q;
    end else begin
      req_entry.opcode = hdr.opcode;
    end
  end

  bzd_fifo #(
      .WIDTH($bits(bzd_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_req_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(req_push),
      .push_ready(req_push_ready),
      .push_data(req_entry),
      .pop_valid(req.valid),
      .pop_ready(req.ready),
      .pop_data(req.req),
      .count(req_count)
  );

  // Queue Error messages toward response out
  assign err_entry = '{src: CORE_W'(msg_src), txn: msg_txn, addr: msg_addr, code: err_code};

  bzd_fifo #(
      .WIDTH($bits(err_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_err_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(err_push),
      .push_ready(err_push_ready),
      .push_data(err_entry),
      .pop_valid(err.valid),
      .pop_ready(err.ready),
      .pop_data(err_head),
      .count(err_count)
  );

  always_comb begin
    err_msg = '0;
    err_msg.opcode = OP_ERROR;
    err_msg.targets = NUM_CORES'(1'b1) << err_head.src;
    err_msg.txn = err_head.txn;
    err_msg.addr = err_head.addr;
    err_msg.err_code = err_head.code;
  end

  assign err.msg = err_msg;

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
