// Two-port RAM wrapper

module bzd_ram_1r1w #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned WIDTH = 16
) (
    input  logic                                       clk,
    input  logic                                       rd_en,
    input  logic [(WORDS > 1 ? $clog2(WORDS) : 1)-1:0] rd_addr,
    output logic [                          WIDTH-1:0] rd_data,
    input  logic                                       wr_en,
    input  logic [(WORDS > 1 ? $clog2(WORDS) : 1)-1:0] wr_addr,
    input  logic [                          WIDTH-1:0] wr_data,
    input  logic [                          WIDTH-1:0] wr_mask
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // ASAP7 fakeregfile_128x64
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

  if (WORDS * WIDTH > FLOP_LIMIT_BITS) begin : gen_macro
    // Narrow words share a macro word, and the write mask keeps their neighbours
    localparam int unsigned LANES =
        (WIDTH * 8 <= MACRO_WIDTH) ? 8 :
        (WIDTH * 4 <= MACRO_WIDTH) ? 4 :
        (WIDTH * 2 <= MACRO_WIDTH) ? 2 : 1;
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
    localparam int unsigned LINES = (WORDS + LANES - 1) / LANES;
    localparam int unsigned ROWS = (LINES + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLUMNS = (WIDTH * LANES + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned LINE_ADDR_W = (LINES > 1) ? $clog2(LINES) : 1;

    logic [LANE_W-1:0] rd_lane;
    logic [LANE_W-1:0] wr_lane;
    logic [LANE_W-1:0] read_lane;
    logic [LINE_ADDR_W-1:0] rd_line;
    logic [LINE_ADDR_W-1:0] wr_line;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] read_row;
    logic [PADDED_W-1:0] line_wdata;
    logic [PADDED_W-1:0] line_wmask;
    logic [PADDED_W-1:0] line_rdata[1<<ROW_W];
    logic [PADDED_W-1:0] read_line;

    // Split addresses into line and lane
    if (LANES > 1) begin : gen_lanes
      assign rd_lane = rd_addr[LANE_W-1:0];
      assign wr_lane = wr_addr[LANE_W-1:0];
      assign rd_line = LINE_ADDR_W'(rd_addr >> LANE_W);
      assign wr_line = LINE_ADDR_W'(wr_addr >> LANE_W);
    end else begin : gen_one_lane
      assign rd_lane = '0;
      assign wr_lane = '0;
      assign rd_line = rd_addr;
      assign wr_line = wr_addr;
    end

    // Split lines into macro row and word
    if (LINE_ADDR_W > MACRO_ADDR_W) begin : gen_row_addr
      assign rd_row  = rd_line[LINE_ADDR_W-1:MACRO_ADDR_W];
      assign wr_row  = wr_line[LINE_ADDR_W-1:MACRO_ADDR_W];
      assign rd_word = rd_line[MACRO_ADDR_W-1:0];
      assign wr_word = wr_line[MACRO_ADDR_W-1:0];
    end else begin : gen_one_row
      assign rd_row = '0;
      assign wr_row = '0;
      always_comb begin
        rd_word = '0;
        wr_word = '0;
        rd_word[LINE_ADDR_W-1:0] = rd_line;
        wr_word[LINE_ADDR_W-1:0] = wr_line;
      end
    end

    // Place the write word in its lane
    assign line_wdata = PADDED_W'({LANES{wr_data}});
    assign line_wmask = PADDED_W'(wr_mask) << (wr_lane * WIDTH);

    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && rd_row == ROW_W'(row)),
            .raddr_in (rd_word),
            .rdata_out(line_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && wr_row == ROW_W'(row)),
            .waddr_in (wr_word),
            .wdata_in (line_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (line_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read zeros past the last row
    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : gen_pad_row
      assign line_rdata[row] = '0;
    end

    // Remember where the last read landed
    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row  <= rd_row;
        read_lane <= rd_lane;
      end
    end

    assign read_line = line_rdata[read_row];
    assign rd_data   = WIDTH'(read_line >> (read_lane * WIDTH));

  end else begin : gen_flops
    logic [WIDTH-1:0] storage[WORDS];

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= storage[rd_addr];
      if (wr_en) storage[wr_addr] <= (storage[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

endmodule
