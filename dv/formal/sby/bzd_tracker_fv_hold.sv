// Recovery hold properties

module bzd_tracker_fv_hold
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
  import bzd_tracker_fv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic           [       TRK_W-1:0] tracker_x,
    input logic                              do_alloc,
    input logic                              do_evict,
    input logic           [       TRK_W-1:0] alloc_tid  [           2],
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [NUM_TRACKERS-1:0] retirable,
    input logic           [NUM_TRACKERS-1:0] hold,
    input logic           [NUM_TRACKERS-1:0] younger_x,
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS]
);

  logic [NUM_TRACKERS-1:0] blockers;
  logic                    recovery_x;
  logic                    blocked_last;
  logic                    taken_last;

  // Two locks share a block when they agree above the larger one's size
  function automatic logic share(input bzd_trk_alloc_t first, input bzd_trk_alloc_t second);
    logic [RLOG_W-1:0] larger;
    larger = '0;
    if (first.region_lock) larger = first.rlog;
    if (second.region_lock && second.rlog > larger) larger = second.rlog;
    return (first.addr >> larger) == (second.addr >> larger);
  endfunction

  // Find the older trackers whose lock shares a block with the chosen recovery's
  assign recovery_x = active[tracker_x] && trk[tracker_x].kind == TRK_RECOVER;

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_blocker
    assign blockers[i] = recovery_x && active[i] && TRK_W'(i) != tracker_x && !younger_x[i] &&
        share(trk[i], trk[tracker_x]);
  end

  // Let only active trackers retire, at any time, since the proof frees the retirement choice
  always_comb assume ((retirable & ~active) == '0);

  // Remember whether the chosen recovery was just allocated or blocked last cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_last <= 1'b0;
      taken_last   <= 1'b0;
    end else begin
      blocked_last <= blockers != '0;
      taken_last   <= (do_alloc && alloc_tid[0] == tracker_x) || (do_evict && alloc_tid[1] == tracker_x);
    end
  end

  // Prove the hold: set while an older lock on the recovery's blocks is active, and set
  // otherwise only in the cycle after the allocation or after such a lock was last active
  always_comb begin
    if (rst_n) begin
      if (blockers != '0) assert (hold[tracker_x]);
      if (recovery_x && hold[tracker_x]) assert (taken_last || blocked_last);
    end
  end

endmodule

bind bzd_tracker_fv bzd_tracker_fv_hold u_hold_props (.*);
