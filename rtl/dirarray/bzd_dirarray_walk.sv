// Array reset walk

module bzd_dirarray_walk
  import bzd_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    output logic             active,
    output logic [ROW_W-1:0] row
);

  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS_PER_BANK - 1);

  // Step through every row once after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b1;
      row    <= '0;
    end else if (active) begin
      row <= row + 1'b1;
      if (row == LAST_ROW) active <= 1'b0;
    end
  end

endmodule
