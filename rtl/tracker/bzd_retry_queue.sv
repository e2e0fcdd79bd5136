// Age-ordered retry queue

module bzd_retry_queue
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [RLOG_W-1:0] rlog,

    // S5 park and completion
    input logic                 park_valid,
    input bzd_req_t             park_req,
    input bzd_wait_t            park_wait,
    input logic                 park_rq_valid,
    input logic      [RQ_W-1:0] park_rq_id,
    input logic                 done_valid,
    input logic      [RQ_W-1:0] done_rq_id,

    // S1 issue
    output logic                    rq_valid,
    input  logic                    rq_ready,
    output logic     [    RQ_W-1:0] rq_id,
    output bzd_req_t                rq_req,
    output logic     [RQ_CNT_W-1:0] rq_free,
    output logic                    rq_hold_new,
    output logic                    rq_pair,
    output logic                    rq_empty,

    // Tracker state for the park recheck
    input logic [NUM_TRACKERS-1:0] active,
    input logic [       GEN_W-1:0] gen       [NUM_TRACKERS],
    input logic [       SET_W-1:0] trk_set   [NUM_TRACKERS],
    input logic [   TRK_CNT_W-1:0] free_count,

    // Allocation at S5, which a park of the same cycle can name
    input logic                     alloc_valid[2],
    input logic [        TRK_W-1:0] alloc_tid  [2],
    input logic [        GEN_W-1:0] alloc_gen  [2],

    // Retirement broadcast
    input logic             ret_valid,
    input logic [TRK_W-1:0] ret_tid,
    input logic [GEN_W-1:0] ret_gen,
    input logic [SET_W-1:0] ret_set,

    // S2 search
    input  logic                    key_valid,
    input  logic      [BADDR_W-1:0] key_addr,
    input  logic                    key_rq_valid,
    input  logic      [   RQ_W-1:0] key_rq_id,
    output logic                    match_hit,
    output bzd_wait_t               match_wait
);

  localparam bzd_wait_t NO_WAIT = '{kind: WAIT_NONE, tid: '0, gen: '0, set: '0};

  bzd_rq_state_e                     state           [RETRY_DEPTH];
  logic          [  RETRY_DEPTH-1:0] older           [RETRY_DEPTH];
  logic          [  RETRY_DEPTH-1:0] used;
  logic          [  RETRY_DEPTH-1:0] waiting;
  logic          [  RETRY_DEPTH-1:0] ready;
  bzd_req_t                          entry_req       [RETRY_DEPTH];
  bzd_wait_t                         entry_wait      [RETRY_DEPTH];
  logic          [  RETRY_DEPTH-1:0] free_entries;
  logic          [  RETRY_DEPTH-1:0] free_first;
  logic          [  RETRY_DEPTH-1:0] park_new_onehot;
  logic          [  RETRY_DEPTH-1:0] park_target;
  logic          [  RETRY_DEPTH-1:0] oldest_ready;
  logic          [  RETRY_DEPTH-1:0] issue_onehot;
  logic          [  RETRY_DEPTH-1:0] done_onehot;
  logic          [  RETRY_DEPTH-1:0] wait_free;
  logic          [  RETRY_DEPTH-1:0] free_kind;
  logic          [  RETRY_DEPTH-1:0] wake;
  logic          [  RETRY_DEPTH-1:0] older_than_key;
  logic          [  RETRY_DEPTH-1:0] key_match;
  logic          [  RETRY_DEPTH-1:0] youngest_match;
  logic                              park_new;
  logic                              tracker_live;
  logic                              set_busy;
  logic                              park_ready;
  logic          [BLOCK_INDEX_W-1:0] key_care;

  // Classify entries
  for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_class
    assign used[e] = (state[e] != RQ_FREE);
    assign waiting[e] = (state[e] == RQ_WAIT);
    assign ready[e] = (state[e] == RQ_READY);
    assign free_kind[e] = (entry_wait[e].kind == WAIT_FREE);
    assign wait_free[e] = waiting[e] && free_kind[e];
  end

  // Choose the entry a park writes
  assign park_new = park_valid && !park_rq_valid;
  assign free_entries = ~used;
  assign free_first = free_entries & (~free_entries + 1'b1);
  assign park_new_onehot = park_new ? free_first : '0;
  assign park_target = (park_valid && park_rq_valid) ? (RETRY_DEPTH'(1) << park_rq_id) :
      park_new_onehot;
  assign done_onehot = done_valid ? (RETRY_DEPTH'(1) << done_rq_id) : '0;

  // Recheck the wait condition against live tracker state. A request parked behind the
  // recovery that its own lookup starts names a tracker that becomes active only next cycle.
  assign tracker_live = (active[park_wait.tid] && (gen[park_wait.tid] == park_wait.gen)) ||
      (alloc_valid[0] && (alloc_tid[0] == park_wait.tid) && (alloc_gen[0] == park_wait.gen)) ||
      (alloc_valid[1] && (alloc_tid[1] == park_wait.tid) && (alloc_gen[1] == park_wait.gen));

  always_comb begin
    set_busy = 1'b0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (active[i] && (trk_set[i] == park_wait.set)) set_busy = 1'b1;
    end
  end

  always_comb begin
    case (park_wait.kind)
      WAIT_TRACKER: park_ready = !tracker_live;
      WAIT_SET: park_ready = !set_busy;
      WAIT_FREE: park_ready = (free_count >= TRK_CNT_W'(2));
      default: park_ready = 1'b1;
    endcase
  end

  // Wake entries on the retirement broadcast
  for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_wake
    always_comb begin
      case (entry_wait[e].kind)
        WAIT_TRACKER: wake[e] = (ret_tid == entry_wait[e].tid) && (ret_gen == entry_wait[e].gen);
        WAIT_SET: wake[e] = (ret_set == entry_wait[e].set);
        default: wake[e] = 1'b1;
      endcase
      wake[e] = wake[e] && ret_valid;
    end
  end

  // Issue the oldest ready entry
  for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_oldest
    assign oldest_ready[e] = ready[e] && ((ready & older[e]) == '0);
  end

  assign rq_valid = (ready != '0);
  assign rq_id = bzd_rq_index(oldest_ready);
  assign issue_onehot = (rq_valid && rq_ready) ? oldest_ready : '0;

  // An entry that waited for free trackers issues with credits for its own tracker and the
  // eviction's
  assign rq_pair = (oldest_ready & free_kind) != '0;

  always_comb begin
    rq_req = '0;
    for (int e = 0; e < RETRY_DEPTH; e++) begin
      if (oldest_ready[e]) rq_req = rq_req | entry_req[e];
    end
  end

  // Move entries between states
  for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[e] <= RQ_FREE;
      end else if (park_target[e]) begin
        state[e] <= park_ready ? RQ_READY : RQ_WAIT;
      end else begin
        case (state[e])
          RQ_WAIT:   if (wake[e]) state[e] <= RQ_READY;
          RQ_READY:  if (issue_onehot[e]) state[e] <= RQ_FLIGHT;
          RQ_FLIGHT: if (done_onehot[e]) state[e] <= RQ_FREE;
          default:   ;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (park_target[e]) begin
        entry_req[e]  <= park_req;
        entry_wait[e] <= park_wait;
      end
    end

    // A new entry is younger than every used one, so clear its column in every row
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older[e] <= '0;
      end else if (park_new_onehot[e]) begin
        older[e] <= used;
      end else begin
        older[e] <= older[e] & ~park_new_onehot;
      end
    end
  end

  // Count free entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_free <= RQ_CNT_W'(RETRY_DEPTH);
    end else begin
      rq_free <= rq_free - RQ_CNT_W'(park_new) + RQ_CNT_W'(done_valid);
    end
  end

  assign rq_hold_new = (wait_free != '0);
  assign rq_empty = (rq_free == RQ_CNT_W'(RETRY_DEPTH));

  // Find older entries on the key's region
  assign key_care = bzd_region_care(rlog);
  assign older_than_key = key_rq_valid ? (older[key_rq_id] & used) : used;

  for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_search
    assign key_match[e] = key_valid && older_than_key[e] && bzd_region_hit(
        entry_req[e].addr, key_addr, key_care
    );
  end

  // Keep the youngest match
  for (genvar e = 0; e < RETRY_DEPTH; e++) begin : gen_youngest
    logic [RETRY_DEPTH-1:0] younger;
    for (genvar k = 0; k < RETRY_DEPTH; k++) begin : gen_column
      assign younger[k] = older[k][e];
    end
    assign youngest_match[e] = key_match[e] && ((key_match & younger) == '0);
  end

  assign match_hit = (key_match != '0);

  // Report a ready or in-flight entry as WAIT_NONE
  always_comb begin
    match_wait = '0;
    for (int e = 0; e < RETRY_DEPTH; e++) begin
      if (youngest_match[e]) begin
        match_wait = match_wait | (waiting[e] ? entry_wait[e] : NO_WAIT);
      end
    end
  end

endmodule
