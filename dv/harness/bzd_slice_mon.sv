// Response-in latency monitor

module bzd_slice_mon (
    input logic clk,
    input logic rst_n,
    input logic rsp_in_valid,
    input logic rsp_in_ready,
    input logic rsp_in_tail,
    input logic event_push,
    input logic event_pop
);

  import "DPI-C" function void bzd_slice_measure(
    input int to_screen,
    input int stall
  );

  longint cycle = 0;
  longint taken[$];
  int to_screen_max = 0;
  int stall_run = 0;
  int stall_max = 0;

  // Stamp each answer as its last flit is taken and measure it when the screen pops it. The
  // event queue keeps arrival order, so the oldest stamp belongs to the popped answer.
  always @(posedge clk) begin
    if (!rst_n) begin
      taken.delete();
      stall_run = 0;
    end else begin
      if (event_push && !(rsp_in_valid && rsp_in_ready && rsp_in_tail))
        $error("response-in event queued outside a last-flit transfer");
      if (event_pop) begin
        if (taken.size() == 0) begin
          $error("answer screened with no response-in event queued");
        end else begin
          if (cycle - taken[0] > longint'(to_screen_max)) to_screen_max = int'(cycle - taken[0]);
          void'(taken.pop_front());
        end
      end
      if (event_push) taken.push_back(cycle);

      // Count cycles in a row with a flit offered and refused
      if (rsp_in_valid && !rsp_in_ready) begin
        stall_run = stall_run + 1;
        if (stall_run > stall_max) stall_max = stall_run;
      end else begin
        stall_run = 0;
      end
    end
    cycle = cycle + 1;
  end

  // Report the maxima of this model to the harness, which prints them over the whole run
  final bzd_slice_measure(to_screen_max, stall_max);

endmodule

// Bound to internal names of the response-in path: event_push is the cycle in which the last
// flit of an answer is taken, event_pop the cycle in which the tracker screens it.
bind bzd_ingress_rsp bzd_slice_mon u_slice_mon (
    .clk(clk),
    .rst_n(rst_n),
    .rsp_in_valid(rsp_in_valid),
    .rsp_in_ready(rsp_in_ready),
    .rsp_in_tail(rsp_in_tail),
    .event_push(event_push),
    .event_pop(event_pop)
);
