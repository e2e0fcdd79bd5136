// Lock search for the pipeline

module bzd_tracker_search
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S1 key
    input logic               srch_valid,
    input logic [BADDR_W-1:0] srch_addr,
    input logic [  SET_W-1:0] srch_set,
    input logic               srch_rq_valid,
    input logic [   RQ_W-1:0] srch_rq_id,

    // Tracker state
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [       GEN_W-1:0] gen   [NUM_TRACKERS],
    input bzd_trk_alloc_t                    trk   [NUM_TRACKERS],

    // S2 key to the retry queue and its answer
    output logic                    key_valid,
    output logic      [BADDR_W-1:0] key_addr,
    output logic                    key_rq_valid,
    output logic      [   RQ_W-1:0] key_rq_id,
    input  logic                    rq_match,
    input  bzd_wait_t               rq_match_wait,

    // S3 results
    output logic                     blk_hit,
    output bzd_wait_t                blk_wait,
    output logic                     reg_hit,
    output bzd_wait_t                reg_wait,
    output logic                     rq_hit,
    output bzd_wait_t                rq_wait,
    output logic      [NUM_WAYS-1:0] way_lock
);

  logic      [       SET_W-1:0] key_set;
  logic      [NUM_TRACKERS-1:0] block_match;
  logic      [NUM_TRACKERS-1:0] region_match;
  logic      [NUM_TRACKERS-1:0] set_match;
  logic      [NUM_TRACKERS-1:0] block_first;
  logic      [NUM_TRACKERS-1:0] region_first;
  bzd_wait_t                    block_found;
  bzd_wait_t                    region_found;
  logic      [    NUM_WAYS-1:0] ways_found;

  // Register the S1 key
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_valid    <= 1'b0;
      key_addr     <= '0;
      key_set      <= '0;
      key_rq_valid <= 1'b0;
      key_rq_id    <= '0;
    end else begin
      key_valid    <= srch_valid;
      key_addr     <= srch_addr;
      key_set      <= srch_set;
      key_rq_valid <= srch_valid && srch_rq_valid;
      key_rq_id    <= srch_rq_id;
    end
  end

  // Compare the key with every tracker
  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_compare
    logic same_region;
    assign same_region = bzd_region_hit(key_addr, trk[i].addr, bzd_region_care(trk[i].rlog));
    assign block_match[i] = active[i] && !trk[i].region_lock && (key_addr == trk[i].addr);
    assign region_match[i] = active[i] && trk[i].region_lock && same_region;
    assign set_match[i] = active[i] && (key_set == trk[i].set);
  end

  // Name the lowest matching tracker. Region victims of several owners can lock one region.
  assign block_first  = block_match & (~block_match + 1'b1);
  assign region_first = region_match & (~region_match + 1'b1);

  always_comb begin
    block_found  = '{kind: WAIT_TRACKER, tid: bzd_trk_index(block_first), gen: '0, set: '0};
    region_found = '{kind: WAIT_TRACKER, tid: bzd_trk_index(region_first), gen: '0, set: '0};
    ways_found   = '0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (block_first[i]) begin
        block_found.gen = block_found.gen | gen[i];
        block_found.set = block_found.set | trk[i].set;
      end
      if (region_first[i]) begin
        region_found.gen = region_found.gen | gen[i];
        region_found.set = region_found.set | trk[i].set;
      end
      if (set_match[i]) ways_found = ways_found | trk[i].way_mask;
    end
  end

  // Register the results for S3. They take no reset, because the lookup reads them only with
  // its own S3 valid, and the reset key valid clears the hits and locks one edge into reset.
  always_ff @(posedge clk) begin
    blk_hit  <= key_valid && (block_match != '0);
    blk_wait <= block_found;
    reg_hit  <= key_valid && (region_match != '0);
    reg_wait <= region_found;
    rq_hit   <= key_valid && rq_match;
    rq_wait  <= rq_match_wait;
    way_lock <= key_valid ? ways_found : '0;
  end

endmodule
