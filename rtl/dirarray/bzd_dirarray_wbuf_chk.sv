// Array write buffer checker

module bzd_dirarray_wbuf_chk
  import bzd_pkg::*;
  import bzd_dirarray_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 wr_go,
    input logic [ NUM_WAYS-1:0] wr_mask,
    input logic [ WB_DEPTH-1:0] allocate,
    input logic [ WB_DEPTH-1:0] slot_free,
    input logic [ WB_LANES-1:0] replaced    [ WB_DEPTH],
    input logic                 rewrite,
    input logic [ WB_DEPTH-1:0] drained,
    input logic [NUM_BANKS-1:0] drain_valid,
    input logic [ NUM_WAYS-1:0] drain_mask  [NUM_BANKS],
    input logic [ WB_DEPTH-1:0] drain_pick  [NUM_BANKS],
    input logic [ WB_LANES-1:0] lane_valid  [ WB_DEPTH],
    input logic [ NUM_WAYS-1:0] lane_way    [ WB_DEPTH][WB_LANES],
    input logic [   BANK_W-1:0] slot_bank   [ WB_DEPTH],
    input logic [    ROW_W-1:0] slot_row    [ WB_DEPTH],
    input logic [ WB_LANES-1:0] lane_probe  [ WB_DEPTH],
    input logic [ WB_LANES-1:0] probe_next  [ WB_DEPTH],
    input logic                 probe_valid,
    input logic [   BANK_W-1:0] probe_bank,
    input logic [    ROW_W-1:0] probe_row,
    input logic [ WB_CNT_W-1:0] free_records
);

  int unsigned                captures;
  int unsigned                stamp                  [ WB_DEPTH];
  logic        [WB_DEPTH-1:0] slot_live;
  logic        [WB_DEPTH-1:0] oldest                 [NUM_BANKS];
  logic                       lane_clash;
  logic                       lane_bad_way;
  int                         way_selects            [ NUM_WAYS];
  logic                       probe_drained;
  logic                       rewrite_drained;
  logic                       rewrite_drained_probed;
  logic                       replaced_probed;

  // Stamp every record as it is captured
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captures <= 0;
    end else if (allocate != '0) begin
      captures <= captures + 1;
      for (int slot = 0; slot < WB_DEPTH; slot++) if (allocate[slot]) stamp[slot] <= captures;
    end
  end

  // Find the oldest live record of each bank by its stamp
  always_comb begin
    for (int slot = 0; slot < WB_DEPTH; slot++) slot_live[slot] = lane_valid[slot] != '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int unsigned best;
      best = '1;
      oldest[bank] = '0;
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        if (slot_live[slot] && slot_bank[slot] == BANK_W'(bank) && stamp[slot] < best) begin
          best = stamp[slot];
          oldest[bank] = '0;
          oldest[bank][slot] = 1'b1;
        end
      end
    end
  end

  // Look for two live lanes of one way of one set, and for lanes without one way
  always_comb begin
    lane_clash   = 1'b0;
    lane_bad_way = 1'b0;
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      for (int lane = 0; lane < WB_LANES; lane++) begin
        if (lane_valid[slot][lane] && !$onehot(lane_way[slot][lane])) lane_bad_way = 1'b1;
        for (int other = slot; other < WB_DEPTH; other++) begin
          for (int other_lane = 0; other_lane < WB_LANES; other_lane++) begin
            if ((other > slot || other_lane > lane) && lane_valid[slot][lane]
                && lane_valid[other][other_lane] && slot_bank[slot] == slot_bank[other]
                && slot_row[slot] == slot_row[other]
                && (lane_way[slot][lane] & lane_way[other][other_lane]) != '0) begin
              lane_clash = 1'b1;
            end
          end
        end
      end
    end
  end

  // Count the lanes that the registered probe selects for each way
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      way_selects[way] = 0;
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        for (int lane = 0; lane < WB_LANES; lane++) begin
          if (lane_probe[slot][lane] && lane_way[slot][lane][way]) way_selects[way]++;
        end
      end
    end
  end

  // Cover conditions of draining slots, and probes of replaced lanes
  always_comb begin
    probe_drained          = 1'b0;
    rewrite_drained        = 1'b0;
    rewrite_drained_probed = 1'b0;
    replaced_probed        = 1'b0;
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      if (drained[slot] && probe_next[slot] != '0) probe_drained = 1'b1;
      if (drained[slot] && replaced[slot] != '0) rewrite_drained = 1'b1;
      if (drained[slot] && replaced[slot] != '0 && probe_valid && slot_bank[slot] == probe_bank
          && slot_row[slot] == probe_row)
        rewrite_drained_probed = 1'b1;
      if (!allocate[slot] && (probe_next[slot] & replaced[slot]) != '0) replaced_probed = 1'b1;
    end
  end

  // Capacity. The issue hold leaves a free slot for every capture, and a
  // capture fits the lanes of one record. Two slots always stay free: taking
  // the second-last needs a read that stops every drain, which S1 allows only
  // with S2 to S4 empty, and the three cycles before it drained more than the
  // lookups of that time captured.
  a_capture_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_go |-> slot_free != '0);
  a_capture_fits_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_go |-> $countones(wr_mask) <= WB_LANES);
  a_allocate_one_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      allocate
  ) && (allocate & ~slot_free) == '0 && (allocate & drained) == '0);
  a_free_records :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_records) == WB_DEPTH - $countones(
      slot_live
  ));
  a_two_slots_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_records >= WB_CNT_W'(2));
  a_free_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_live ^ ~slot_free) == '0);

  // One live lane per way of a set, each naming exactly one way
  a_one_lane_per_way :
  assert property (@(posedge clk) disable iff (!rst_n) !lane_clash);
  a_lane_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !lane_bad_way);

  // Drains take the oldest record of each bank, at most one per bank
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    a_pick_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) drain_pick[bank] == oldest[bank]);
    a_drain_has_ways :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_valid[bank] |-> drain_mask[bank] != '0);
  end

  // The registered probe names at most one lane per way
  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_way
    a_probe_one_lane :
    assert property (@(posedge clk) disable iff (!rst_n) way_selects[way] <= 1);
  end

  // A capture in the S2 cycle of a lookup wins over the lane it replaces, even
  // when that lane drains in the same cycle
  a_replaced_lane_not_probed :
  assert property (@(posedge clk) disable iff (!rst_n) !replaced_probed);

  c_low_free :
  cover property (@(posedge clk) disable iff (!rst_n) free_records <= WB_CNT_W'(2));
  c_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) rewrite);
  c_rewrite_draining :
  cover property (@(posedge clk) disable iff (!rst_n) rewrite_drained);
  c_rewrite_draining_probed :
  cover property (@(posedge clk) disable iff (!rst_n) rewrite_drained_probed);
  c_probe_draining :
  cover property (@(posedge clk) disable iff (!rst_n) probe_drained);
  c_drain_three_banks :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(drain_valid) >= 3);

endmodule

bind bzd_dirarray_wbuf bzd_dirarray_wbuf_chk u_bzd_dirarray_wbuf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .wr_go       (wr_go),
    .wr_mask     (wr_mask),
    .allocate    (allocate),
    .slot_free   (slot_free),
    .replaced    (replaced),
    .rewrite     (rewrite),
    .drained     (drained),
    .drain_valid (drain_valid),
    .drain_mask  (drain_mask),
    .drain_pick  (drain_pick),
    .lane_valid  (lane_valid),
    .lane_way    (lane_way),
    .slot_bank   (slot_bank),
    .slot_row    (slot_row),
    .lane_probe  (lane_probe),
    .probe_next  (probe_next),
    .probe_valid (probe_valid),
    .probe_bank  (probe_bank),
    .probe_row   (probe_row),
    .free_records(free_records)
);
