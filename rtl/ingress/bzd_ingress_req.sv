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

  typedef struct packed {
    logic [CORE_W-1:0] src;
    logic [TXN_W-1:0] txn;
    logic [BADDR_W-1:0] addr;
    logic [ERR_CODE_W-1:0] code;
  } err_entry_t;

  // Requests use only some header fields and the home of the map
  /* verilator lint_off UNUSEDSIGNAL */
  bzd_hdr_t hdr;
  bzd_amap_t amap;
  bzd_hdr_t msg_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic home_bad;
  logic deliver;
  logic deliver_data;
  logic reject;
  logic [3:0] reject_type;

  logic req_push_ready;
  bzd_req_t req_entry;
  logic err_push;
  logic err_push_ready;
  logic [ERR_CODE_W-1:0] err_code;
  err_entry_t err_entry;
  err_entry_t err_head;
  bzd_msg_t err_msg;
  // Only the queue flags are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] req_count;
  logic [QUEUE_COUNT_W-1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the home of the header
  assign hdr = bzd_hdr_t'(req_in_flit);
  assign amap = bzd_map(hdr.addr, ctl.rlog, ctl.hash);
  assign home_bad = amap.home != home_id;

  bzd_ingress_framer #(
      .MSG_CLASS(CLASS_REQUEST)
  ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .enable(!ctl.init_busy),
      .start_hold(ctl.req_stop),
      .out_ready(req_push_ready && err_push_ready),
      .in_valid(req_in_valid),
      .in_ready(req_in_ready),
      .in_head(req_in_head),
      .in_tail(req_in_tail),
      .in_flit(req_in_flit),
      .home_bad(home_bad),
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

  // Queue decoded requests toward the pipeline
  always_comb begin
    req_entry = '0;
    req_entry.opcode = msg_hdr.opcode;
    req_entry.src = CORE_W'(msg_hdr.src);
    req_entry.txn = msg_hdr.txn;
    req_entry.addr = msg_hdr.addr;
    if (deliver_data) req_entry.buf_id = buf_write_id;
  end

  bzd_fifo #(
      .WIDTH($bits(bzd_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_req_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(deliver),
      .push_ready(req_push_ready),
      .push_data(req_entry),
      .pop_valid(req.valid),
      .pop_ready(req.ready),
      .pop_data(req.req),
      .count(req_count)
  );

  // Answer every rejection but an out-of-range requester with an Error
  always_comb begin
    case (reject_type)
      ELOG_RESERVED: err_code = ERRC_RESERVED;
      ELOG_CLASS: err_code = ERRC_CLASS;
      ELOG_HOME: err_code = ERRC_HOME;
      default: err_code = ERRC_MALFORMED;
    endcase
  end

  assign err_push = reject && (reject_type != ELOG_RANGE);
  assign err_entry = '{
          src: CORE_W'(msg_hdr.src),
          txn: msg_hdr.txn,
          addr: msg_hdr.addr,
          code: err_code
      };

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

endmodule
