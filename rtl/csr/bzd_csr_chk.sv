// Register block checker

module bzd_csr_chk
  import bzd_pkg::*;
#(
    parameter int unsigned IRQ_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,
    input logic refuse_q,
    input logic [PACE_W-1:0] pace,
    input logic err_valid,
    input logic err_overflow,
    input logic [CNT_W-1:0] err_count,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic irq
);

  logic setup;
  logic access;
  logic irq_expected_q;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  // Every access phase follows a setup phase or a reset, and completes at once
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(setup) || !$past(rst_n));
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pready);
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access);
  a_refused_write_errors :
  assert property (@(posedge clk) disable iff (!rst_n) access && pwrite && refuse_q |-> pslverr);

  // A pace of 0 reaches the pacer as 1
  a_pace_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) pace != '0);

  // Error log consistency
  a_overflow_valid :
  assert property (@(posedge clk) disable iff (!rst_n) err_overflow |-> err_valid);
  a_count_valid :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid == (err_count != '0));
  a_overflow_count :
  assert property (@(posedge clk) disable iff (!rst_n) err_overflow == (err_count > CNT_W'(1'b1)));

  // Interrupt is the registered OR of enabled status bits, low after reset
  always_ff @(posedge clk) begin
    irq_expected_q <= |(irq_status & irq_enable);
  end

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> irq == irq_expected_q);
  a_irq_reset :
  assert property (@(posedge clk) !rst_n |=> !irq);

endmodule

bind bzd_csr bzd_csr_chk #(
    .IRQ_W(IRQ_W)
) u_bzd_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .refuse_q(refuse_q),
    .pace(ctl.pace),
    .err_valid(err_valid),
    .err_overflow(err_overflow),
    .err_count(err_count),
    .irq_status(irq_status),
    .irq_enable(irq_en_q),
    .irq(irq)
);
