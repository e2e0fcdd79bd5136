// Lock exclusion properties

module bzd_tracker_fv_locks
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
  import bzd_tracker_fv_pkg::*;
(
    input logic                              rst_n,
    input logic           [     BADDR_W-1:0] block_x,
    input logic           [      CORE_W-1:0] core_x,
    input bzd_fv_stage_t                     s5,
    input logic                              do_alloc,
    input logic                              do_evict,
    input bzd_trk_alloc_t                    alloc_evict,
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [NUM_TRACKERS-1:0] retirable,
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS]
);

  logic [NUM_TRACKERS-1:0] block_holders;
  logic [NUM_TRACKERS-1:0] region_holders;
  logic [NUM_TRACKERS-1:0] recovery_holders;
  logic [NUM_TRACKERS-1:0] victim_holders;
  logic [NUM_TRACKERS-1:0] owner_holders;
  logic                    victim_covers;

  // Region of 2^rlog blocks that contains the chosen block, never wider than a 16-block group
  function automatic logic contains(input logic [BADDR_W-1:0] addr, input logic [RLOG_W-1:0] rlog);
    return addr[BADDR_W-1:4] == block_x[BADDR_W-1:4] &&
        ((addr[3:0] ^ block_x[3:0]) >> rlog) == 4'b0000;
  endfunction

  // Find the block locks on the chosen block and the region locks that contain it, by kind
  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_holder
    assign block_holders[i] = active[i] && !trk[i].region_lock && trk[i].addr == block_x;
    assign region_holders[i] = active[i] && trk[i].region_lock && contains(
        trk[i].addr, trk[i].rlog
    );
    assign victim_holders[i] = region_holders[i] && trk[i].kind == TRK_EVICT_REGION;
    assign recovery_holders[i] = region_holders[i] && trk[i].kind != TRK_EVICT_REGION;
    assign owner_holders[i] = victim_holders[i] && trk[i].requester == core_x;
  end

  // Let only active trackers retire, at any time, since the proof frees the retirement choice
  always_comb assume ((retirable & ~active) == '0);

  // Take a victim only where the way locks allow it: a block without a block lock, a region
  // entry whose region holds no recovery and no victim of the same owner, or a recovery where
  // no region lock is held. Never take the request's own block.
  always_comb begin
    victim_covers = 1'b0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (victim_holders[i] && trk[i].requester == alloc_evict.requester) victim_covers = 1'b1;
    end
    if (do_evict) begin
      if (!alloc_evict.region_lock && alloc_evict.addr == block_x) assume (block_holders == '0);
      if (alloc_evict.region_lock && contains(alloc_evict.addr, alloc_evict.rlog)) begin
        if (alloc_evict.kind == TRK_EVICT_REGION) begin
          assume (recovery_holders == '0 && !victim_covers);
        end else begin
          assume (region_holders == '0);
        end
      end
      if (do_alloc && !alloc_evict.region_lock) assume (alloc_evict.addr != s5.req.addr);
    end
  end

  // Prove exclusion: one block lock per block, and region locks that overlap only as victims of
  // different owners
  always_comb begin
    if (rst_n) begin
      assert ((block_holders & (block_holders - 1'b1)) == '0);
      assert ((recovery_holders & (recovery_holders - 1'b1)) == '0);
      assert (recovery_holders == '0 || victim_holders == '0);
      assert ((owner_holders & (owner_holders - 1'b1)) == '0);
    end
  end

endmodule

bind bzd_tracker_fv bzd_tracker_fv_locks u_locks (.*);
