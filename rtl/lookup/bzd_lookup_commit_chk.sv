// Lookup commit checker

module bzd_lookup_commit_chk
  import bzd_pkg::*;
  import bzd_lookup_pkg::*;
  import bzd_dirarray_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // The checker reads only some fields of the decision record
    /* verilator lint_off UNUSEDSIGNAL */
    input bzd_lkp_s5_t s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic wr_valid,
    input logic [SET_W-1:0] wr_set,
    input logic [NUM_WAYS-1:0] wr_mask,
    input bzd_entry_t [NUM_WAYS-1:0] wr_entry
);

  logic [NUM_WAYS-1:0] decided_ways;
  logic [NUM_WAYS-1:0] changed;
  logic [NUM_WAYS-1:0] scrub_only;
  logic prev_valid[2];
  logic [SET_W-1:0] prev_set[2];
  logic [NUM_WAYS-1:0] prev_mask[2];
  logic [NUM_WAYS-1:0] newer;

  assign decided_ways = s5.decided ? (s5.new_way | s5.mod_way | s5.ext_way | s5.fold_target) : '0;
  assign changed = decided_ways | (s5.valid ? s5.clear_way : '0);
  assign scrub_only = wr_valid ? (wr_mask & ~changed) : '0;

  // Keep the records of the two decisions ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid[0] <= 1'b0;
      prev_valid[1] <= 1'b0;
    end else begin
      prev_valid[0] <= wr_valid;
      prev_valid[1] <= prev_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    prev_set[0]  <= wr_set;
    prev_mask[0] <= wr_mask;
    prev_set[1]  <= prev_set[0];
    prev_mask[1] <= prev_mask[0];
  end

  always_comb begin
    newer = '0;
    for (int ahead = 0; ahead < 2; ahead++) begin
      if (prev_valid[ahead] && prev_set[ahead] == wr_set) newer = newer | prev_mask[ahead];
    end
  end

  // A write-back of a corrected way rewrites the entry as this lookup saw it, so
  // it must never name a way that a decision of the two cycles ahead wrote
  a_scrub_not_bypassed :
  assert property (@(posedge clk) disable iff (!rst_n) (scrub_only & newer) == '0);

  // A decision changes at most three ways, and at most one corrected way joins them
  a_changed_ways :
  assert property (@(posedge clk) disable iff (!rst_n) s5.valid |-> $countones(
      decided_ways
  ) <= WB_LANES - 1);
  a_one_scrub_way :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(scrub_only) <= 1);
  a_record_fits :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $countones(
      wr_mask
  ) <= WB_LANES);

  // A lookup invalidates at most one lost body and one lost key, each written as all zeros. A
  // recovery changes nothing else, and an invalidated key drops the corrected write-back.
  a_clear_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      s5.valid |-> $countones(s5.clear_way) == int'(s5.recover) + int'(s5.uncontained)
      && (s5.clear_way & decided_ways) == '0);
  a_clear_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      s5.valid && s5.clear_way != '0 |-> (wr_mask & s5.clear_way) == s5.clear_way);
  a_recover_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      s5.valid && s5.recover |-> !s5.decided && (s5.clear_way & s5.victim_way) == s5.victim_way
      && $onehot(s5.victim_way));
  a_key_no_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) s5.valid && s5.uncontained |-> scrub_only == '0);

  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_clear
    a_clear_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        s5.valid && s5.clear_way[way] |-> wr_entry[way] == '0);
  end

  c_recover_with_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) s5.valid && s5.recover && scrub_only != '0);
  c_scrub_behind_same_set :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_only != '0 && newer != '0);
  c_corrected_way_changed :
  cover property (@(posedge clk) disable iff (!rst_n) s5.valid && (s5.corr & changed) != '0);

endmodule

bind bzd_lookup bzd_lookup_commit_chk u_bzd_lookup_commit_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .s5      (s5),
    .wr_valid(arr.wr_valid),
    .wr_set  (arr.wr_set),
    .wr_mask (wr_mask),
    .wr_entry(wr_entry)
);
