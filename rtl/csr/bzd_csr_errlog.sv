// Error log and interrupt status

module bzd_csr_errlog
  import bzd_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 7,
    parameter int unsigned IRQ_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Log records, lower index first when several arrive together
    input logic log_valid[NUM_SOURCES],
    input bzd_elog_t log_record[NUM_SOURCES],

    // Register writes
    input logic clear,
    input logic [IRQ_W-1:0] irq_clear,
    input logic [IRQ_W-1:0] irq_enable,

    output logic err_valid,
    output logic err_overflow,
    output bzd_elog_t err_first,
    output logic [CNT_W-1:0] err_count,
    output logic [IRQ_W-1:0] irq_status,
    output logic irq
);

  // Interrupt classes
  localparam int unsigned IRQ_REJECTED = 0;
  localparam int unsigned IRQ_STALE = 1;
  localparam int unsigned IRQ_CORRECTED = 2;
  localparam int unsigned IRQ_UNCORRECTABLE = 3;
  localparam int unsigned IRQ_REFUSED = 4;

  localparam int unsigned ARRIVAL_W = $clog2(NUM_SOURCES + 1);

  logic valid_q[NUM_SOURCES];
  bzd_elog_t record_q[NUM_SOURCES];
  logic any;
  logic [ARRIVAL_W-1:0] arrivals;
  bzd_elog_t first;
  logic [IRQ_W-1:0] classes;
  logic kept_valid;
  logic irq_q;
  logic [CNT_W-1:0] kept_count;
  logic [CNT_W:0] count_sum;

  function automatic logic [IRQ_W-1:0] class_of(input logic [3:0] etype);
    logic [IRQ_W-1:0] bits;
    bits = '0;
    case (bzd_elog_e'(etype))
      ELOG_RESERVED, ELOG_CLASS, ELOG_HOME, ELOG_MALFORMED, ELOG_RANGE, ELOG_ACK:
      bits[IRQ_REJECTED] = 1'b1;
      ELOG_STALE_PUT, ELOG_STALE_UPG, ELOG_STALE_OWNER: bits[IRQ_STALE] = 1'b1;
      ELOG_CORRECTED: bits[IRQ_CORRECTED] = 1'b1;
      ELOG_UE_BODY, ELOG_UE_KEY: bits[IRQ_UNCORRECTABLE] = 1'b1;
      ELOG_REFUSED: bits[IRQ_REFUSED] = 1'b1;
      default: bits = '0;
    endcase
    return bits;
  endfunction

  // Register the records as they arrive from the units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) valid_q[s] <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) valid_q[s] <= log_valid[s];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      if (log_valid[s]) record_q[s] <= log_record[s];
    end
  end

  // Pick the first record by fixed priority and count them all
  always_comb begin
    any = 1'b0;
    arrivals = '0;
    first = '0;
    classes = '0;
    for (int unsigned s = NUM_SOURCES; s > 0; s--) begin
      if (valid_q[s-1]) begin
        any = 1'b1;
        arrivals = arrivals + 1'b1;
        first = record_q[s-1];
        classes = classes | class_of(record_q[s-1].etype);
      end
    end
  end

  // Clear first, then log this cycle's records
  assign kept_valid = err_valid && !clear;
  assign kept_count = clear ? '0 : err_count;
  assign count_sum  = {1'b0, kept_count} + (CNT_W + 1)'(arrivals);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_overflow <= 1'b0;
      err_first <= '0;
      err_count <= '0;
    end else begin
      if (clear) begin
        err_valid <= 1'b0;
        err_overflow <= 1'b0;
        err_first <= '0;
        err_count <= '0;
      end
      if (any) begin
        err_valid <= 1'b1;
        if (!kept_valid) err_first <= first;
        if (kept_valid || arrivals > ARRIVAL_W'(1'b1)) err_overflow <= 1'b1;
        err_count <= count_sum[CNT_W] ? '1 : count_sum[CNT_W-1:0];
      end
    end
  end

  // Set class bits on logging, clear them by write-one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | classes;
      irq_q <= |(irq_status & irq_enable);
    end
  end

  // Hold the interrupt low through reset, including its first cycle before the register clears
  assign irq = irq_q && rst_n;

endmodule
