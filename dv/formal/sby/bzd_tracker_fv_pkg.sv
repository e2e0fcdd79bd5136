// Tracker proof definitions

package bzd_tracker_fv_pkg;
  import bzd_pkg::*;

  // One lookup as it moves from S1 to S5
  typedef struct packed {
    logic valid;
    logic retried;
    logic [RQ_W-1:0] rq_id;
    bzd_req_t req;
    logic [SET_W-1:0] set;
    logic conflict;
  } bzd_fv_stage_t;

  // Targets that a tracker of this kind still awaits
  function automatic logic [PENDING_W-1:0] bzd_fv_pending(input bzd_trk_alloc_t entry);
    if (entry.kind == TRK_EVICT_REGION) return PENDING_W'($countones(entry.pending_blocks));
    return PENDING_W'($countones(entry.pending_cores));
  endfunction

endpackage
