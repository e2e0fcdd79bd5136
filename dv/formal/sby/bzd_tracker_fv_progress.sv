// Retry wake-up progress property

module bzd_tracker_fv_progress
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
  import bzd_tracker_fv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input bzd_rq_state_e                     rq_state  [ RETRY_DEPTH],
    input bzd_wait_t                         rq_wait   [ RETRY_DEPTH],
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [NUM_TRACKERS-1:0] retirable,
    input logic           [       GEN_W-1:0] gen       [NUM_TRACKERS],
    input bzd_trk_alloc_t                    trk       [NUM_TRACKERS],
    input logic           [   TRK_CNT_W-1:0] free_count
);

  logic [RETRY_DEPTH-1:0] waiting;
  logic [RETRY_DEPTH-1:0] met;
  logic [RETRY_DEPTH-1:0] waiting_last;
  logic [RETRY_DEPTH-1:0] met_last;
  logic                   running_last;

  // Decide whether each entry's wait is over, from the tracker state alone
  always_comb begin
    for (int e = 0; e < RETRY_DEPTH; e++) begin
      waiting[e] = rq_state[e] == RQ_WAIT;
      case (rq_wait[e].kind)
        WAIT_TRACKER: met[e] = !(active[rq_wait[e].tid] && gen[rq_wait[e].tid] == rq_wait[e].gen);
        WAIT_SET: begin
          met[e] = 1'b1;
          for (int i = 0; i < NUM_TRACKERS; i++) begin
            if (active[i] && trk[i].set == rq_wait[e].set) met[e] = 1'b0;
          end
        end
        WAIT_FREE: met[e] = free_count >= TRK_CNT_W'(2);
        default: met[e] = 1'b1;
      endcase
    end
  end

  // Let only active trackers retire, at any time, since the proof frees the retirement choice
  always_comb assume ((retirable & ~active) == '0);

  always_ff @(posedge clk) begin
    running_last <= rst_n;
    waiting_last <= waiting;
    met_last     <= met;
  end

  // Leave the wait within two cycles of the condition being met
  always_comb begin
    if (rst_n && running_last) assert ((waiting & waiting_last & met_last) == '0);
  end

endmodule

bind bzd_tracker_fv bzd_tracker_fv_progress u_progress (.*);
