// Flush walk checker

module bzd_evict_flush_chk
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic running,
    input logic finish,
    input logic done,
    input logic [SET_W:0] cursor,
    input logic [2:0] in_flight,
    input logic flush_valid,
    input logic [SET_W-1:0] flush_set,
    input logic flush_take,
    input logic report_valid,
    input logic [SET_W-1:0] report_set,
    input logic [1:0] report_result
);

  localparam int unsigned MAX_IN_FLIGHT = PIPE_STAGES;

  logic [NUM_SETS-1:0] empty_seen_q;
  logic [SET_W:0] cursor_last;
  logic start_last;
  logic take_last;
  logic revisit_last;

  // Record every set that has reported empty in this walk
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      empty_seen_q <= '0;
    end else if (report_valid && report_result == FLUSH_EMPTY) begin
      empty_seen_q[report_set] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    cursor_last  <= cursor;
    start_last   <= start;
    take_last    <= flush_take && !start;
    revisit_last <= report_valid && report_result != FLUSH_EMPTY && {1'b0, report_set} < cursor;
  end

  // Every set is seen empty before the walk ends, and nothing is left in flight
  a_visits_every_set :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> &empty_seen_q);
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !running && in_flight == '0);

  // Steps are taken only when offered, and each reports once
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) flush_take |-> flush_valid && running);
  a_offer_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> flush_set == cursor[SET_W-1:0]);
  a_report_has_step :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> in_flight != '0);
  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(in_flight) <= MAX_IN_FLIGHT);
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid |-> report_result inside {FLUSH_EVICTED, FLUSH_EMPTY, FLUSH_RETRY});

  // The cursor steps up by one per step, or back to a set that still held a way
  a_cursor_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !start_last && !revisit_last && cursor != cursor_last |-> take_last && cursor == cursor_last + 1'b1);

endmodule

bind bzd_evict_flush bzd_evict_flush_chk u_bzd_evict_flush_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .running(running_q),
    .finish(finish),
    .done(done),
    .cursor(cursor_q),
    .in_flight(in_flight_q),
    .flush_valid(flush_valid),
    .flush_set(flush_set),
    .flush_take(flush_take),
    .report_valid(report_valid),
    .report_set(report_set),
    .report_result(report_result)
);
