// Two-port RAM bench for one size

module bzd_ram_1r1w_bench #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam bit MACRO = (WORDS * WIDTH > 4096);
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_WIDTH = 64;

  // Words of up to a half macro word are packed, as the wrapper describes
  localparam int unsigned LANES =
      (WIDTH * 8 <= MACRO_WIDTH) ? 8 :
      (WIDTH * 4 <= MACRO_WIDTH) ? 4 :
      (WIDTH * 2 <= MACRO_WIDTH) ? 2 : 1;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] wr_mask;
  logic [ WIDTH-1:0] model         [WORDS];
  logic [ WIDTH-1:0] known         [WORDS];
  logic [ADDR_W-1:0] hot           [   16];
  int                reads_checked;
  int                holds_checked;
  int                collisions;
  logic              random_done;
  logic              flips_done;

  bzd_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask)
  );

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("ram_1r1w %0dx%0d: %s", WORDS, WIDTH, what);
    end
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int chunk = 0; chunk < int'(WIDTH); chunk += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(1) == 1) return hot[$urandom_range(15)];
    return ADDR_W'($urandom_range(WORDS - 1));
  endfunction

  // Write a whole word, then read it back one cycle later
  task automatic write_word(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
    @(negedge clk);
    wr_en   = 1'b1;
    wr_addr = address;
    wr_data = data;
    wr_mask = '1;
    @(negedge clk);
    wr_en = 1'b0;
    model[address] = data;
    known[address] = '1;
  endtask

  task automatic read_expect(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data,
                             input string what);
    @(negedge clk);
    rd_en   = 1'b1;
    rd_addr = address;
    @(negedge clk);
    rd_en = 1'b0;
    check(rd_data == data, $sformatf("%s at %0d: read %h, expected %h", what, address, rd_data, data
          ));
  endtask

  initial begin
    automatic logic [WIDTH-1:0] held = '0;
    automatic bit held_valid = 1'b0;
    automatic bit read_now;
    automatic logic [ADDR_W-1:0] read_address;
    automatic logic [WIDTH-1:0] expected;
    automatic logic [WIDTH-1:0] expected_known;

    done = 1'b0;
    random_done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    collisions = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    foreach (known[index]) known[index] = '0;
    foreach (hot[index]) hot[index] = ADDR_W'($urandom_range(WORDS - 1));
    hot[0] = '0;
    hot[1] = ADDR_W'(WORDS - 1);

    // Random reads and masked writes, often to one address in the same cycle
    for (int operation = 0; operation < int'(OPERATIONS); operation++) begin
      @(negedge clk);
      if (read_now) begin
        check(
            ((rd_data ^ expected) & expected_known) == '0, $sformatf(
            "read %h at %0d, expected %h under %h", rd_data, read_address, expected, expected_known
            ));
        if (expected_known != '0) reads_checked++;
        held = rd_data;
        held_valid = 1'b1;
      end else if (held_valid) begin
        check(rd_data === held, $sformatf("read data changed to %h from %h", rd_data, held));
        holds_checked++;
      end

      rd_en = ($urandom_range(99) < 60);
      wr_en = ($urandom_range(99) < 60);
      rd_addr = random_addr();
      wr_addr = ($urandom_range(3) == 0) ? rd_addr : random_addr();
      wr_data = random_word();
      wr_mask = ($urandom_range(1) == 1) ? '1 : random_word();

      // A read in the cycle of a write to its word sees the old contents
      read_now = rd_en;
      read_address = rd_addr;
      expected = model[rd_addr];
      expected_known = known[rd_addr];
      if (rd_en && wr_en && rd_addr == wr_addr) collisions++;
      if (wr_en) begin
        model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        known[wr_addr] = known[wr_addr] | wr_mask;
      end
    end
    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    random_done = 1'b1;
    wait (flips_done);

    check(reads_checked > int'(OPERATIONS / 10), $sformatf("only %0d reads checked", reads_checked
          ));
    check(holds_checked > int'(OPERATIONS / 10), $sformatf("only %0d holds checked", holds_checked
          ));
    check(collisions > 0, "no read met a write to its word");
    $display("ram_1r1w %0dx%0d: %0d reads, %0d holds and %0d collisions checked, %0d errors",
             WORDS, WIDTH, reads_checked, holds_checked, collisions, errors);
    done = 1'b1;
  end

  // Flip a chosen bit of the first macro word, which holds words 0 to LANES-1
  if (MACRO) begin : gen_flip_test
    initial begin
      automatic logic [WIDTH-1:0] words[LANES];
      automatic int unsigned lane = LANES - 1;
      automatic int unsigned bit_index = WIDTH / 2;

      flips_done = 1'b0;
      wait (random_done);
      foreach (words[index]) begin
        words[index] = random_word();
        write_word(ADDR_W'(index), words[index]);
      end
      u_dut.gen_macro.gen_row[0].gen_column[0].u_macro.inject_flip(0, lane * WIDTH + bit_index);
      foreach (words[index]) begin
        if (index == lane) words[index][bit_index] = ~words[index][bit_index];
        read_expect(ADDR_W'(index), words[index], "after a flip");
      end
      flips_done = 1'b1;
    end
  end else begin : gen_no_flip_test
    assign flips_done = random_done;
  end

endmodule
