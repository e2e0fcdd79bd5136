// Decision trace monitor

module bzd_trace_mon
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input bzd_trace_t trace
);

  import "DPI-C" function void bzd_trace_event(
    input int parked,
    input int retried,
    input int opcode,
    input int src,
    input int txn,
    input longint addr,
    input int buf_id,
    input int set,
    input int hit,
    input int stale,
    input int demotion,
    input int evict,
    input int fold,
    input int victim_region,
    input longint victim_addr,
    input int victim_owner,
    input int victim_mask,
    input int recover,
    input int uncontained
  );

  // Pass every S5 lookup to the harness
  always_ff @(posedge clk) begin
    if (rst_n && trace.valid) begin
      bzd_trace_event(int'(trace.parked), int'(trace.retried), int'(trace.req.opcode), int'(trace.req.src),
                      int'(trace.req.txn), longint'(trace.req.addr), int'(trace.req.buf_id), int'(trace.set),
                      int'(trace.hit), int'(trace.stale), int'(trace.demotion), int'(trace.evict),
                      int'(trace.fold), int'(trace.victim_region), longint'(trace.victim_addr),
                      int'(trace.victim_owner), int'(trace.victim_mask), int'(trace.recover),
                      int'(trace.uncontained));
    end
  end

endmodule

bind bzd_lookup bzd_trace_mon u_trace_mon (
    .clk(clk),
    .rst_n(rst_n),
    .trace(trace)
);
