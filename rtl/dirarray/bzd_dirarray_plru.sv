// Pseudo-LRU state

module bzd_dirarray_plru
  import bzd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_valid,
    input  logic [ SET_W-1:0] rd_set,
    input  logic              wr_valid,
    input  logic [ SET_W-1:0] wr_set,
    input  logic [PLRU_W-1:0] wr_bits,
    input  logic              clear,
    input  logic [ ROW_W-1:0] clear_row,
    output logic [PLRU_W-1:0] s3_bits
);

  // Four sets per 64-bit word in two register files, each one macro at full size
  localparam int unsigned RF_COUNT = 2;
  localparam int unsigned RF_WIDTH = 64;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned RF_WORDS = NUM_SETS / (RF_COUNT * LANES);
  localparam int unsigned RF_ADDR_W = $clog2(RF_WORDS);
  localparam int unsigned RF_SEL_BIT = LANE_W + RF_ADDR_W;

  if (RF_COUNT * RF_WORDS * LANES != NUM_SETS || LANES * PLRU_W > RF_WIDTH) begin : gen_size_check
    $error("pseudo-LRU packing does not cover the sets");
  end

  logic [  LANE_W-1:0] wr_lane;
  logic [RF_WIDTH-1:0] lane_data;
  logic [RF_WIDTH-1:0] lane_mask;
  logic [RF_WIDTH-1:0] rf_rdata  [RF_COUNT];
  logic                s2_rf;
  logic [  LANE_W-1:0] s2_lane;
  logic [RF_WIDTH-1:0] s2_word;

  // Place the written set in its lane
  assign wr_lane   = wr_set[LANE_W-1:0];
  assign lane_data = RF_WIDTH'(wr_bits) << (wr_lane * PLRU_W);
  assign lane_mask = RF_WIDTH'({PLRU_W{1'b1}}) << (wr_lane * PLRU_W);

  for (genvar rf = 0; rf < RF_COUNT; rf++) begin : gen_rf
    logic                 rd_en;
    logic                 wr_en;
    logic [RF_ADDR_W-1:0] wr_addr;
    logic [ RF_WIDTH-1:0] wr_data;
    logic [ RF_WIDTH-1:0] wr_mask;

    assign rd_en = rd_valid && (rd_set[RF_SEL_BIT] == 1'(rf));

    // Clear each word once during the walk, else write one lane
    always_comb begin
      if (clear) begin
        wr_en   = (clear_row < ROW_W'(RF_WORDS));
        wr_addr = clear_row[RF_ADDR_W-1:0];
        wr_data = '0;
        wr_mask = '1;
      end else begin
        wr_en   = wr_valid && (wr_set[RF_SEL_BIT] == 1'(rf));
        wr_addr = wr_set[LANE_W+:RF_ADDR_W];
        wr_data = lane_data;
        wr_mask = lane_mask;
      end
    end

    bzd_ram_1r1w #(
        .WORDS(RF_WORDS),
        .WIDTH(RF_WIDTH)
    ) u_rf (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_set[LANE_W+:RF_ADDR_W]),
        .rd_data(rf_rdata[rf]),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask(wr_mask)
    );
  end

  // Carry the word and lane choice to S2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_rf   <= 1'b0;
      s2_lane <= '0;
    end else if (rd_valid) begin
      s2_rf   <= rd_set[RF_SEL_BIT];
      s2_lane <= rd_set[LANE_W-1:0];
    end
  end

  // Register the set's bits for S3
  assign s2_word = rf_rdata[s2_rf];

  always_ff @(posedge clk) begin
    s3_bits <= PLRU_W'(s2_word >> (s2_lane * PLRU_W));
  end

endmodule
