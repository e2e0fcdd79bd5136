// Tracker lifetime cover

module bzd_tracker_fv_life
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic           [       TRK_W-1:0] tracker_x,
    input logic                              do_alloc,
    input logic                              do_evict,
    input bzd_trk_alloc_t                    alloc_req,
    input bzd_trk_alloc_t                    alloc_evict,
    input logic           [       TRK_W-1:0] alloc_tid  [           2],
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [       GEN_W-1:0] gen        [NUM_TRACKERS],
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS],
    input bzd_ack_t                          ack_msg,
    input logic                              ack_accept,
    input logic                              sent_valid,
    input logic           [       TRK_W-1:0] sent_tid,
    input logic           [       GEN_W-1:0] sent_gen
);

  logic       taken;
  logic       counting;
  logic       snooped;
  logic       acked;
  logic       active_last;
  logic [1:0] lifetimes;

  // Follow one use of the chosen tracker from allocation to retirement
  assign taken = (do_alloc && alloc_tid[0] == tracker_x) || (do_evict && alloc_tid[1] == tracker_x);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting    <= 1'b0;
      snooped     <= 1'b0;
      acked       <= 1'b0;
      active_last <= 1'b0;
      lifetimes   <= '0;
    end else begin
      active_last <= active[tracker_x];
      if (taken) begin
        counting <= ((do_evict && alloc_tid[1] == tracker_x) ? alloc_evict.count : alloc_req.count) != '0;
        snooped  <= 1'b0;
        acked    <= 1'b0;
      end else begin
        if (sent_valid && sent_tid == tracker_x && active[tracker_x] && sent_gen == gen[tracker_x])
          snooped <= 1'b1;
        if (ack_accept && ack_msg.tracker == tracker_x && trk[tracker_x].count == PENDING_W'(1) &&
            ack_msg.opcode inside {OP_INVACK, OP_FWDACK})
          acked <= 1'b1;
      end

      // Count a use that was allocated with a count, snooped, counted to zero and retired
      if (active_last && !active[tracker_x] && counting && snooped && acked && lifetimes != 2'd3)
        lifetimes <= lifetimes + 2'd1;
    end
  end

  // Reach a third allocation of the tracker after two whole uses
  always_comb begin
    if (rst_n) cover (lifetimes == 2'd2 && active[tracker_x]);
  end

endmodule

bind bzd_tracker_fv bzd_tracker_fv_life u_life (.*);
