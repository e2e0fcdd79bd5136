// Flush walk

module bzd_evict_flush
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic start,
    output logic done,

    // Steps offered to the issue stage
    output logic flush_valid,
    output logic [SET_W-1:0] flush_set,
    input logic flush_take,

    // Outcome of each step, one cycle after S4
    input logic report_valid,
    input logic [SET_W-1:0] report_set,
    input logic [1:0] report_result
);

  localparam int unsigned CURSOR_W = SET_W + 1;
  localparam int unsigned STEPS_W = 3;

  logic running_q;
  logic done_q;
  logic [CURSOR_W-1:0] cursor_q;
  logic [STEPS_W-1:0] in_flight_q;
  logic passed;
  logic revisit;
  logic finish;

  // Offer the set under the cursor until the cursor passes the last set
  assign passed = cursor_q[SET_W];
  assign flush_valid = running_q && !passed;
  assign flush_set = cursor_q[SET_W-1:0];

  // A set that still held a valid way is walked again from that set on. Sets are issued
  // one per cycle without waiting, so steps already in flight behind it only repeat work.
  assign revisit = report_valid && report_result != FLUSH_EMPTY && CURSOR_W'(report_set) < cursor_q;

  assign finish = running_q && passed && in_flight_q == '0;

  // Move the cursor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor_q <= '0;
    end else if (start) begin
      cursor_q <= '0;
    end else if (revisit) begin
      cursor_q <= CURSOR_W'(report_set);
    end else if (flush_take) begin
      cursor_q <= cursor_q + 1'b1;
    end
  end

  // Count steps between issue and report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + STEPS_W'(flush_take) - STEPS_W'(report_valid);
    end
  end

  // Run from the start until every set has reported empty
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      done_q <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
      done_q <= 1'b0;
    end else if (finish) begin
      running_q <= 1'b0;
      done_q <= 1'b1;
    end
  end

  assign done = done_q;

endmodule
