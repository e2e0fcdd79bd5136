// Ingress unit

module bzd_ingress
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

    // Response in
    input logic rsp_in_valid,
    output logic rsp_in_ready,
    input logic rsp_in_head,
    input logic rsp_in_tail,
    input logic [FLIT_W-1:0] rsp_in_flit,

    bzd_ctl_if.user ctl,
    bzd_req_if.ingress req,
    bzd_ack_if.ingress ack,
    bzd_sent_if.ingress sent,
    bzd_buf_if.ingress buf_if,
    bzd_msg_if.source err,
    bzd_drain_if.ingress drain,
    bzd_event_if.source ev
);

  localparam int unsigned NUM_BUFS = REQ_BUFS + RSP_BUFS;

  // Request pool
  logic req_buf_avail;
  logic [BUF_W-1:0] req_buf_free_id;
  logic req_buf_alloc;
  logic req_buf_write;
  logic [BUF_W-1:0] req_buf_write_id;
  logic [DATA_FLITS-1:0] req_buf_write_lane;
  logic [FLIT_W-1:0] req_buf_write_data;
  logic req_buf_release;
  logic [BUF_W-1:0] req_buf_release_id;

  // Response pool
  logic rsp_buf_avail;
  logic [BUF_W-1:0] rsp_buf_free_id;
  logic rsp_buf_alloc;
  logic rsp_buf_write;
  logic [BUF_W-1:0] rsp_buf_write_id;
  logic [DATA_FLITS-1:0] rsp_buf_write_lane;
  logic [FLIT_W-1:0] rsp_buf_write_data;
  logic rsp_buf_release;
  logic [BUF_W-1:0] rsp_buf_release_id;
  logic rsp_buf_refuse;
  logic [BUF_W-1:0] rsp_buf_refuse_id;

  // Log records of both inputs
  logic req_log_valid;
  bzd_elog_t req_log;
  logic req_log_taken;
  logic rsp_log_valid;
  bzd_elog_t rsp_log;
  logic rsp_log_taken;
  logic rsp_turn_q;
  bzd_events_t events;

  // Buffer occupancy for the drain
  logic [NUM_BUFS-1:0] bufs_busy;

  bzd_ingress_req u_req (
      .clk(clk),
      .rst_n(rst_n),
      .home_id(home_id),
      .req_in_valid(req_in_valid),
      .req_in_ready(req_in_ready),
      .req_in_head(req_in_head),
      .req_in_tail(req_in_tail),
      .req_in_flit(req_in_flit),
      .ctl(ctl),
      .req(req),
      .err(err),
      .log_valid(req_log_valid),
      .log_record(req_log),
      .log_taken(req_log_taken),
      .buf_avail(req_buf_avail),
      .buf_free_id(req_buf_free_id),
      .buf_alloc(req_buf_alloc),
      .buf_write(req_buf_write),
      .buf_write_id(req_buf_write_id),
      .buf_write_lane(req_buf_write_lane),
      .buf_write_data(req_buf_write_data),
      .buf_release(req_buf_release),
      .buf_release_id(req_buf_release_id)
  );

  bzd_ingress_rsp u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_ready(rsp_in_ready),
      .rsp_in_head(rsp_in_head),
      .rsp_in_tail(rsp_in_tail),
      .rsp_in_flit(rsp_in_flit),
      .ack(ack),
      .sent(sent),
      .wr_valid(buf_if.wr_valid),
      .wr_ready(buf_if.wr_ready),
      .wr_cmd(buf_if.wr_cmd),
      .sent_valid(buf_if.sent_valid),
      .log_valid(rsp_log_valid),
      .log_record(rsp_log),
      .log_taken(rsp_log_taken),
      .buf_avail(rsp_buf_avail),
      .buf_free_id(rsp_buf_free_id),
      .buf_alloc(rsp_buf_alloc),
      .buf_write(rsp_buf_write),
      .buf_write_id(rsp_buf_write_id),
      .buf_write_lane(rsp_buf_write_lane),
      .buf_write_data(rsp_buf_write_data),
      .buf_release(rsp_buf_release),
      .buf_release_id(rsp_buf_release_id),
      .buf_refuse(rsp_buf_refuse),
      .buf_refuse_id(rsp_buf_refuse_id)
  );

  bzd_ingress_bufs u_bufs (
      .clk(clk),
      .rst_n(rst_n),
      .req_avail(req_buf_avail),
      .req_free_id(req_buf_free_id),
      .req_alloc(req_buf_alloc),
      .req_write(req_buf_write),
      .req_write_id(req_buf_write_id),
      .req_write_lane(req_buf_write_lane),
      .req_write_data(req_buf_write_data),
      .req_release(req_buf_release),
      .req_release_id(req_buf_release_id),
      .rsp_avail(rsp_buf_avail),
      .rsp_free_id(rsp_buf_free_id),
      .rsp_alloc(rsp_buf_alloc),
      .rsp_write(rsp_buf_write),
      .rsp_write_id(rsp_buf_write_id),
      .rsp_write_lane(rsp_buf_write_lane),
      .rsp_write_data(rsp_buf_write_data),
      .rsp_release(rsp_buf_release),
      .rsp_release_id(rsp_buf_release_id),
      .rsp_refuse(rsp_buf_refuse),
      .rsp_refuse_id(rsp_buf_refuse_id),
      .rd_id(buf_if.rd_id),
      .rd_data(buf_if.rd_data),
      .free_valid(buf_if.free_valid),
      .free_id(buf_if.free_id),
      .busy(bufs_busy)
  );

  // Merge log records, alternating when both inputs wait
  assign req_log_taken = req_log_valid && (!rsp_log_valid || !rsp_turn_q);
  assign rsp_log_taken = rsp_log_valid && (!req_log_valid || rsp_turn_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_turn_q <= 1'b0;
    end else if (req_log_valid && rsp_log_valid) begin
      rsp_turn_q <= !rsp_turn_q;
    end
  end

  // Count each rejection as its record leaves
  always_comb begin
    events = '0;
    events.rejected = {1'b0, ev.log_valid};
  end

  // Report what the drain and its checker need
  assign drain.req_empty = !req.valid && bufs_busy[REQ_BUFS-1:0] == '0;
  assign drain.bufs_empty = bufs_busy == '0;
  assign drain.req_head = req_in_valid && req_in_ready && req_in_head;

  assign ev.log_valid = req_log_valid || rsp_log_valid;
  assign ev.log = req_log_taken ? req_log : rsp_log;
  assign ev.log_second = 1'b0;
  assign ev.ev = events;

endmodule
