// SECDED correction

module bzd_secded_fix
  import bzd_secded_pkg::*;
#(
    parameter int unsigned DATA_W = 27
) (
    input  logic [      bzd_secded_width(DATA_W)-1:0] code_i,
    input  logic [bzd_secded_check_width(DATA_W)-1:0] syndrome_i,
    output logic [                        DATA_W-1:0] data_o,
    output logic                                      single_o,
    output logic                                      double_o
);

  localparam int unsigned CHECK_W = bzd_secded_check_width(DATA_W);
  localparam bzd_secded_matrix_t MATRIX = bzd_secded_matrix(DATA_W);

  logic [DATA_W-1:0] flip;
  logic              error;
  logic              check_bit_error;

  // Locate a single data bit by its column
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      flip[bit_index] = (syndrome_i == MATRIX[bit_index][CHECK_W-1:0]);
    end
  end

  // A unit syndrome is a flipped check bit
  assign check_bit_error = ($countones(syndrome_i) == 1);

  assign error = |syndrome_i;
  assign data_o = code_i[DATA_W-1:0] ^ flip;
  assign single_o = |flip || check_bit_error;

  // Flag every other nonzero syndrome as uncorrectable
  assign double_o = error && !single_o;

endmodule
