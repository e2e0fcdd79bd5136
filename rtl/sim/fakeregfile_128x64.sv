// ASAP7 128x64 register file model

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

`ifndef SYNTHESIS
  localparam int unsigned WORDS = 128;
  localparam int unsigned BITS = 64;

  logic [BITS-1:0] memory[WORDS];

  // Flip one stored bit, for error injection from a testbench
  function automatic void inject_flip(input int unsigned address, input int unsigned bit_index);
    memory[address[6:0]][bit_index[5:0]] = ~memory[address[6:0]][bit_index[5:0]];
  endfunction

  export "DPI-C" fakeregfile_128x64_inject_flip = function inject_flip;

  // Read one stored bit, so that a testbench can locate an entry before it injects
  function automatic int unsigned peek_bit(input int unsigned address, input int unsigned bit_index);
    return int'(memory[address[6:0]][bit_index[5:0]]);
  endfunction

  export "DPI-C" fakeregfile_128x64_peek_bit = function peek_bit;

  // Start from random contents, since the design must not rely on them. A four-state run with
  // BZD_MACRO_START_X defined leaves them unknown instead, as after power-up.
`ifndef BZD_MACRO_START_X
  initial begin
    for (int word = 0; word < WORDS; word++) begin
      memory[word] = {$urandom(), $urandom()};
    end
    rdata_out = {$urandom(), $urandom()};
  end
`endif

  // A read of the word being written returns its old contents
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
  end

  // A set mask bit writes that data bit
  always @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
`endif

endmodule
