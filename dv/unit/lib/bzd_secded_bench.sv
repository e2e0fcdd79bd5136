// SECDED bench for one data width

module bzd_secded_bench #(
    parameter int unsigned DATA_W = 27,
    parameter int unsigned CODE_W = 34,
    parameter int unsigned RANDOM_WORDS = 200
) (
    output logic done,
    output int   errors
);

  localparam int unsigned CHECK_W = CODE_W - DATA_W;

  logic [ DATA_W-1:0] data;
  logic [ CODE_W-1:0] code;
  logic [ CODE_W-1:0] received;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] corrected;
  logic               single;
  logic               double;
  logic [CHECK_W-1:0] columns   [DATA_W];

  bzd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  bzd_secded_syn #(
      .DATA_W(DATA_W)
  ) u_syn (
      .code_i    (received),
      .syndrome_o(syndrome)
  );

  bzd_secded_fix #(
      .DATA_W(DATA_W)
  ) u_fix (
      .code_i    (received),
      .syndrome_i(syndrome),
      .data_o    (corrected),
      .single_o  (single),
      .double_o  (double)
  );

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("secded %0d: %s", DATA_W, what);
    end
  endtask

  // Build the columns as doc/ecc.rst lists them: odd weights from 3 up, ascending values
  function automatic void build_columns();
    int column = 0;
    for (int weight = 3; weight <= int'(CHECK_W); weight += 2) begin
      for (int value = 0; value < (1 << CHECK_W); value++) begin
        if ($countones(value) == weight && column < int'(DATA_W)) begin
          columns[column] = CHECK_W'(value);
          column++;
        end
      end
    end
    if (column != int'(DATA_W)) begin
      errors++;
      $error("secded %0d: only %0d columns", DATA_W, column);
    end
  endfunction

  function automatic logic [CODE_W-1:0] expected_code(input logic [DATA_W-1:0] word);
    logic [CHECK_W-1:0] check_bits = '0;
    for (int bit_index = 0; bit_index < int'(DATA_W); bit_index++) begin
      if (word[bit_index]) check_bits ^= columns[bit_index];
    end
    return {check_bits, word};
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] word = '0;
    for (int chunk = 0; chunk < int'(DATA_W); chunk += 32)
    word = (word << 32) | DATA_W'($urandom());
    return word;
  endfunction

  // Apply a word with the given flips and let the logic settle
  task automatic apply(input logic [DATA_W-1:0] word, input logic [CODE_W-1:0] flips);
    data = word;
    #1;
    received = code ^ flips;
    #1;
  endtask

  initial begin
    automatic logic [DATA_W-1:0] word;
    automatic int clean_words = 0;
    automatic int single_flips = 0;
    automatic int double_flips = 0;

    done   = 1'b0;
    errors = 0;
    build_columns();
    check(CODE_W == DATA_W + $clog2(DATA_W + $clog2(DATA_W) + 1) + 1, "code width formula");
    check($bits(u_enc.code_o) == CODE_W, "encoder code width");
    check($bits(u_syn.syndrome_o) == CHECK_W, "syndrome width");

    // Check encoding and clean reads
    for (int trial = 0; trial < int'(RANDOM_WORDS); trial++) begin
      word = (trial == 0) ? '0 : (trial == 1) ? '1 : random_data();
      apply(word, '0);
      check(code == expected_code(word), $sformatf("code %h, expected %h", code, expected_code(word)
            ));
      check(syndrome == '0 && !single && !double && corrected == word, "clean word flagged");
      clean_words++;
    end

    // Correct every single flip
    for (int position = 0; position < int'(CODE_W); position++) begin
      for (int trial = 0; trial < 4; trial++) begin
        word = random_data();
        apply(word, CODE_W'(1) << position);
        check(single && !double, $sformatf("flip of bit %0d not flagged as single", position));
        check(corrected == word, $sformatf("flip of bit %0d not corrected", position));
        single_flips++;
      end
    end

    // Detect every double flip
    for (int first = 0; first < int'(CODE_W); first++) begin
      for (int second = first + 1; second < int'(CODE_W); second++) begin
        word = random_data();
        apply(word, (CODE_W'(1) << first) | (CODE_W'(1) << second));
        check(double && !single, $sformatf("flips of bits %0d and %0d not flagged", first, second));
        double_flips++;
      end
    end

    $display("secded %0d: %0d clean, %0d single and %0d double flips, %0d errors", DATA_W,
             clean_words, single_flips, double_flips, errors);
    done = 1'b1;
  end

endmodule
