// SECDED syndrome

module bzd_secded_syn
  import bzd_secded_pkg::*;
#(
    parameter int unsigned DATA_W = 27
) (
    input  logic [      bzd_secded_width(DATA_W)-1:0] code_i,
    output logic [bzd_secded_check_width(DATA_W)-1:0] syndrome_o
);

  localparam int unsigned CHECK_W = bzd_secded_check_width(DATA_W);
  localparam bzd_secded_matrix_t MATRIX = bzd_secded_matrix(DATA_W);

  // Recompute the check bits and compare with the stored ones
  always_comb begin
    syndrome_o = code_i[DATA_W+:CHECK_W];
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      syndrome_o = syndrome_o ^ ({CHECK_W{code_i[bit_index]}} & MATRIX[bit_index][CHECK_W-1:0]);
    end
  end

endmodule
