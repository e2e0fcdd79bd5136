// Event counters

module bzd_csr_count
  import bzd_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 6
) (
    input logic clk,
    input logic rst_n,
    input bzd_events_t events[NUM_SOURCES],
    input logic refused,
    input logic [NUM_COUNTERS-1:0] clear,
    output logic [CNT_W-1:0] count[NUM_COUNTERS]
);

  // Counter index, in register order
  localparam int unsigned CNT_LOOKUP = 0;
  localparam int unsigned CNT_REGION = 1;
  localparam int unsigned CNT_DEMOTE = 2;
  localparam int unsigned CNT_MERGE = 3;
  localparam int unsigned CNT_DIRINV = 4;
  localparam int unsigned CNT_REJECT = 5;
  localparam int unsigned CNT_STALE = 6;
  localparam int unsigned CNT_CORR = 7;
  localparam int unsigned CNT_UNCORR = 8;
  localparam int unsigned CNT_REFUSED = 9;

  localparam int unsigned FIELD_MAX = 3;
  localparam int unsigned SUM_W = $clog2(NUM_SOURCES * FIELD_MAX + 1);

  logic [SUM_W-1:0] sum  [NUM_COUNTERS];
  logic [SUM_W-1:0] sum_q[NUM_COUNTERS];

  // Add the per-cycle counts of every source
  always_comb begin
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) sum[i] = '0;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      sum[CNT_LOOKUP] += SUM_W'(events[s].lookup);
      sum[CNT_REGION] += SUM_W'(events[s].region_hit);
      sum[CNT_DEMOTE] += SUM_W'(events[s].demotion);
      sum[CNT_MERGE] += SUM_W'(events[s].merge);
      sum[CNT_DIRINV] += SUM_W'(events[s].dir_inv);
      sum[CNT_REJECT] += SUM_W'(events[s].rejected);
      sum[CNT_STALE] += SUM_W'(events[s].stale);
      sum[CNT_CORR] += SUM_W'(events[s].corrected);
      sum[CNT_UNCORR] += SUM_W'(events[s].uncorrectable);
    end
    sum[CNT_REFUSED] = SUM_W'(refused);
  end

  // Register the sums, then accumulate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
        sum_q[i] <= '0;
        count[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
        sum_q[i] <= sum[i];
        count[i] <= (clear[i] ? '0 : count[i]) + CNT_W'(sum_q[i]);
      end
    end
  end

endmodule
