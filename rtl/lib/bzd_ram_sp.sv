// Single-port RAM wrapper

module bzd_ram_sp #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                                       clk,
    input  logic                                       ce,
    input  logic                                       we,
    input  logic [(WORDS > 1 ? $clog2(WORDS) : 1)-1:0] addr,
    input  logic [                          WIDTH-1:0] wdata,
    output logic [                          WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // ASAP7 fakeram7_256x256
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;

  if (WORDS * WIDTH > FLOP_LIMIT_BITS) begin : gen_macro
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [PADDED_W-1:0] padded_wdata;
    logic [PADDED_W-1:0] row_rdata[1<<ROW_W];

    // Split the address into macro row and word
    if (ADDR_W > MACRO_ADDR_W) begin : gen_row_addr
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : gen_one_row
      assign row = '0;
      always_comb begin
        macro_addr = '0;
        macro_addr[ADDR_W-1:0] = addr;
      end
    end
    assign padded_wdata = PADDED_W'(wdata);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : gen_row
      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce && row == ROW_W'(row_index)),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read zeros past the last row
    for (genvar row_index = ROWS; row_index < (1 << ROW_W); row_index++) begin : gen_pad_row
      assign row_rdata[row_index] = '0;
    end

    // Remember which row was read last
    if (ROWS > 1) begin : gen_read_row
      logic [ROW_W-1:0] read_row;

      always_ff @(posedge clk) begin
        if (ce && !we) read_row <= row;
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : gen_single_row
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

  end else begin : gen_flops
    logic [WIDTH-1:0] storage[WORDS];

    always_ff @(posedge clk) begin
      if (ce && we) storage[addr] <= wdata;
      if (ce && !we) rdata <= storage[addr];
    end
  end

endmodule
