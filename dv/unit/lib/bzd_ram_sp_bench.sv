// Single-port RAM bench for one size

module bzd_ram_sp_bench #(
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
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned LAST_ROW = (WORDS - 1) / MACRO_WORDS;
  localparam int unsigned LAST_COLUMN = (WIDTH - 1) / MACRO_WIDTH;

  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model         [logic [ADDR_W-1:0]];
  logic [ADDR_W-1:0] hot           [16];
  int                reads_checked;
  int                holds_checked;
  logic              random_done;
  logic              flips_done;

  bzd_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("ram_sp %0dx%0d: %s", WORDS, WIDTH, what);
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

  // Run one access and return the read data one cycle later
  task automatic access (input bit enable, input bit write, input logic [ADDR_W-1:0] address,
                         input logic [WIDTH-1:0] data);
    @(negedge clk);
    ce    = enable;
    we    = write;
    addr  = address;
    wdata = data;
    @(negedge clk);
    ce = 1'b0;
    we = 1'b0;
  endtask

  task automatic write_word(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
    access (1'b1, 1'b1, address, data);
    model[address] = data;
  endtask

  task automatic read_expect(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data,
                             input string what);
    access (1'b1, 1'b0, address, random_word());
    check(rdata == data, $sformatf("%s at %0d: read %h, expected %h", what, address, rdata, data));
  endtask

  initial begin
    automatic logic [WIDTH-1:0] held = '0;
    automatic bit held_valid = 1'b0;
    automatic logic [ADDR_W-1:0] address;
    automatic logic [WIDTH-1:0] data;

    done = 1'b0;
    random_done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    foreach (hot[index]) hot[index] = ADDR_W'($urandom_range(WORDS - 1));
    hot[0] = '0;
    hot[1] = ADDR_W'(WORDS - 1);

    // Random reads, writes and idle cycles
    for (int operation = 0; operation < int'(OPERATIONS); operation++) begin
      @(negedge clk);
      if (held_valid) begin
        check(rdata === held, $sformatf("read data changed to %h from %h", rdata, held));
        holds_checked++;
      end
      ce = ($urandom_range(99) < 70);
      we = ($urandom_range(1) == 1);
      addr = random_addr();
      wdata = random_word();
      address = addr;
      data = wdata;
      if (ce && we) model[address] = data;
      if (ce && !we) begin
        @(negedge clk);
        if (model.exists(address)) begin
          check(rdata == model[address], $sformatf(
                "read %h at %0d, expected %h", rdata, address, model[address]));
          reads_checked++;
        end
        held = rdata;
        held_valid = 1'b1;
        ce = 1'b0;
        we = 1'b0;
      end
    end
    @(negedge clk);
    ce = 1'b0;

    random_done = 1'b1;
    wait (flips_done);

    check(reads_checked > int'(OPERATIONS / 10), $sformatf("only %0d reads checked", reads_checked
          ));
    check(holds_checked > int'(OPERATIONS / 10), $sformatf("only %0d holds checked", holds_checked
          ));
    $display("ram_sp %0dx%0d: %0d reads and %0d holds checked, %0d errors", WORDS, WIDTH,
             reads_checked, holds_checked, errors);
    done = 1'b1;
  end

  // Flip chosen bits in the first and last macros once the random phase is over
  if (MACRO) begin : gen_flip_test
    initial begin
      automatic logic [WIDTH-1:0] first;
      automatic logic [WIDTH-1:0] last;

      flips_done = 1'b0;
      wait (random_done);
      first = random_word();
      write_word('0, first);
      u_dut.gen_macro.gen_row[0].gen_column[0].u_macro.inject_flip(0, 5);
      read_expect('0, first ^ (WIDTH'(1) << 5), "flip in the first macro");

      last = random_word();
      write_word(ADDR_W'(WORDS - 1), last);
      u_dut.gen_macro.gen_row[LAST_ROW].gen_column[LAST_COLUMN].u_macro.inject_flip(
          (WORDS - 1) % MACRO_WORDS, (WIDTH - 1) % MACRO_WIDTH);
      read_expect(ADDR_W'(WORDS - 1), last ^ (WIDTH'(1) << (WIDTH - 1)), "flip in the last macro");
      read_expect('0, first ^ (WIDTH'(1) << 5), "first word after the second flip");
      flips_done = 1'b1;
    end
  end else begin : gen_no_flip_test
    assign flips_done = random_done;
  end

endmodule
