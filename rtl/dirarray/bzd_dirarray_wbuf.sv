// Array write buffer of one bank

module bzd_dirarray_wbuf
  import bzd_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // Capture at the end of S5
    input  logic                      wr_valid,
    input  logic       [   ROW_W-1:0] wr_row,
    input  logic       [NUM_WAYS-1:0] wr_mask,
    input  bzd_entry_t                wr_entry   [NUM_WAYS],
    // Drain to the way macros
    input  logic                      drain_allow,
    output logic                      drain_valid,
    output logic       [   ROW_W-1:0] drain_row,
    output logic       [NUM_WAYS-1:0] drain_mask,
    output bzd_entry_t                drain_entry[NUM_WAYS],
    // Patch probe, row given in S2 and ways returned in S3
    input  logic                      probe_valid,
    input  logic       [   ROW_W-1:0] probe_row,
    output logic       [NUM_WAYS-1:0] probe_hit,
    output bzd_entry_t                probe_entry[NUM_WAYS],
    output logic       [WB_CNT_W-1:0] free_slots
);

  localparam int unsigned PTR_W = $clog2(WB_DEPTH);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(WB_DEPTH - 1);

  logic       [WB_DEPTH-1:0] slot_valid;
  logic       [   ROW_W-1:0] slot_row       [WB_DEPTH];
  logic       [NUM_WAYS-1:0] slot_mask      [WB_DEPTH];
  bzd_entry_t                slot_entry     [WB_DEPTH] [NUM_WAYS];
  logic       [   PTR_W-1:0] head;
  logic       [   PTR_W-1:0] tail;
  logic       [WB_CNT_W-1:0] count;
  logic       [WB_DEPTH-1:0] head_onehot;
  logic       [WB_DEPTH-1:0] tail_onehot;
  logic       [WB_DEPTH-1:0] row_hit;
  logic                      merge;
  logic                      allocate;
  logic                      hold_head;
  logic                      pop;
  logic       [WB_DEPTH-1:0] write_slot;
  logic       [WB_DEPTH-1:0] next_valid;
  logic       [NUM_WAYS-1:0] next_mask      [WB_DEPTH];
  logic       [WB_DEPTH-1:0] probe_next;
  logic       [NUM_WAYS-1:0] probe_select   [WB_DEPTH];
  logic       [NUM_WAYS-1:0] probe_hit_next;
  logic       [NUM_WAYS-1:0] select         [WB_DEPTH];

  // Decode the pointers and look up the written row
  always_comb begin
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      head_onehot[slot] = (head == PTR_W'(slot));
      tail_onehot[slot] = (tail == PTR_W'(slot));
      row_hit[slot] = slot_valid[slot] && (slot_row[slot] == wr_row);
    end
  end

  // Merge into the record of the same row, else take the tail slot
  assign merge       = wr_valid && (row_hit != '0);
  assign allocate    = wr_valid && (row_hit == '0);
  assign write_slot  = allocate ? tail_onehot : (merge ? row_hit : '0);

  // Drain the oldest record unless S1 reads this bank. A record that takes a
  // merge while it drains stays buffered, so its new ways drain later.
  assign drain_valid = drain_allow && (count != '0);
  assign drain_row   = slot_row[head];
  assign drain_mask  = slot_mask[head];
  assign drain_entry = slot_entry[head];
  assign hold_head   = merge && ((row_hit & head_onehot) != '0);
  assign pop         = drain_valid && !hold_head;

  // Track the ring pointers and the occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (pop) head <= (head == LAST_SLOT) ? '0 : head + 1'b1;
      if (allocate) tail <= (tail == LAST_SLOT) ? '0 : tail + 1'b1;
      if (allocate && !pop) count <= count + 1'b1;
      else if (pop && !allocate) count <= count - 1'b1;
    end
  end

  assign free_slots = WB_CNT_W'(WB_DEPTH) - count;

  // Form the next row, way mask and valid of each slot
  always_comb begin
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      next_valid[slot] = write_slot[slot] || (slot_valid[slot] && !(pop && head_onehot[slot]));
      if (!write_slot[slot]) next_mask[slot] = slot_mask[slot];
      else if (allocate) next_mask[slot] = wr_mask;
      else next_mask[slot] = slot_mask[slot] | wr_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        slot_row[slot]  <= '0;
        slot_mask[slot] <= '0;
      end
    end else begin
      slot_valid <= next_valid;
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        if (write_slot[slot]) slot_row[slot] <= wr_row;
        slot_mask[slot] <= next_mask[slot];
      end
    end
  end

  // Newer ways replace the buffered ones
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (write_slot[slot] && wr_mask[way]) slot_entry[slot][way] <= wr_entry[way];
      end
    end
  end

  // Match the probe against the slots as they will be in S3, and register
  // one select per slot and way to keep the S3 mux short
  always_comb begin
    probe_hit_next = '0;
    for (int slot = 0; slot < WB_DEPTH; slot++) begin
      if (write_slot[slot]) probe_next[slot] = probe_valid && (wr_row == probe_row);
      else probe_next[slot] = probe_valid && next_valid[slot] && (slot_row[slot] == probe_row);
      probe_select[slot] = probe_next[slot] ? next_mask[slot] : '0;
      probe_hit_next = probe_hit_next | probe_select[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_hit <= '0;
      for (int slot = 0; slot < WB_DEPTH; slot++) select[slot] <= '0;
    end else begin
      probe_hit <= probe_hit_next;
      for (int slot = 0; slot < WB_DEPTH; slot++) select[slot] <= probe_select[slot];
    end
  end

  // Return the buffered ways of the probed row
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      probe_entry[way] = '0;
      for (int slot = 0; slot < WB_DEPTH; slot++) begin
        if (select[slot][way]) probe_entry[way] = probe_entry[way] | slot_entry[slot][way];
      end
    end
  end

endmodule
