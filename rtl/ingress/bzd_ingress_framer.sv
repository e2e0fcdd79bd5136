// Mesh input framer

module bzd_ingress_framer
  import bzd_pkg::*;
#(
    parameter bzd_msg_class_e MSG_CLASS = CLASS_REQUEST
) (
    input logic clk,
    input logic rst_n,

    // Channel state
    input logic enable,
    input logic start_hold,
    input logic out_ready,

    // Mesh input
    input  logic              in_valid,
    output logic              in_ready,
    input  logic              in_head,
    input  logic              in_tail,
    input  logic [FLIT_W-1:0] in_flit,

    // Header checks of the channel
    input logic home_bad,

    // Whole messages
    output logic     deliver,
    output logic     deliver_data,
    output bzd_hdr_t msg_hdr,

    // Rejected messages
    output logic       reject,
    output logic [3:0] reject_type,

    // Log record, held until taken
    output logic      log_valid,
    output bzd_elog_t log_record,
    input  logic      log_taken,

    // Buffer pool
    input  logic                  buf_avail,
    input  logic [     BUF_W-1:0] buf_free_id,
    output logic                  buf_alloc,
    output logic                  buf_write,
    output logic [     BUF_W-1:0] buf_write_id,
    output logic [DATA_FLITS-1:0] buf_write_lane,
    output logic [    FLIT_W-1:0] buf_write_data,
    output logic                  buf_release,
    output logic [     BUF_W-1:0] buf_release_id
);

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_GATHER,
    RX_DROP
  } rx_state_e;

  rx_state_e                  state_q;
  rx_state_e                  next_state;
  logic      [DATA_FLITS-1:0] lane_q;
  logic      [     BUF_W-1:0] buf_q;
  logic                       home_bad_q;
  bzd_hdr_t                   hdr_q;

  bzd_hdr_t                   hdr;
  logic      [           2:0] msg_class;
  logic                       range_bad;
  logic                       tracker_bad;
  logic                       is_data;
  logic                       length_bad;
  logic                       gathering;
  logic                       starts;
  logic                       continues;
  logic                       skips;
  logic                       last_lane;
  logic                       open;
  logic                       room;
  logic                       start_ok;
  logic                       accept;
  logic                       abort;

  // Decode the flit as a header
  assign hdr = bzd_hdr_t'(in_flit);
  assign msg_class = bzd_class(hdr.opcode);
  assign range_bad = hdr.src >= NODE_W'(NUM_CORES);

  // Drop an answer to a tracker that a reduced build lacks, as no live tracker would take it
  if (MSG_CLASS == CLASS_RSP_IN && NUM_TRACKERS < (1 << FLIT_TRK_W)) begin : gen_tracker_range
    assign tracker_bad = hdr.tracker >= FLIT_TRK_W'(NUM_TRACKERS);
  end else begin : gen_tracker_field
    assign tracker_bad = 1'b0;
  end

  assign is_data = (msg_class == MSG_CLASS) && (bzd_flits(hdr.opcode) == 3'd5);

  // A data message must not end at its header and a one-flit message must
  assign length_bad = !in_head || (is_data == in_tail);

  // Classify the flit against the framing state
  assign gathering = state_q == RX_GATHER;
  assign starts = !gathering && (in_head || state_q == RX_IDLE);
  assign continues = gathering && !in_head;
  assign skips = state_q == RX_DROP && !in_head;
  assign last_lane = lane_q[DATA_FLITS-1];

  // Accept when every output of the flit has room
  assign open = rst_n && enable;
  assign room = out_ready && (!log_valid || log_taken);
  assign start_ok = !start_hold && (!(in_head && is_data) || buf_avail);
  assign in_ready = open && room && (continues || skips || (starts && start_ok));
  assign accept = in_valid && in_ready;

  // A head inside a data message ends it as malformed and waits one cycle
  assign abort = open && room && gathering && in_valid && in_head;

  // Report the header of the message that the flit belongs to
  assign msg_hdr = starts ? hdr : hdr_q;

  // Decide the outcome of the flit
  always_comb begin
    next_state = state_q;
    deliver = 1'b0;
    reject = 1'b0;
    reject_type = ELOG_NONE;
    buf_alloc = 1'b0;
    buf_write = 1'b0;
    buf_release = 1'b0;

    if (abort) begin
      reject = 1'b1;
      reject_type = ELOG_MALFORMED;
      buf_release = 1'b1;
      next_state = RX_IDLE;
    end else if (accept && starts) begin
      next_state = in_tail ? RX_IDLE : RX_DROP;
      if (range_bad) begin
        reject = 1'b1;
        reject_type = ELOG_RANGE;
      end else if (msg_class == CLASS_RESERVED) begin
        reject = 1'b1;
        reject_type = ELOG_RESERVED;
      end else if (msg_class != MSG_CLASS) begin
        reject = 1'b1;
        reject_type = ELOG_CLASS;
      end else if (length_bad) begin
        reject = 1'b1;
        reject_type = ELOG_MALFORMED;
      end else if (tracker_bad) begin
        reject = 1'b1;
        reject_type = ELOG_ACK;
      end else if (is_data) begin
        buf_alloc  = 1'b1;
        next_state = RX_GATHER;
      end else if (home_bad) begin
        reject = 1'b1;
        reject_type = ELOG_HOME;
      end else begin
        deliver = 1'b1;
      end
    end else if (accept && continues) begin
      if (last_lane != in_tail) begin
        reject = 1'b1;
        reject_type = ELOG_MALFORMED;
        buf_release = 1'b1;
        next_state = in_tail ? RX_IDLE : RX_DROP;
      end else begin
        buf_write = 1'b1;
        if (last_lane) begin
          next_state = RX_IDLE;
          if (home_bad_q) begin
            reject = 1'b1;
            reject_type = ELOG_HOME;
            buf_release = 1'b1;
          end else begin
            deliver = 1'b1;
          end
        end
      end
    end
  end

  assign deliver_data = gathering;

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

  // Keep the data message header
  always_ff @(posedge clk) begin
    if (buf_alloc) hdr_q <= hdr;
  end

  // Gather data flits
  assign buf_write_id   = buf_q;
  assign buf_write_lane = lane_q;
  assign buf_write_data = in_flit;
  assign buf_release_id = buf_q;

  // Hold the log record until the merge takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
    end else if (reject) begin
      log_valid <= 1'b1;
    end else if (log_taken) begin
      log_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reject) begin
      log_record <= '{etype: reject_type, source: msg_hdr.src, addr: msg_hdr.addr, default: '0};
    end
  end

endmodule
