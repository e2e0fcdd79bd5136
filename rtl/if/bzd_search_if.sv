// Pipeline access to the trackers and the retry queue

interface bzd_search_if;
  import bzd_pkg::*;

  // S1 search key
  logic srch_valid;
  logic [BADDR_W-1:0] srch_addr;
  logic [SET_W-1:0] srch_set;
  logic srch_rq_valid;
  logic [RQ_W-1:0] srch_rq_id;

  // S3 search result, sampled against the state of the S2 cycle
  logic blk_hit;
  bzd_wait_t blk_wait;
  logic reg_hit;
  bzd_wait_t reg_wait;
  logic rq_hit;
  bzd_wait_t rq_wait;
  logic [NUM_WAYS-1:0] way_lock;

  // Live tracker pool state
  logic [TRK_CNT_W-1:0] free_count;
  logic retiring;
  logic [TRK_W-1:0] alloc_tid[2];
  logic [GEN_W-1:0] alloc_gen[2];

  // S5 allocation, slot 0 before slot 1
  logic alloc_valid[2];
  bzd_trk_alloc_t alloc_data[2];

  // S5 park into the retry queue
  logic park_valid;
  bzd_req_t park_req;
  bzd_wait_t park_wait;
  logic park_rq_valid;
  logic [RQ_W-1:0] park_rq_id;

  // S5 completion of a retried lookup
  logic done_valid;
  logic [RQ_W-1:0] done_rq_id;

  // Retry queue issue, oldest ready first
  logic rq_valid;
  logic rq_ready;
  logic [RQ_W-1:0] rq_id;
  bzd_req_t rq_req;

  // Retry queue state for the issue hold
  logic [RQ_CNT_W-1:0] rq_free;
  logic rq_hold_new;
  logic rq_pair;

  modport tracker(
      input srch_valid,
      input srch_addr,
      input srch_set,
      input srch_rq_valid,
      input srch_rq_id,
      output blk_hit,
      output blk_wait,
      output reg_hit,
      output reg_wait,
      output rq_hit,
      output rq_wait,
      output way_lock,
      output free_count,
      output retiring,
      output alloc_tid,
      output alloc_gen,
      input alloc_valid,
      input alloc_data,
      input park_valid,
      input park_req,
      input park_wait,
      input park_rq_valid,
      input park_rq_id,
      input done_valid,
      input done_rq_id,
      output rq_valid,
      input rq_ready,
      output rq_id,
      output rq_req,
      output rq_free,
      output rq_hold_new,
      output rq_pair
  );

  modport lookup(
      output srch_valid,
      output srch_addr,
      output srch_set,
      output srch_rq_valid,
      output srch_rq_id,
      input blk_hit,
      input blk_wait,
      input reg_hit,
      input reg_wait,
      input rq_hit,
      input rq_wait,
      input way_lock,
      input free_count,
      input retiring,
      input alloc_tid,
      input alloc_gen,
      output alloc_valid,
      output alloc_data,
      output park_valid,
      output park_req,
      output park_wait,
      output park_rq_valid,
      output park_rq_id,
      output done_valid,
      output done_rq_id,
      input rq_valid,
      output rq_ready,
      input rq_id,
      input rq_req,
      input rq_free,
      input rq_hold_new,
      input rq_pair
  );
endinterface
