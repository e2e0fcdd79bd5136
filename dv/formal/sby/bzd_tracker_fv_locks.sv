// Lock exclusion properties

module bzd_tracker_fv_locks
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
  import bzd_tracker_fv_pkg::*;
(
    input logic                              rst_n,
    input logic           [       TRK_W-1:0] tracker_x,
    input logic           [     BADDR_W-1:0] block_x,
    input logic           [      CORE_W-1:0] core_x,
    input bzd_fv_stage_t                     s2,
    input bzd_fv_stage_t                     s3,
    input bzd_fv_stage_t                     s4,
    input bzd_fv_stage_t                     s5,
    input logic                              key_valid,
    input logic           [     BADDR_W-1:0] key_addr,
    input logic                              blk_hit,
    input logic                              reg_hit,
    input logic           [   TRK_CNT_W-1:0] free_count,
    input logic                              do_request,
    input logic                              do_recover,
    input bzd_trk_alloc_t                    alloc_req,
    input logic                              do_evict,
    input bzd_trk_alloc_t                    alloc_evict,
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [NUM_TRACKERS-1:0] retirable,
    input logic           [NUM_TRACKERS-1:0] younger_x,
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS]
);

  logic [NUM_TRACKERS-1:0] block_locks;
  logic [NUM_TRACKERS-1:0] block_holders;
  logic [NUM_TRACKERS-1:0] region_holders;
  logic [NUM_TRACKERS-1:0] victim_holders;
  logic [NUM_TRACKERS-1:0] owner_holders;
  logic [NUM_TRACKERS-1:0] younger_requests;
  logic                    victim_covers;
  logic                    recovery_x;

  // Region of 2^rlog blocks that contains the chosen block, never wider than a 16-block group
  function automatic logic contains(input logic [BADDR_W-1:0] addr, input logic [RLOG_W-1:0] rlog);
    return addr[BADDR_W-1:4] == block_x[BADDR_W-1:4] &&
        ((addr[3:0] ^ block_x[3:0]) >> rlog) == 4'b0000;
  endfunction

  // Two locks share a block when they agree above the larger one's size
  function automatic logic share(input bzd_trk_alloc_t first, input bzd_trk_alloc_t second);
    logic [RLOG_W-1:0] larger;
    larger = '0;
    if (first.region_lock) larger = first.rlog;
    if (second.region_lock && second.rlog > larger) larger = second.rlog;
    return (first.addr >> larger) == (second.addr >> larger);
  endfunction

  // Find the block locks on the chosen block and the region locks that contain it, by kind,
  // and the younger requests that share a block with the chosen recovery
  assign recovery_x = active[tracker_x] && trk[tracker_x].kind == TRK_RECOVER;

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_holder
    assign block_locks[i] = active[i] && !trk[i].region_lock && trk[i].addr == block_x;
    assign block_holders[i] = block_locks[i] && trk[i].kind != TRK_RECOVER;
    assign region_holders[i] = active[i] && trk[i].region_lock && contains(
        trk[i].addr, trk[i].rlog
    );
    assign victim_holders[i] = region_holders[i] && trk[i].kind == TRK_EVICT_REGION;
    assign owner_holders[i] = victim_holders[i] && trk[i].requester == core_x;
    assign younger_requests[i] = recovery_x && active[i] && younger_x[i] &&
        trk[i].kind == TRK_REQ && share(trk[i], trk[tracker_x]);
  end

  // Let only active trackers retire, at any time, since the proof frees the retirement choice
  always_comb assume ((retirable & ~active) == '0);

  // Take a victim only where the way locks allow it: a block without a block lock, or a region
  // entry whose region holds no victim of the same owner. A recovery's way is already invalid,
  // so the other entries of its region stay eligible. Never take the request's own block.
  always_comb begin
    victim_covers = 1'b0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (victim_holders[i] && trk[i].requester == alloc_evict.requester) victim_covers = 1'b1;
    end
    if (do_evict) begin
      if (!alloc_evict.region_lock && alloc_evict.addr == block_x) assume (block_locks == '0);
      if (alloc_evict.region_lock && contains(alloc_evict.addr, alloc_evict.rlog)) begin
        assume (!victim_covers);
      end
      if (do_request && !alloc_evict.region_lock) assume (alloc_evict.addr != s5.req.addr);
    end
  end

  // Start only recoveries that lock the chosen block. Others cannot change which trackers lock
  // it, and leaving their address free put the proof out of the solver's reach.
  always_comb begin
    if (do_recover) assume (alloc_req.region_lock ? contains(alloc_req.addr, alloc_req.rlog) :
                            alloc_req.addr == block_x);
  end

  // Prove exclusion apart from recoveries: one block lock per block, and region victims of one
  // owner apart. A recovery may lock blocks that older trackers lock, but no younger request
  // locks its blocks.
  always_comb begin
    if (rst_n) begin
      assert ((block_holders & (block_holders - 1'b1)) == '0);
      assert ((owner_holders & (owner_holders - 1'b1)) == '0);
      assert (younger_requests == '0);
    end
  end

  // Lock of an entry on a block, as the search compares them
  function automatic logic locks_block(input bzd_trk_alloc_t entry, input logic [BADDR_W-1:0] addr);
    if (entry.region_lock) return bzd_region_hit(addr, entry.addr, bzd_region_care(entry.rlog));
    return addr == entry.addr;
  endfunction

  // Lemmas for k-induction: the free count, the search key of the lookup in S2, and no active
  // lock on the block of a lookup in S3 to S5 that has not been marked as a conflict
  always_comb begin
    if (rst_n) begin
      assert (free_count == TRK_CNT_W'($countones(~active)));
      assert (key_valid == s2.valid);
      if (s2.valid) assert (key_addr == s2.req.addr);
      for (int i = 0; i < NUM_TRACKERS; i++) begin
        if (active[i]) begin
          assert (trk[i].rlog <= RLOG_W'(MAX_RLOG));
          if (s3.valid && !s3.conflict && !blk_hit && !reg_hit)
            assert (!locks_block(trk[i], s3.req.addr));
          if (s4.valid && !s4.conflict) assert (!locks_block(trk[i], s4.req.addr));
          if (s5.valid && !s5.conflict) assert (!locks_block(trk[i], s5.req.addr));
        end
      end
    end
  end

endmodule

bind bzd_tracker_fv bzd_tracker_fv_locks u_locks (.*);
