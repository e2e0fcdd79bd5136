// Directory array way

module bzd_dirarray_way
  import bzd_pkg::*;
  import bzd_dirarray_pkg::*;
(
    input  logic                          clk,
    // S1 read of one bank
    input  logic          [NUM_BANKS-1:0] rd_bank,
    input  logic          [    ROW_W-1:0] rd_row,
    // Writes from the buffers or the walk, one per bank
    input  logic          [NUM_BANKS-1:0] wr_en,
    input  logic          [    ROW_W-1:0] wr_row  [NUM_BANKS],
    input  bzd_entry_t                    wr_entry[NUM_BANKS],
    // S2 bank select, S3 codewords and syndromes
    input  logic          [   BANK_W-1:0] s2_bank,
    output bzd_way_read_t                 s3_read
);

  // Store the full way word at every size, so a reduced set count keeps the banks on macros.
  // The word above the body codeword is written as zeros and never read.
  localparam int unsigned STORED_W = BODY_LSB + BODY_CODE_W;

  logic [WAY_WORD_W-1:0] rd_word[NUM_BANKS];
  logic [STORED_W-1:0] s2_word;
  bzd_way_read_t s2_read;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic [ KEY_CODE_W-1:0] key_code;
    logic [BODY_CODE_W-1:0] body_code;
    logic [ WAY_WORD_W-1:0] wr_word;

    // Encode the key once and store it twice
    bzd_secded_enc #(
        .DATA_W(KEY_DATA_W)
    ) u_key_enc (
        .data_i(wr_entry[bank].key),
        .code_o(key_code)
    );

    bzd_secded_enc #(
        .DATA_W(BODY_DATA_W)
    ) u_body_enc (
        .data_i(wr_entry[bank].body),
        .code_o(body_code)
    );

    always_comb begin
      wr_word = '0;
      wr_word[KEY_A_LSB+:KEY_CODE_W] = key_code;
      wr_word[KEY_B_LSB+:KEY_CODE_W] = key_code;
      wr_word[BODY_LSB+:BODY_CODE_W] = body_code;
    end

    bzd_ram_sp #(
        .WORDS(ROWS_PER_BANK),
        .WIDTH(WAY_WORD_W)
    ) u_ram (
        .clk  (clk),
        .ce   (rd_bank[bank] || wr_en[bank]),
        .we   (wr_en[bank]),
        .addr (wr_en[bank] ? wr_row[bank] : rd_row),
        .wdata(wr_word),
        .rdata(rd_word[bank])
    );
  end

  // Split the word of the bank read in S1
  assign s2_word = rd_word[s2_bank][STORED_W-1:0];
  assign s2_read.key_a = s2_word[KEY_A_LSB+:KEY_CODE_W];
  assign s2_read.key_b = s2_word[KEY_B_LSB+:KEY_CODE_W];
  assign s2_read.body = s2_word[BODY_LSB+:BODY_CODE_W];

  // Form syndromes in S2 to keep S3 short
  bzd_secded_syn #(
      .DATA_W(KEY_DATA_W)
  ) u_key_a_syn (
      .code_i    (s2_read.key_a),
      .syndrome_o(s2_read.key_a_syn)
  );

  bzd_secded_syn #(
      .DATA_W(KEY_DATA_W)
  ) u_key_b_syn (
      .code_i    (s2_read.key_b),
      .syndrome_o(s2_read.key_b_syn)
  );

  bzd_secded_syn #(
      .DATA_W(BODY_DATA_W)
  ) u_body_syn (
      .code_i    (s2_read.body),
      .syndrome_o(s2_read.body_syn)
  );

  // Register codewords and syndromes for S3
  always_ff @(posedge clk) begin
    s3_read <= s2_read;
  end

endmodule
