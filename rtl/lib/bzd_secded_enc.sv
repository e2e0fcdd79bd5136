// SECDED encoder

module bzd_secded_enc
  import bzd_secded_pkg::*;
#(
    parameter int unsigned DATA_W = 27
) (
    input  logic [                  DATA_W-1:0] data_i,
    output logic [bzd_secded_width(DATA_W)-1:0] code_o
);

  localparam int unsigned CHECK_W = bzd_secded_check_width(DATA_W);
  localparam bzd_secded_matrix_t MATRIX = bzd_secded_matrix(DATA_W);

  logic [CHECK_W-1:0] check;

  // Form each check bit over its row
  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      check = check ^ ({CHECK_W{data_i[bit_index]}} & MATRIX[bit_index][CHECK_W-1:0]);
    end
  end

  assign code_o = {check, data_i};

endmodule
