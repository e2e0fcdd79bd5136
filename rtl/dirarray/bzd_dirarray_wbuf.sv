// Array write buffer

module bzd_dirarray_wbuf
  import bzd_pkg::*;
  import bzd_dirarray_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Capture at the end of S5
    input  logic                       wr_valid,
    input  logic       [   BANK_W-1:0] wr_bank,
    input  logic       [    ROW_W-1:0] wr_row,
    input  logic       [ NUM_WAYS-1:0] wr_mask,
    input  bzd_entry_t                 wr_entry    [ NUM_WAYS],
    // Drain of one record in every bank that S1 leaves free
    input  logic       [NUM_BANKS-1:0] drain_allow,
    output logic       [NUM_BANKS-1:0] drain_valid,
    output logic       [    ROW_W-1:0] drain_row   [NUM_BANKS],
    output logic       [ NUM_WAYS-1:0] drain_mask  [NUM_BANKS],
    output bzd_entry_t                 drain_entry [NUM_BANKS][NUM_WAYS],
    // Patch probe, set given in S2 and ways returned in S3
    input  logic                       probe_valid,
    input  logic       [   BANK_W-1:0] probe_bank,
    input  logic       [    ROW_W-1:0] probe_row,
    output logic       [ NUM_WAYS-1:0] patch_hit,
    output bzd_entry_t                 patch_entry [ NUM_WAYS],
    output logic       [ WB_CNT_W-1:0] free_records
);

  localparam int unsigned RANK_W = WAY_W + 1;

  typedef logic [WB_DEPTH-1:0] slot_mask_t;
  typedef logic [WB_LANES-1:0] lane_mask_t;

  // Records, each a bank, a row and up to four lanes of one way each
  lane_mask_t                 lane_valid     [ WB_DEPTH];
  logic       [ NUM_WAYS-1:0] lane_way       [ WB_DEPTH] [WB_LANES];
  bzd_entry_t                 lane_entry     [ WB_DEPTH] [WB_LANES];
  logic       [   BANK_W-1:0] slot_bank      [ WB_DEPTH];
  logic       [    ROW_W-1:0] slot_row       [ WB_DEPTH];
  slot_mask_t                 older          [ WB_DEPTH];
  slot_mask_t                 drain_pick     [NUM_BANKS];
  lane_mask_t                 lane_probe     [ WB_DEPTH];

  // Capture
  logic                       wr_go;
  lane_mask_t                 new_lanes;
  logic       [ NUM_WAYS-1:0] new_way        [ WB_LANES];
  bzd_entry_t                 new_entry      [ WB_LANES];
  lane_mask_t                 replaced       [ WB_DEPTH];
  logic                       rewrite;
  slot_mask_t                 slot_free;
  slot_mask_t                 allocate;

  // Next state
  logic       [NUM_BANKS-1:0] drain_go;
  slot_mask_t                 drained;
  lane_mask_t                 kept           [ WB_DEPTH];
  lane_mask_t                 lane_valid_next[ WB_DEPTH];
  logic       [   BANK_W-1:0] bank_next      [ WB_DEPTH];
  slot_mask_t                 older_next     [ WB_DEPTH];
  slot_mask_t                 ahead_of       [ WB_DEPTH];
  slot_mask_t                 candidate      [NUM_BANKS];
  slot_mask_t                 remaining      [NUM_BANKS];
  slot_mask_t                 first_pick     [NUM_BANKS];
  slot_mask_t                 second_pick    [NUM_BANKS];
  slot_mask_t                 pick_next      [NUM_BANKS];
  slot_mask_t                 slot_kept;
  logic       [ WB_CNT_W-1:0] free_kept;
  logic       [ WB_CNT_W-1:0] drain_count;
  logic       [ WB_CNT_W-1:0] free_next;
  logic                       new_match;
  lane_mask_t                 probe_next     [ WB_DEPTH];

  // Pack the written ways into lanes, lowest way first
  always_comb begin
    logic [RANK_W-1:0] ways_below;
    for (int lane = 0; lane < WB_LANES; lane++) begin
      new_way[lane]   = '0;
      new_entry[lane] = '0;
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      ways_below = RANK_W'($countones(wr_mask & ((NUM_WAYS'(1) << way) - 1'b1)));
      for (int lane = 0; lane < WB_LANES; lane++) begin
        if (wr_mask[way] && ways_below == RANK_W'(lane)) begin
          new_way[lane][way] = 1'b1;
          new_entry[lane]    = new_entry[lane] | wr_entry[way];
        end
      end
    end
    for (int lane = 0; lane < WB_LANES; lane++) new_lanes[lane] = new_way[lane] != '0;
  end

  // Retire the buffered lanes that the capture writes again
  assign wr_go = wr_valid && (wr_mask != '0);

  always_comb begin
    rewrite = 1'b0;
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      for (int lane = 0; lane < WB_LANES; lane++) begin
        replaced[slot][lane] = wr_go && lane_valid[slot][lane] && slot_bank[slot] == wr_bank
            && slot_row[slot] == wr_row && (lane_way[slot][lane] & wr_mask) != '0;
      end
      rewrite = rewrite || (replaced[slot] != '0);
    end
  end

  // Take the lowest free slot. A slot that empties in this cycle is free only
  // from the next one, so a lookup in S2 can still read it in S3.
  always_comb begin
    for (int slot = 0; slot < WB_DEPTH; slot++) slot_free[slot] = lane_valid[slot] == '0;
  end

  assign allocate = wr_go ? (slot_free & (~slot_free + 1'b1)) : '0;

  // Drain the picked record of every bank that S1 does not read
  always_comb begin
    drained = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      drain_go[bank] = drain_allow[bank] && (drain_pick[bank] != '0);
      if (drain_go[bank]) drained = drained | drain_pick[bank];
    end
  end

  // Form the lanes, banks and age order after this cycle
  always_comb begin
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      if (allocate[slot]) begin
        kept[slot]      = new_lanes;
        bank_next[slot] = wr_bank;
      end else begin
        kept[slot]      = lane_valid[slot] & ~replaced[slot];
        bank_next[slot] = slot_bank[slot];
      end
      lane_valid_next[slot] = drained[slot] ? '0 : kept[slot];
      slot_kept[slot] = allocate[slot] || (lane_valid[slot] & ~replaced[slot]) != '0;
      for (int other = 0; other < WB_DEPTH; other++) begin
        if (allocate[slot]) older_next[slot][other] = 1'b0;
        else if (allocate[other]) older_next[slot][other] = 1'b1;
        else older_next[slot][other] = older[slot][other];
      end
    end
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      for (int other = 0; other < WB_DEPTH; other++)
      ahead_of[slot][other] = older_next[other][slot];
    end
  end

  // Count the free slots from the capture alone and add the drains last,
  // since the drains depend on the S1 read
  always_comb begin
    drain_count = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (drain_go[bank] && (drain_pick[bank] & slot_kept) != '0) drain_count = drain_count + 1'b1;
    end
  end

  assign free_kept = WB_CNT_W'(WB_DEPTH) - WB_CNT_W'($countones(slot_kept));
  assign free_next = free_kept + drain_count;

  // Pick the oldest record of each bank for the next cycle. The drain decision
  // comes late from S1, so both outcomes are formed and it only selects.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        candidate[bank][slot] = slot_kept[slot] && bank_next[slot] == BANK_W'(bank);
      end
      remaining[bank] = candidate[bank] & ~drain_pick[bank];
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        first_pick[bank][slot] = candidate[bank][slot] && (candidate[bank] & ahead_of[slot]) == '0;
        second_pick[bank][slot] = remaining[bank][slot] && (remaining[bank] & ahead_of[slot]) == '0;
      end
      pick_next[bank] = drain_go[bank] ? second_pick[bank] : first_pick[bank];
    end
  end

  // Match the probe against the lanes as they will stand in S3. A lane that
  // drains in this cycle is still matched, because the macro read of the
  // lookup missed it and its slot is not reused before S3. All lanes of a new
  // record are matched, which keeps the lane packing off this path, and its
  // unused lanes name no way.
  assign new_match = wr_bank == probe_bank && wr_row == probe_row;

  always_comb begin
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      if (!probe_valid) probe_next[slot] = '0;
      else if (allocate[slot]) probe_next[slot] = {WB_LANES{new_match}};
      else if (slot_bank[slot] == probe_bank && slot_row[slot] == probe_row)
        probe_next[slot] = kept[slot];
      else probe_next[slot] = '0;
    end
  end

  // Control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        lane_valid[slot] <= '0;
        older[slot]      <= '0;
        lane_probe[slot] <= '0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) drain_pick[bank] <= '0;
      free_records <= WB_CNT_W'(WB_DEPTH);
    end else begin
      lane_valid   <= lane_valid_next;
      older        <= older_next;
      lane_probe   <= probe_next;
      drain_pick   <= pick_next;
      free_records <= free_next;
    end
  end

  // Record contents, written only when a slot is taken
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      if (allocate[slot]) begin
        slot_bank[slot]  <= wr_bank;
        slot_row[slot]   <= wr_row;
        lane_way[slot]   <= new_way;
        lane_entry[slot] <= new_entry;
      end
    end
  end

  // Spread the lanes of each picked record over the ways of its bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      lane_mask_t                picked_valid;
      logic       [NUM_WAYS-1:0] picked_way   [WB_LANES];
      bzd_entry_t                picked_entry [WB_LANES];
      picked_valid    = '0;
      drain_row[bank] = '0;
      for (int lane = 0; lane < WB_LANES; lane++) begin
        picked_way[lane]   = '0;
        picked_entry[lane] = '0;
      end
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        if (drain_pick[bank][slot]) begin
          picked_valid    = picked_valid | lane_valid[slot];
          drain_row[bank] = drain_row[bank] | slot_row[slot];
          for (int lane = 0; lane < WB_LANES; lane++) begin
            picked_way[lane]   = picked_way[lane] | lane_way[slot][lane];
            picked_entry[lane] = picked_entry[lane] | lane_entry[slot][lane];
          end
        end
      end
      drain_valid[bank] = drain_go[bank];
      for (int way = 0; way < NUM_WAYS; way++) begin
        drain_mask[bank][way]  = 1'b0;
        drain_entry[bank][way] = '0;
        for (int lane = 0; lane < WB_LANES; lane++) begin
          if (picked_valid[lane] && picked_way[lane][way]) begin
            drain_mask[bank][way]  = 1'b1;
            drain_entry[bank][way] = drain_entry[bank][way] | picked_entry[lane];
          end
        end
      end
    end
  end

  // Return the lanes that the probe selected, one per way at most
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      patch_hit[way]   = 1'b0;
      patch_entry[way] = '0;
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        for (int lane = 0; lane < WB_LANES; lane++) begin
          if (lane_probe[slot][lane] && lane_way[slot][lane][way]) begin
            patch_hit[way]   = 1'b1;
            patch_entry[way] = patch_entry[way] | lane_entry[slot][lane];
          end
        end
      end
    end
  end

endmodule
