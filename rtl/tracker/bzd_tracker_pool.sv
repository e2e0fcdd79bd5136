// Tracker pool

module bzd_tracker_pool
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation at S5
    input  logic                           alloc_valid[2],
    input  bzd_trk_alloc_t                 alloc_data [2],
    output logic           [    TRK_W-1:0] alloc_tid  [2],
    output logic           [    GEN_W-1:0] alloc_gen  [2],
    output logic           [TRK_CNT_W-1:0] free_count,
    output logic                           retiring,

    // Accepted acknowledgement
    input logic                    update_valid,
    input logic [       TRK_W-1:0] update_tid,
    input logic                    update_core_clear,
    input logic [      CORE_W-1:0] update_core,
    input logic                    update_block_clear,
    input logic [GROUP_BLOCKS-1:0] update_block_mask,
    input logic                    update_count,
    input logic                    update_compack,
    input logic                    update_fwdack,
    input logic                    update_data_sent,

    // Follow-up hand-off
    input logic [NUM_TRACKERS-1:0] follow_take,
    input logic [NUM_TRACKERS-1:0] follow_busy,

    // Tracker state
    output logic           [NUM_TRACKERS-1:0] active,
    output logic           [       GEN_W-1:0] gen        [NUM_TRACKERS],
    output bzd_trk_alloc_t                    trk        [NUM_TRACKERS],
    output logic           [NUM_TRACKERS-1:0] compack_due,
    output logic           [NUM_TRACKERS-1:0] follow_pend,

    // Retirement broadcast
    output logic             ret_valid,
    output logic [TRK_W-1:0] ret_tid,
    output logic [GEN_W-1:0] ret_gen,
    output logic [SET_W-1:0] ret_set
);

  logic [NUM_TRACKERS-1:0] free;
  logic [NUM_TRACKERS-1:0] free_first;
  logic [NUM_TRACKERS-1:0] free_rest;
  logic [NUM_TRACKERS-1:0] free_second;
  logic [NUM_TRACKERS-1:0] alloc_onehot      [2];
  logic [NUM_TRACKERS-1:0] retire_candidates;
  logic [NUM_TRACKERS-1:0] retire_above;
  logic [NUM_TRACKERS-1:0] retire_masked;
  logic [       TRK_W-1:0] retire_pointer;
  logic [NUM_TRACKERS-1:0] retire;
  logic [NUM_TRACKERS-1:0] data_sent;
  logic [   NUM_CORES-1:0] core_clear_mask;
  logic [       GEN_W-1:0] alloc_gen_base    [2];
  logic [       TRK_W-1:0] retire_tid;
  logic [       GEN_W-1:0] retire_gen;
  logic [       SET_W-1:0] retire_set;
  logic [   TRK_CNT_W-1:0] alloc_count;

  // Pick the two lowest free ids
  assign free = ~active;
  assign free_first = free & (~free + 1'b1);
  assign free_rest = free & ~free_first;
  assign free_second = free_rest & (~free_rest + 1'b1);
  assign alloc_onehot[0] = free_first;
  assign alloc_onehot[1] = free_second;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      alloc_tid[k] = bzd_trk_index(alloc_onehot[k]);
      alloc_gen_base[k] = '0;
      for (int i = 0; i < NUM_TRACKERS; i++) begin
        if (alloc_onehot[k][i]) alloc_gen_base[k] = alloc_gen_base[k] | gen[i];
      end
      alloc_gen[k] = alloc_gen_base[k] + 1'b1;
    end
  end

  assign core_clear_mask = NUM_CORES'(1) << update_core;

  // Update each tracker
  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_trk
    logic           alloc_hit0;
    logic           alloc_hit1;
    logic           alloc_hit;
    bzd_trk_alloc_t alloc_entry;
    logic           update_hit;
    logic           reaches_zero;
    logic           sent_now;

    assign alloc_hit0 = alloc_valid[0] && alloc_onehot[0][i];
    assign alloc_hit1 = alloc_valid[1] && alloc_onehot[1][i];
    assign alloc_hit = alloc_hit0 || alloc_hit1;
    assign alloc_entry = alloc_hit1 ? alloc_data[1] : alloc_data[0];
    assign update_hit = update_valid && (update_tid == TRK_W'(i));
    assign reaches_zero = update_hit && update_count && (trk[i].count == PENDING_W'(1));
    assign sent_now = update_fwdack ? update_data_sent : data_sent[i];

    // Track lifetime flags
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active[i]      <= 1'b0;
        gen[i]         <= '0;
        compack_due[i] <= 1'b0;
        data_sent[i]   <= 1'b0;
        follow_pend[i] <= 1'b0;
      end else if (alloc_hit) begin
        active[i] <= 1'b1;
        gen[i] <= gen[i] + 1'b1;
        compack_due[i] <= alloc_entry.expect_compack;
        data_sent[i] <= 1'b0;
        follow_pend[i] <= (alloc_entry.count == '0) && bzd_follow_due(
            bzd_follow_e'(alloc_entry.follow), 1'b0
        );
      end else begin
        if (retire[i]) active[i] <= 1'b0;
        if (update_hit && update_compack) compack_due[i] <= 1'b0;
        if (update_hit && update_fwdack) data_sent[i] <= update_data_sent;
        if (reaches_zero) follow_pend[i] <= bzd_follow_due(bzd_follow_e'(trk[i].follow), sent_now);
        else if (follow_take[i]) follow_pend[i] <= 1'b0;
      end
    end

    // Capture the transaction and count its acknowledgements
    always_ff @(posedge clk) begin
      if (alloc_hit) begin
        trk[i] <= alloc_entry;
      end else if (update_hit) begin
        if (update_core_clear) trk[i].pending_cores <= trk[i].pending_cores & ~core_clear_mask;
        if (update_block_clear) trk[i].pending_blocks <= trk[i].pending_blocks & ~update_block_mask;
        if (update_count) trk[i].count <= trk[i].count - 1'b1;
      end
    end

    // Finish from flip-flops alone. The tracker retires in the cycle after its last message
    // was screened, and S1 can then credit the retirement in the same cycle.
    assign retire_candidates[i] = active[i] && (trk[i].count == '0) && !compack_due[i] &&
        !follow_pend[i] && !follow_busy[i];
  end

  // Retire one tracker per cycle, round robin. The pointer is the last retired id rather than a
  // mask built from the grant, to keep a carry chain off the pointer path.
  assign retire_above[0] = 1'b0;

  for (genvar i = 1; i < NUM_TRACKERS; i++) begin : gen_above
    assign retire_above[i] = (TRK_W'(i) > retire_pointer);
  end

  assign retire_masked = retire_candidates & retire_above;
  assign retire = (retire_masked != '0) ? (retire_masked & (~retire_masked + 1'b1)) :
      (retire_candidates & (~retire_candidates + 1'b1));
  assign retiring = (retire_candidates != '0);

  always_comb begin
    retire_tid = bzd_trk_index(retire);
    retire_gen = '0;
    retire_set = '0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (retire[i]) begin
        retire_gen = retire_gen | gen[i];
        retire_set = retire_set | trk[i].set;
      end
    end
  end

  // Broadcast the retirement to the retry queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid      <= 1'b0;
      ret_tid        <= '0;
      ret_gen        <= '0;
      ret_set        <= '0;
      retire_pointer <= '1;
    end else begin
      ret_valid <= (retire != '0);
      ret_tid   <= retire_tid;
      ret_gen   <= retire_gen;
      ret_set   <= retire_set;
      if (retire != '0) retire_pointer <= retire_tid;
    end
  end

  // Count free trackers
  assign alloc_count = TRK_CNT_W'(alloc_valid[0]) + TRK_CNT_W'(alloc_valid[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= TRK_CNT_W'(NUM_TRACKERS);
    end else begin
      free_count <= free_count - alloc_count + TRK_CNT_W'(retire != '0);
    end
  end

endmodule
