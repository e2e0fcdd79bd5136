// Tracker unit definitions

package bzd_tracker_pkg;
  import bzd_pkg::*;

  // Block index within a 16-block group
  localparam int unsigned BLOCK_INDEX_W = $clog2(GROUP_BLOCKS);

  // Retry queue entry states
  typedef enum logic [1:0] {
    RQ_FREE   = 2'd0,
    RQ_WAIT   = 2'd1,
    RQ_READY  = 2'd2,
    RQ_FLIGHT = 2'd3
  } bzd_rq_state_e;

  // Block-index bits that still tell regions of 2^rlog blocks apart
  function automatic logic [BLOCK_INDEX_W-1:0] bzd_region_care(input logic [RLOG_W-1:0] rlog);
    logic [BLOCK_INDEX_W-1:0] care;
    case (rlog)
      3'd0: care = 4'b1111;
      3'd1: care = 4'b1110;
      3'd2: care = 4'b1100;
      3'd3: care = 4'b1000;
      default: care = 4'b0000;
    endcase
    return care;
  endfunction

  // Same region, given the region's care bits
  function automatic logic bzd_region_hit(input logic [BADDR_W-1:0] a, input logic [BADDR_W-1:0] b,
                                          input logic [BLOCK_INDEX_W-1:0] care);
    logic [BLOCK_INDEX_W-1:0] differ;
    differ = a[BLOCK_INDEX_W-1:0] ^ b[BLOCK_INDEX_W-1:0];
    return (a[BADDR_W-1:BLOCK_INDEX_W] == b[BADDR_W-1:BLOCK_INDEX_W]) && ((differ & care) == '0);
  endfunction

  // Index of a one-hot tracker vector
  function automatic logic [TRK_W-1:0] bzd_trk_index(input logic [NUM_TRACKERS-1:0] onehot);
    logic [TRK_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (onehot[i]) index = index | TRK_W'(i);
    end
    return index;
  endfunction

  // Index of a one-hot retry-entry vector
  function automatic logic [RQ_W-1:0] bzd_rq_index(input logic [RETRY_DEPTH-1:0] onehot);
    logic [RQ_W-1:0] index;
    index = '0;
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      if (onehot[i]) index = index | RQ_W'(i);
    end
    return index;
  endfunction

  // Follow-up owed once the count is zero
  function automatic logic bzd_follow_due(input bzd_follow_e follow, input logic data_sent);
    return (follow == FOLLOW_READSEND) || (follow == FOLLOW_GRANTM) ||
        ((follow == FOLLOW_FWD) && !data_sent);
  endfunction

endpackage
