// Retry queue conservation and order properties

module bzd_tracker_fv_retry
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
  import bzd_tracker_fv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pick_now,
    input bzd_fv_stage_t                s5,
    input logic                         take_retry,
    input logic                         park_valid,
    input logic                         park_rq_valid,
    input logic                         done_valid,
    input logic          [    RQ_W-1:0] rq_id,
    input bzd_req_t                     rq_req,
    input logic          [RQ_CNT_W-1:0] rq_free,
    input bzd_rq_state_e                rq_state     [RETRY_DEPTH],
    input bzd_req_t                     rq_entry     [RETRY_DEPTH]
);

  typedef enum logic [1:0] {
    WATCH_NONE,
    WATCH_PARKED,
    WATCH_FLIGHT,
    WATCH_LEFT
  } watch_e;

  localparam int unsigned WATCHES = 2;

  logic                       new_park;
  logic     [RETRY_DEPTH-1:0] used;
  logic     [   RQ_CNT_W-1:0] outstanding;
  watch_e                     watch_state [WATCHES];
  bzd_req_t                   watch_req   [WATCHES];
  logic     [       RQ_W-1:0] watch_id    [WATCHES];
  logic     [RETRY_DEPTH-1:0] holds       [WATCHES];
  logic     [    WATCHES-1:0] issued;
  logic     [    WATCHES-1:0] decided;
  logic     [    WATCHES-1:0] starts;
  logic     [    WATCHES-1:0] queued;

  assign new_park = park_valid && !park_rq_valid;

  for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_entry
    assign used[e] = rq_state[e] != RQ_FREE;
  end

  // Watch the first request, and a second one parked after it
  for (genvar w = 0; w < WATCHES; w++) begin : gen_watch
    for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_hold
      assign holds[w][e] = used[e] && rq_entry[e] == watch_req[w];
    end
    assign queued[w] = watch_state[w] inside {WATCH_PARKED, WATCH_FLIGHT};
    assign issued[w] = take_retry && watch_state[w] != WATCH_NONE && rq_req == watch_req[w];
    assign decided[w] = s5.valid && s5.retried && watch_state[w] == WATCH_FLIGHT &&
        s5.req == watch_req[w];
  end

  assign starts[0] = watch_state[0] == WATCH_NONE && pick_now && new_park;
  assign starts[1] = watch_state[1] == WATCH_NONE && queued[0] && pick_now && new_park;

  always_ff @(posedge clk) begin
    for (int w = 0; w < WATCHES; w++) begin
      if (!rst_n) begin
        watch_state[w] <= WATCH_NONE;
        watch_req[w]   <= '0;
        watch_id[w]    <= '0;
      end else if (starts[w]) begin
        watch_state[w] <= WATCH_PARKED;
        watch_req[w]   <= s5.req;
      end else if (issued[w]) begin
        watch_state[w] <= WATCH_FLIGHT;
        watch_id[w]    <= rq_id;
      end else if (decided[w]) begin
        watch_state[w] <= park_valid ? WATCH_PARKED : WATCH_LEFT;
      end
    end
  end

  // Park a new request only when it differs from every outstanding and every watched one, as a
  // requester never reuses a transaction id before its request completes
  always_comb begin
    if (new_park) begin
      for (int e = 0; e < RETRY_DEPTH; e++) begin
        if (used[e]) assume (rq_entry[e] != s5.req);
      end
      for (int w = 0; w < WATCHES; w++) begin
        if (watch_state[w] != WATCH_NONE) assume (s5.req != watch_req[w]);
      end
    end
  end

  // Count requests that are parked or in flight from the queue
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + RQ_CNT_W'(new_park) - RQ_CNT_W'(done_valid);
  end

  always_comb begin
    if (rst_n) begin
      // Find an entry for every new park, and lose or add none
      if (new_park) assert (rq_free != '0);
      assert (rq_free == RQ_CNT_W'(RETRY_DEPTH) - outstanding);
      assert (RQ_CNT_W'($countones(used)) == outstanding);

      // Keep a parked request in exactly one entry until it is decided, then never issue it again
      for (int w = 0; w < WATCHES; w++) begin
        if (issued[w]) assert (watch_state[w] == WATCH_PARKED);
        if (watch_state[w] == WATCH_PARKED) begin
          assert ($countones(holds[w]) == 1);
          for (int e = 0; e < RETRY_DEPTH; e++) begin
            if (holds[w][e]) assert (rq_state[e] inside {RQ_WAIT, RQ_READY});
          end
        end
        if (watch_state[w] == WATCH_FLIGHT) begin
          assert (holds[w] == (RETRY_DEPTH'(1) << watch_id[w]));
          assert (rq_state[watch_id[w]] == RQ_FLIGHT);
        end
        if (watch_state[w] == WATCH_LEFT) assert (holds[w] == '0);
      end

      // Issue the younger request only when the older one is not ready
      if (issued[1] && watch_state[0] == WATCH_PARKED) begin
        for (int e = 0; e < RETRY_DEPTH; e++) begin
          if (holds[0][e]) assert (rq_state[e] != RQ_READY);
        end
      end
    end
  end

endmodule

bind bzd_tracker_fv bzd_tracker_fv_retry u_retry (.*);
