// FIFO bench for one size

module bzd_fifo_bench #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic [  WIDTH-1:0] model      [$];
  int                 full_seen;
  int                 empty_pops;
  int                 pops;

  bzd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("fifo %0dx%0d: %s", DEPTH, WIDTH, what);
    end
  endtask

  // Compare the outputs with the queue and drive the next cycle
  task automatic step(input int push_percent, input int pop_percent);
    @(negedge clk);
    check(count == COUNT_W'(model.size()), $sformatf("count %0d, expected %0d", count, model.size()
          ));
    check(push_ready == (model.size() < DEPTH), "push_ready");
    check(pop_valid == (model.size() != 0), "pop_valid");

    push_valid = ($urandom_range(99) < push_percent);
    pop_ready  = ($urandom_range(99) < pop_percent);
    push_data  = WIDTH'({$urandom(), $urandom()});

    if (model.size() == DEPTH && push_valid) full_seen++;
    if (model.size() == 0 && pop_ready) empty_pops++;
    if (pop_valid && pop_ready) begin
      check(pop_data == model[0], $sformatf("pop_data %h, expected %h", pop_data, model[0]));
      void'(model.pop_front());
      pops++;
    end
    if (push_valid && push_ready) model.push_back(push_data);
  endtask

  task automatic reset_for(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model.delete();
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    full_seen = 0;
    empty_pops = 0;
    pops = 0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    reset_for(3);

    // Run fill, drain and mixed phases, with a reset in the middle of traffic
    for (int phase = 0; phase < 8; phase++) begin
      for (int cycle = 0; cycle < CYCLES / 8; cycle++) begin
        case (phase % 4)
          0: step(90, 20);
          1: step(20, 90);
          2: step(50, 50);
          default: step(100, 100);
        endcase
      end
      if (phase == 3) reset_for(2);
    end

    check(full_seen > 0, "never offered a push while full");
    check(empty_pops > 0, "never offered a pop while empty");
    check(pops > int'(CYCLES / 8), "too few pops");
    $display("fifo %0dx%0d: %0d pops, %0d full pushes refused, %0d errors", DEPTH, WIDTH, pops,
             full_seen, errors);
    done = 1'b1;
  end

endmodule
