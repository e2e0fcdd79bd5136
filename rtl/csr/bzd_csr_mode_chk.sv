// Mode change checker

module bzd_csr_mode_chk
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mode_write,
    input logic commit_write,
    input logic running,
    input logic draining,
    input logic flushed,
    input logic req_stop,
    input logic req_head,
    input logic init_busy,
    input logic idle,
    input logic pipe_empty,
    input logic walk_start,
    input logic walk_done,
    input logic req_empty,
    input logic bufs_empty,
    input logic writes_idle,
    input logic flush_req,
    input logic flush_sent,
    input logic flush_done,
    input logic [RLOG_W-1:0] pending_rlog,
    input logic pending_hash,
    input logic pending_lazy,
    input logic [RLOG_W-1:0] rlog,
    input logic hash,
    input logic lazy
);

  localparam int unsigned MODE_W = RLOG_W + 2;

  logic [MODE_W-1:0] applied;
  logic [MODE_W-1:0] pending;
  logic [MODE_W-1:0] applied_last;
  logic [MODE_W-1:0] pending_last;
  logic commit_last;
  logic commit_taken_last;
  logic flush_seen_q;

  assign applied = {rlog, hash, lazy};
  assign pending = {pending_rlog, pending_hash, pending_lazy};

  // Keep last cycle's values
  always_ff @(posedge clk) begin
    applied_last <= applied;
    pending_last <= pending;
    commit_last <= commit_write;
    commit_taken_last <= commit_write && flushed;
  end

  // Remember the Flush of this sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_seen_q <= 1'b0;
    end else if (running) begin
      flush_seen_q <= 1'b0;
    end else if (flush_sent) begin
      flush_seen_q <= 1'b1;
    end
  end

  // Exactly one sequence state at a time, and request in stays stopped through it
  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot({running, draining, flushed}));
  a_stop_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) req_stop == !running);
  a_stopped_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_stop |-> !req_head);

  // A mode write starts a sequence only from normal operation after the reset walk
  a_write_starts :
  assert property (@(posedge clk) disable iff (!rst_n) mode_write |-> running && !init_busy);
  a_write_drains :
  assert property (@(posedge clk) disable iff (!rst_n) mode_write |=> draining);

  // The walk starts on an empty slice
  a_walk_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> draining && req_stop && req_empty && pipe_empty && idle);

  // The Flush leaves once, after the walk and every Write
  a_flush_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_sent |-> draining && walk_done && idle && pipe_empty && req_empty && bufs_empty
      && writes_idle);
  a_flush_once :
  assert property (@(posedge clk) disable iff (!rst_n) flush_sent |-> !flush_seen_q);
  a_flush_req_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) flush_req |-> draining && !flush_seen_q);
  a_flushed_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) flushed && !$past(flushed) |-> $past(flush_done));
  a_flushed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flushed |-> idle && pipe_empty && req_empty);

  // The applied mode changes only at a commit while flushed
  a_commit_applies :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_taken_last |-> applied == pending_last && running);
  a_commit_outside_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_last && !commit_taken_last |-> applied == applied_last);
  a_mode_only_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied != applied_last |-> commit_taken_last);
  a_pending_applied_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> pending == applied);

endmodule

bind bzd_csr bzd_csr_mode_chk u_bzd_csr_mode_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mode_write(mode_write),
    .commit_write(commit_write),
    .running(mode_running),
    .draining(mode_draining),
    .flushed(mode_flushed),
    .req_stop(ctl.req_stop),
    .req_head(drain.req_head),
    .init_busy(ctl.init_busy),
    .idle(ctl.idle),
    .pipe_empty(ctl.pipe_empty),
    .walk_start(ctl.walk_start),
    .walk_done(ctl.walk_done),
    .req_empty(drain.req_empty),
    .bufs_empty(drain.bufs_empty),
    .writes_idle(drain.writes_idle),
    .flush_req(drain.flush_req),
    .flush_sent(drain.flush_sent),
    .flush_done(drain.flush_done),
    .pending_rlog(pending_rlog),
    .pending_hash(pending_hash),
    .pending_lazy(pending_lazy),
    .rlog(ctl.rlog),
    .hash(ctl.hash),
    .lazy(ctl.lazy)
);
