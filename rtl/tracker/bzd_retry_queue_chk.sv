// Retry queue checker

module bzd_retry_queue_chk
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries
    input bzd_rq_state_e                   state     [RETRY_DEPTH],
    input logic          [RETRY_DEPTH-1:0] older     [RETRY_DEPTH],
    input logic          [RETRY_DEPTH-1:0] used,
    input logic          [RETRY_DEPTH-1:0] ready,
    input bzd_wait_t                       entry_wait[RETRY_DEPTH],
    input logic          [   RQ_CNT_W-1:0] rq_free,

    // Handshakes
    input logic            park_valid,
    input logic            park_rq_valid,
    input logic [RQ_W-1:0] park_rq_id,
    input logic            done_valid,
    input logic [RQ_W-1:0] done_rq_id,
    input logic            rq_valid,
    input logic [RQ_W-1:0] rq_id,
    input logic            rq_pair,

    // Wake-up sources
    input logic [NUM_TRACKERS-1:0] active,
    input logic [       GEN_W-1:0] gen       [NUM_TRACKERS],
    input logic [       SET_W-1:0] trk_set   [NUM_TRACKERS],
    input logic [   TRK_CNT_W-1:0] free_count,
    input logic                    ret_valid,
    input logic [       TRK_W-1:0] ret_tid,
    input logic [       GEN_W-1:0] ret_gen,
    input logic [       SET_W-1:0] ret_set
);

  logic order_broken;
  logic source_missing;

  // Check that ages form a strict order: antisymmetric, total and with distinct ranks
  always_comb begin
    order_broken = 1'b0;
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      if (used[i] && older[i][i]) order_broken = 1'b1;
      for (int j = i + 1; j < RETRY_DEPTH; j++) begin
        if (used[i] && used[j]) begin
          if (older[i][j] == older[j][i]) order_broken = 1'b1;
          if ($countones(older[i] & used) == $countones(older[j] & used)) order_broken = 1'b1;
        end
      end
    end
  end

  // Check that every waiting entry can still be woken
  always_comb begin
    source_missing = 1'b0;
    for (int e = 0; e < RETRY_DEPTH; e++) begin
      if (state[e] == RQ_WAIT) begin
        case (entry_wait[e].kind)
          WAIT_TRACKER: begin
            if (!(active[entry_wait[e].tid] && gen[entry_wait[e].tid] == entry_wait[e].gen) &&
                !(ret_valid && ret_tid == entry_wait[e].tid && ret_gen == entry_wait[e].gen)) begin
              source_missing = 1'b1;
            end
          end
          WAIT_SET: begin
            logic set_live;
            set_live = ret_valid && ret_set == entry_wait[e].set;
            for (int i = 0; i < NUM_TRACKERS; i++) begin
              if (active[i] && trk_set[i] == entry_wait[e].set) set_live = 1'b1;
            end
            if (!set_live) source_missing = 1'b1;
          end
          WAIT_FREE: begin
            if (free_count == TRK_CNT_W'(NUM_TRACKERS) && !ret_valid) source_missing = 1'b1;
          end
          default: source_missing = 1'b1;
        endcase
      end
    end
  end

  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) RQ_CNT_W'($countones(
      used
  )) + rq_free == RQ_CNT_W'(RETRY_DEPTH));
  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_broken);
  a_wake_source :
  assert property (@(posedge clk) disable iff (!rst_n) !source_missing);

  // Parks, completions and issue
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && !park_rq_valid |-> rq_free != '0);
  a_repark_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && park_rq_valid |-> state[park_rq_id] == RQ_FLIGHT);
  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> state[done_rq_id] == RQ_FLIGHT);
  a_park_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && park_rq_valid && done_valid |-> park_rq_id != done_rq_id);
  a_issue_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_valid |-> ready[rq_id] && (ready & older[rq_id]) == '0);
  a_issue_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_pair == (rq_valid && entry_wait[rq_id].kind == WAIT_FREE));

endmodule

bind bzd_retry_queue bzd_retry_queue_chk u_bzd_retry_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state),
    .older        (older),
    .used         (used),
    .ready        (ready),
    .entry_wait   (entry_wait),
    .rq_free      (rq_free),
    .park_valid   (park_valid),
    .park_rq_valid(park_rq_valid),
    .park_rq_id   (park_rq_id),
    .done_valid   (done_valid),
    .done_rq_id   (done_rq_id),
    .rq_valid     (rq_valid),
    .rq_id        (rq_id),
    .rq_pair      (rq_pair),
    .active       (active),
    .gen          (gen),
    .trk_set      (trk_set),
    .free_count   (free_count),
    .ret_valid    (ret_valid),
    .ret_tid      (ret_tid),
    .ret_gen      (ret_gen),
    .ret_set      (ret_set)
);
