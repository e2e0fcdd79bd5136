// Flop FIFO

module bzd_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] storage   [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             push;
  logic             pop;

  assign push_ready = (count != COUNT_W'(DEPTH));
  assign pop_valid = (count != '0);
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  // Select the head entry, decoding only the pointer values in use
  if (DEPTH == (1 << PTR_W)) begin : gen_full_range
    assign pop_data = storage[read_ptr];
  end else begin : gen_partial_range
    always_comb begin
      pop_data = storage[0];
      for (int unsigned entry = 1; entry < DEPTH; entry++) begin
        if (read_ptr == PTR_W'(entry)) pop_data = storage[entry];
      end
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  // Store pushed data
  always_ff @(posedge clk) begin
    if (push) storage[write_ptr] <= push_data;
  end

endmodule
