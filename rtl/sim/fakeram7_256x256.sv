// ASAP7 256x256 SRAM model

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

`ifndef SYNTHESIS
  localparam int unsigned WORDS = 256;
  localparam int unsigned BITS = 256;

  logic [BITS-1:0] memory[WORDS];

  // Flip one stored bit, for error injection from a testbench
  function automatic void inject_flip(input int unsigned address, input int unsigned bit_index);
    memory[address[7:0]][bit_index[7:0]] = ~memory[address[7:0]][bit_index[7:0]];
  endfunction

  export "DPI-C" fakeram7_256x256_inject_flip = function inject_flip;

  // Read one stored bit, so that a testbench can locate an entry before it injects
  function automatic int unsigned peek_bit(input int unsigned address, input int unsigned bit_index);
    return int'(memory[address[7:0]][bit_index[7:0]]);
  endfunction

  export "DPI-C" fakeram7_256x256_peek_bit = function peek_bit;

  // Start from random contents, since the design must not rely on them. A four-state run with
  // BZD_MACRO_START_X defined leaves them unknown instead, as after power-up.
`ifndef BZD_MACRO_START_X
  initial begin
    for (int word = 0; word < WORDS; word++) begin
      for (int chunk = 0; chunk < BITS / 32; chunk++) begin
        memory[word][chunk*32+:32] = $urandom();
      end
    end
    for (int chunk = 0; chunk < BITS / 32; chunk++) begin
      rd_out[chunk*32+:32] = $urandom();
    end
  end
`endif

  // The output holds its value through writes and idle cycles
  always @(posedge clk) begin
    if (ce_in && we_in) memory[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= memory[addr_in];
  end
`endif

endmodule
