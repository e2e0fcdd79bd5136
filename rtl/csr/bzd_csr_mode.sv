// Mode change sequence

module bzd_csr_mode
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes, in the APB access phase
    input logic mode_write,
    input logic [RLOG_W-1:0] write_rlog,
    input logic write_hash,
    input logic write_lazy,
    input logic commit_write,

    // Slice state
    input logic idle,
    input logic pipe_empty,
    input logic walk_done,
    input logic req_empty,
    input logic bufs_empty,
    input logic writes_idle,
    input logic flush_sent,
    input logic flush_done,

    // Sequence state
    output logic running,
    output logic draining,
    output logic flushed,
    output logic req_stop,
    output logic walk_start,
    output logic flush_req,

    // Pending mode, as MODE reads
    output logic [RLOG_W-1:0] pending_rlog,
    output logic pending_hash,
    output logic pending_lazy,

    // Applied mode
    output logic [RLOG_W-1:0] rlog,
    output logic hash,
    output logic lazy
);

  typedef enum logic [2:0] {
    SEQ_RUN,
    SEQ_DRAIN,
    SEQ_WALK,
    SEQ_FLUSH,
    SEQ_FLUSH_WAIT,
    SEQ_FLUSHED
  } seq_state_e;

  seq_state_e state_q;
  seq_state_e next_state;
  logic drained;
  logic commit;

  // Drain ends when no request is left anywhere in the slice
  assign drained = req_empty && pipe_empty && idle;

  assign walk_start = state_q == SEQ_DRAIN && drained;
  assign flush_req = state_q == SEQ_FLUSH && walk_done && idle && pipe_empty && bufs_empty &&
      writes_idle;
  assign commit = state_q == SEQ_FLUSHED && commit_write;

  // Step the sequence
  always_comb begin
    next_state = state_q;
    case (state_q)
      SEQ_RUN: if (mode_write) next_state = SEQ_DRAIN;
      SEQ_DRAIN: if (drained) next_state = SEQ_WALK;
      SEQ_WALK: if (walk_done) next_state = SEQ_FLUSH;
      SEQ_FLUSH: if (flush_sent) next_state = SEQ_FLUSH_WAIT;
      SEQ_FLUSH_WAIT: if (flush_done) next_state = SEQ_FLUSHED;
      SEQ_FLUSHED: if (commit_write) next_state = SEQ_RUN;
      default: next_state = SEQ_RUN;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEQ_RUN;
    end else begin
      state_q <= next_state;
    end
  end

  // Keep the written mode until the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_rlog <= MODE_RLOG_RESET;
      pending_hash <= MODE_HASH_RESET;
      pending_lazy <= MODE_LAZY_RESET;
    end else if (state_q == SEQ_RUN && mode_write) begin
      pending_rlog <= write_rlog;
      pending_hash <= write_hash;
      pending_lazy <= write_lazy;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rlog <= MODE_RLOG_RESET;
      hash <= MODE_HASH_RESET;
      lazy <= MODE_LAZY_RESET;
    end else if (commit) begin
      rlog <= pending_rlog;
      hash <= pending_hash;
      lazy <= pending_lazy;
    end
  end

  assign running = state_q == SEQ_RUN;
  assign draining = state_q inside {SEQ_DRAIN, SEQ_WALK, SEQ_FLUSH, SEQ_FLUSH_WAIT};
  assign flushed = state_q == SEQ_FLUSHED;
  assign req_stop = state_q != SEQ_RUN;

endmodule
