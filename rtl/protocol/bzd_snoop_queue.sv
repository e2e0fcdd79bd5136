// Snoop decision queue

module bzd_snoop_queue
  import bzd_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid[SNP_SLOTS_PER_LOOKUP],
    input bzd_msg_t push_msg[SNP_SLOTS_PER_LOOKUP],
    output logic pop_valid,
    input logic pop_ready,
    output bzd_msg_t pop_msg,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  bzd_msg_t storage[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] second_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [1:0] push_count;
  logic pop;
  bzd_msg_t first_msg;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST) ? '0 : ptr + 1'b1;
  endfunction

  // Slot 1 moves up when slot 0 is empty
  assign push_count = 2'(push_valid[0]) + 2'(push_valid[1]);
  assign first_msg = push_valid[0] ? push_msg[0] : push_msg[1];
  assign second_ptr = next_ptr(write_ptr);

  assign pop_valid = (count != '0);
  assign pop = pop_valid && pop_ready;
  assign pop_msg = storage[read_ptr];

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push_count == 2'd1) write_ptr <= second_ptr;
      else if (push_count == 2'd2) write_ptr <= next_ptr(second_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      count <= count + COUNT_W'(push_count) - COUNT_W'(pop);
    end
  end

  // Store pushed descriptors
  always_ff @(posedge clk) begin
    if (push_count != 2'd0) storage[write_ptr] <= first_msg;
    if (push_count == 2'd2) storage[second_ptr] <= push_msg[1];
  end

endmodule
