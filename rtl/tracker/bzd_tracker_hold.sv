// Recovery hold behind older locks

module bzd_tracker_hold
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Recovery allocated at S5 in slot 0
    input logic                 recover_valid,
    input logic [  TRK_W-1:0]   recover_tid,
    input logic [BADDR_W-1:0]   recover_addr,
    input logic                 recover_region,
    input logic [ RLOG_W-1:0]   recover_rlog,

    // Tracker state
    input logic           [NUM_TRACKERS-1:0] active,
    input bzd_trk_alloc_t                    trk   [NUM_TRACKERS],

    output logic [NUM_TRACKERS-1:0] hold
);

  logic                            fresh_valid;
  logic [             TRK_W-1:0]   fresh_tid;
  logic [           BADDR_W-1:0]   fresh_addr;
  logic [     BLOCK_INDEX_W-1:0]   fresh_care;
  logic [      NUM_TRACKERS-1:0]   blockers;
  logic [      NUM_TRACKERS-1:0]   waits      [NUM_TRACKERS];

  // Register the new recovery's lock. It is compared in the next cycle, when the recovery is
  // active and every tracker active then is older than it, so no allocation of that cycle
  // needs a comparator of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) fresh_valid <= 1'b0;
    else fresh_valid <= recover_valid;
  end

  always_ff @(posedge clk) begin
    fresh_tid  <= recover_tid;
    fresh_addr <= recover_addr;
    fresh_care <= recover_region ? bzd_region_care(recover_rlog) : '1;
  end

  // Find the older trackers whose lock shares a block with the recovery's lock
  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_blocker
    logic [BLOCK_INDEX_W-1:0] care;
    assign care = trk[i].region_lock ? bzd_region_care(trk[i].rlog) : '1;
    assign blockers[i] = active[i] && (fresh_tid != TRK_W'(i)) &&
        bzd_region_hit(trk[i].addr, fresh_addr, care & fresh_care);
  end

  // Keep each recovery's blockers until they retire. A retired id leaves the set in the cycle
  // after it goes inactive, before any new use of that id becomes active.
  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : gen_wait
    always_ff @(posedge clk) begin
      if (!rst_n) waits[t] <= '0;
      else if (fresh_valid && (fresh_tid == TRK_W'(t))) waits[t] <= blockers;
      else waits[t] <= waits[t] & active;
    end

    assign hold[t] = (fresh_valid && (fresh_tid == TRK_W'(t))) || (waits[t] != '0);
  end

endmodule
