// Ingress block buffers

module bzd_ingress_bufs
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request pool, ids 0 to REQ_BUFS-1
    output logic req_avail,
    output logic [BUF_W-1:0] req_free_id,
    input logic req_alloc,
    input logic req_write,
    // Request ids need no pool bit
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BUF_W-1:0] req_write_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DATA_FLITS-1:0] req_write_lane,
    input logic [FLIT_W-1:0] req_write_data,
    input logic req_release,
    input logic [BUF_W-1:0] req_release_id,

    // Response pool, ids REQ_BUFS and up
    output logic rsp_avail,
    output logic [BUF_W-1:0] rsp_free_id,
    input logic rsp_alloc,
    input logic rsp_write,
    input logic [BUF_W-1:0] rsp_write_id,
    input logic [DATA_FLITS-1:0] rsp_write_lane,
    input logic [FLIT_W-1:0] rsp_write_data,
    input logic rsp_release,
    input logic [BUF_W-1:0] rsp_release_id,
    input logic rsp_refuse,
    input logic [BUF_W-1:0] rsp_refuse_id,

    // LLC port read and release
    input logic [BUF_W-1:0] rd_id,
    output logic [BLOCK_BITS-1:0] rd_data,
    input logic free_valid,
    input logic [BUF_W-1:0] free_id,

    // Buffers in use, request buffers first
    output logic [REQ_BUFS+RSP_BUFS-1:0] busy
);

  localparam int unsigned NUM_BUFS = REQ_BUFS + RSP_BUFS;
  localparam int unsigned REQ_INDEX_W = $clog2(REQ_BUFS);
  localparam int unsigned RSP_INDEX_W = $clog2(RSP_BUFS);

  logic [DATA_FLITS-1:0][FLIT_W-1:0] req_block_q[REQ_BUFS];
  logic [DATA_FLITS-1:0][FLIT_W-1:0] rsp_block_q[RSP_BUFS];
  logic [NUM_BUFS-1:0] busy_q;
  logic [NUM_BUFS-1:0] taken;
  logic [NUM_BUFS-1:0] freed;
  logic [REQ_INDEX_W-1:0] req_write_index;
  logic [RSP_INDEX_W-1:0] rsp_write_index;
  logic rd_rsp_pool;

  // Pick the lowest free id of each pool
  always_comb begin
    req_free_id = '0;
    for (int unsigned i = REQ_BUFS; i > 0; i--) begin
      if (!busy_q[i-1]) req_free_id = BUF_W'(i - 1);
    end
  end

  always_comb begin
    rsp_free_id = BUF_W'(REQ_BUFS);
    for (int unsigned i = NUM_BUFS; i > REQ_BUFS; i--) begin
      if (!busy_q[i-1]) rsp_free_id = BUF_W'(i - 1);
    end
  end

  assign req_avail = !(&busy_q[REQ_BUFS-1:0]);
  assign rsp_avail = !(&busy_q[NUM_BUFS-1:REQ_BUFS]);

  // Track allocation and release
  always_comb begin
    taken = '0;
    freed = '0;
    if (req_alloc) taken[req_free_id] = 1'b1;
    if (rsp_alloc) taken[rsp_free_id] = 1'b1;
    if (req_release) freed[req_release_id] = 1'b1;
    if (rsp_release) freed[rsp_release_id] = 1'b1;
    if (rsp_refuse) freed[rsp_refuse_id] = 1'b1;
    if (free_valid) freed[free_id] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q | taken) & ~freed;
    end
  end

  assign busy = busy_q;

  // Store data flits
  assign req_write_index = REQ_INDEX_W'(req_write_id);
  assign rsp_write_index = RSP_INDEX_W'(rsp_write_id - BUF_W'(REQ_BUFS));

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < DATA_FLITS; lane++) begin
      if (req_write && req_write_lane[lane]) begin
        req_block_q[req_write_index][lane] <= req_write_data;
      end
      if (rsp_write && rsp_write_lane[lane]) begin
        rsp_block_q[rsp_write_index][lane] <= rsp_write_data;
      end
    end
  end

  // Read the block for the LLC port
  assign rd_rsp_pool = rd_id >= BUF_W'(REQ_BUFS);
  assign rd_data = rd_rsp_pool ? BLOCK_BITS'(rsp_block_q[RSP_INDEX_W'(rd_id - BUF_W'(REQ_BUFS))])
                               : BLOCK_BITS'(req_block_q[REQ_INDEX_W'(rd_id)]);

endmodule
