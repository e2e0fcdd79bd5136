// Response-in latency monitor

module bzd_slice_mon #(
    parameter int LLC_WAIT_BOUND = 4,
    parameter int SCREEN_BUDGET = 80,
    parameter int STALL_BUDGET = 40
) (
    input logic clk,
    input logic rst_n,
    input logic rsp_in_valid,
    input logic rsp_in_ready,
    input logic rsp_in_tail,
    input logic event_push,
    input logic event_pop,
    input logic llc_req_valid,
    input logic llc_req_ready
);

  import "DPI-C" function void bzd_slice_measure(
    input int to_screen,
    input int stall
  );
  import "DPI-C" function void bzd_llc_measure(
    input int wait_max,
    input int over_bound
  );

  localparam int EXCUSES_SHOWN = 4;

  longint cycle = 0;
  longint taken[$];
  int taken_breaks[$];
  int to_screen_max = 0;
  int stall_run = 0;
  int stall_max = 0;
  int stall_breaks = 0;
  int llc_wait = 0;
  int llc_wait_max = 0;
  int llc_breaks = 0;
  int excused = 0;
  int window_breaks;
  int delay;

  // Report an excess that the LLC's broken bound explains, the first few in full
  function automatic void excuse(string what, int cycles, int budget);
    excused = excused + 1;
    if (excused <= EXCUSES_SHOWN) begin
      $display("slice monitor: %s of %0d cycles (budget %0d) in cycle %0d excused, LLC wait over %0d",
               what, cycles, budget, cycle, LLC_WAIT_BOUND);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      taken.delete();
      taken_breaks.delete();
      stall_run = 0;
      llc_wait = 0;
    end else begin
      // Count LLC commands held past the bound. A wait that is already over it counts as
      // broken in every window that it overlaps, hence window_breaks.
      if (llc_req_valid && !llc_req_ready) begin
        llc_wait = llc_wait + 1;
        if (llc_wait > llc_wait_max) llc_wait_max = llc_wait;
        if (llc_wait == LLC_WAIT_BOUND + 1) llc_breaks = llc_breaks + 1;
      end else begin
        llc_wait = 0;
      end
      window_breaks = llc_breaks - ((llc_wait > LLC_WAIT_BOUND) ? 1 : 0);

      // Stamp each answer as its last flit is taken and measure it when the screen pops it.
      // The event queue keeps arrival order, so the oldest stamp belongs to the popped answer.
      if (event_push && !(rsp_in_valid && rsp_in_ready && rsp_in_tail))
        $error("response-in event queued outside a last-flit transfer");
      if (event_pop) begin
        if (taken.size() == 0) begin
          $error("answer screened with no response-in event queued");
        end else begin
          delay = int'(cycle - taken[0]);
          if (delay > to_screen_max) to_screen_max = delay;
          if (delay > SCREEN_BUDGET) begin
            if (llc_breaks > taken_breaks[0]) excuse("screening", delay, SCREEN_BUDGET);
            else
              $error("answer screened %0d cycles after its last flit, over the budget of %0d", delay,
                     SCREEN_BUDGET);
          end
          void'(taken.pop_front());
          void'(taken_breaks.pop_front());
        end
      end
      if (event_push) begin
        taken.push_back(cycle);
        taken_breaks.push_back(window_breaks);
      end

      // Count cycles in a row with a flit offered and refused, and judge the run as it ends
      if (rsp_in_valid && !rsp_in_ready) begin
        if (stall_run == 0) stall_breaks = window_breaks;
        stall_run = stall_run + 1;
        if (stall_run > stall_max) stall_max = stall_run;
      end else begin
        if (stall_run > STALL_BUDGET) begin
          if (llc_breaks > stall_breaks) excuse("rsp_in stall", stall_run, STALL_BUDGET);
          else $error("rsp_in stalled %0d cycles in a row, over the budget of %0d", stall_run, STALL_BUDGET);
        end
        stall_run = 0;
      end
    end
    cycle = cycle + 1;
  end

  // Report the maxima of this model to the harness, which prints them over the whole run
  final begin
    bzd_slice_measure(to_screen_max, stall_max);
    bzd_llc_measure(llc_wait_max, llc_breaks);
    if (llc_breaks != 0) begin
      $display("slice monitor: LLC bound of %0d broken by %0d commands (longest wait %0d), %0d excused",
               LLC_WAIT_BOUND, llc_breaks, llc_wait_max, excused);
    end
  end

endmodule

// Bound to the top, with internal names of the response-in path: event_push is the cycle in
// which the last flit of an answer is taken, event_pop the cycle in which the tracker screens it
bind bzd_top bzd_slice_mon u_slice_mon (
    .clk(clk),
    .rst_n(rst_n),
    .rsp_in_valid(rsp_in_valid),
    .rsp_in_ready(rsp_in_ready),
    .rsp_in_tail(rsp_in_tail),
    .event_push(u_ingress.u_rsp.event_push),
    .event_pop(u_ingress.u_rsp.event_pop),
    .llc_req_valid(llc_req_valid),
    .llc_req_ready(llc_req_ready)
);
