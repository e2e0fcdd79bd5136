// Way correction

module bzd_dirarray_ecc
  import bzd_pkg::*;
  import bzd_dirarray_pkg::*;
(
    input  bzd_way_read_t       read,
    output bzd_entry_t          entry,
    output logic          [1:0] ecc
);

  logic [KEY_DATA_W-1:0] key_a;
  logic [KEY_DATA_W-1:0] key_b;
  logic [BODY_DATA_W-1:0] body;
  logic key_a_single;
  logic key_a_double;
  logic key_b_single;
  logic key_b_double;
  logic body_single;
  logic body_double;
  logic any_error;

  // Correct both key copies and the body
  bzd_secded_fix #(
      .DATA_W(KEY_DATA_W)
  ) u_key_a_fix (
      .code_i    (read.key_a),
      .syndrome_i(read.key_a_syn),
      .data_o    (key_a),
      .single_o  (key_a_single),
      .double_o  (key_a_double)
  );

  bzd_secded_fix #(
      .DATA_W(KEY_DATA_W)
  ) u_key_b_fix (
      .code_i    (read.key_b),
      .syndrome_i(read.key_b_syn),
      .data_o    (key_b),
      .single_o  (key_b_single),
      .double_o  (key_b_double)
  );

  bzd_secded_fix #(
      .DATA_W(BODY_DATA_W)
  ) u_body_fix (
      .code_i    (read.body),
      .syndrome_i(read.body_syn),
      .data_o    (body),
      .single_o  (body_single),
      .double_o  (body_double)
  );

  // Take copy A unless it is lost
  assign entry.key = key_a_double ? key_b : key_a;
  assign entry.body = body;

  assign any_error = key_a_single || key_a_double || key_b_single || key_b_double ||
      body_single || body_double;

  // Classify the way. A lost body of an invalid entry carries nothing, so it
  // counts as corrected and the write-back clears it.
  always_comb begin
    if (key_a_double && key_b_double) ecc = ECC_UE_KEY;
    else if (body_double && entry.key.valid) ecc = ECC_UE_BODY;
    else if (any_error) ecc = ECC_CORR;
    else ecc = ECC_OK;
  end

endmodule
