// Array write buffer checker

module bzd_dirarray_wbuf_chk
  import bzd_pkg::*;
#(
    parameter int unsigned PTR_W = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                wr_valid,
    input logic [NUM_WAYS-1:0] wr_mask,
    input logic                allocate,
    input logic                drain_valid,
    input logic [NUM_WAYS-1:0] drain_mask,
    input logic                pop,
    input logic                probe_valid,
    input logic [   ROW_W-1:0] probe_row,
    input logic [NUM_WAYS-1:0] probe_hit,
    input logic [WB_DEPTH-1:0] slot_valid,
    input logic [   ROW_W-1:0] slot_row   [WB_DEPTH],
    input logic [NUM_WAYS-1:0] slot_mask  [WB_DEPTH],
    input logic [   PTR_W-1:0] head,
    input logic [   PTR_W-1:0] tail,
    input logic [WB_CNT_W-1:0] count,
    input logic [WB_CNT_W-1:0] free_slots
);

  logic [WB_DEPTH-1:0] tail_onehot;
  logic [WB_DEPTH-1:0] head_onehot;
  logic                row_clash;
  logic                probe_valid_q;
  logic [   ROW_W-1:0] probe_row_q;
  logic [NUM_WAYS-1:0] buffered_ways;

  assign tail_onehot = WB_DEPTH'(1) << tail;
  assign head_onehot = WB_DEPTH'(1) << head;

  // Find two live records of one row
  always_comb begin
    row_clash = 1'b0;
    for (int first = 0; first < WB_DEPTH; first++) begin
      for (int second = first + 1; second < WB_DEPTH; second++) begin
        if (slot_valid[first] && slot_valid[second] && slot_row[first] == slot_row[second]) begin
          row_clash = 1'b1;
        end
      end
    end
  end

  // Collect the buffered ways of the row probed one cycle ago
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_q <= 1'b0;
      probe_row_q   <= '0;
    end else begin
      probe_valid_q <= probe_valid;
      probe_row_q   <= probe_row;
    end
  end

  always_comb begin
    buffered_ways = '0;
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      if (probe_valid_q && slot_valid[slot] && slot_row[slot] == probe_row_q) begin
        buffered_ways = buffered_ways | slot_mask[slot];
      end
    end
  end

  // Occupancy
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= WB_CNT_W'(WB_DEPTH));
  a_count_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid) == int'(count));
  a_free_slots :
  assert property (@(posedge clk) disable iff (!rst_n) free_slots + count == WB_CNT_W'(WB_DEPTH));

  // Ring order, oldest record at the head
  a_ring_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tail == PTR_W'(int'(head) + int'(count)));
  a_head_live :
  assert property (@(posedge clk) disable iff (!rst_n) (count != '0) |-> (slot_valid & head_onehot) != '0);

  // Capture never overwrites a live record
  a_allocate_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      allocate |-> (slot_valid & tail_onehot) == '0 || (pop && head == tail));
  a_capture_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> count != WB_CNT_W'(WB_DEPTH));
  a_capture_has_ways :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_mask != '0);

  // One record per row, so a probe finds at most one
  a_one_record_per_row :
  assert property (@(posedge clk) disable iff (!rst_n) !row_clash);

  // The registered probe result equals the buffer as it stands in S3
  a_probe_current :
  assert property (@(posedge clk) disable iff (!rst_n) probe_hit == buffered_ways);

  // Drains write at least one way and leave the ring in order
  a_drain_has_ways :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> drain_mask != '0);
  a_drain_live :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> count != '0);
  a_pop_drains :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> drain_valid);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == WB_CNT_W'(WB_DEPTH));
  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && !allocate);
  c_merge_into_draining_record :
  cover property (@(posedge clk) disable iff (!rst_n) drain_valid && !pop);

endmodule

bind bzd_dirarray_wbuf bzd_dirarray_wbuf_chk #(
    .PTR_W(PTR_W)
) u_bzd_dirarray_wbuf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .wr_valid   (wr_valid),
    .wr_mask    (wr_mask),
    .allocate   (allocate),
    .drain_valid(drain_valid),
    .drain_mask (drain_mask),
    .pop        (pop),
    .probe_valid(probe_valid),
    .probe_row  (probe_row),
    .probe_hit  (probe_hit),
    .slot_valid (slot_valid),
    .slot_row   (slot_row),
    .slot_mask  (slot_mask),
    .head       (head),
    .tail       (tail),
    .count      (count),
    .free_slots (free_slots)
);
