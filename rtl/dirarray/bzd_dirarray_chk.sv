// Directory array checker

module bzd_dirarray_chk
  import bzd_pkg::*;
  import bzd_dirarray_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // Lookup side
    input logic                       init_busy,
    input logic                       rd_valid,
    input logic       [    SET_W-1:0] rd_set,
    input logic                       wr_valid,
    input logic       [    SET_W-1:0] wr_set,
    input logic       [ NUM_WAYS-1:0] wr_mask,
    input logic                       plru_wr_valid,
    input logic       [ WB_CNT_W-1:0] wb_free      [NUM_BANKS],
    input bzd_entry_t                 wr_entry     [ NUM_WAYS],
    input logic                       s3_valid,
    input bzd_entry_t                 s3_entry     [ NUM_WAYS],
    input logic       [          1:0] s3_ecc       [ NUM_WAYS],
    input logic       [ NUM_WAYS-1:0] s3_blk_hit,
    input logic       [ NUM_WAYS-1:0] s3_reg_match,
    input logic       [ NUM_WAYS-1:0] s3_reg_bit,
    input logic       [ NUM_WAYS-1:0] s3_reg_own,
    input logic       [   PLRU_W-1:0] s3_plru,
    input logic                       log_valid,
    input bzd_elog_t                  log,
    input logic                       log_second,
    // Internal
    input logic                       walk_active,
    input logic       [NUM_BANKS-1:0] read_bank,
    input logic       [NUM_BANKS-1:0] way_wr_en    [ NUM_WAYS],
    input logic       [NUM_BANKS-1:0] drain_valid,
    input logic       [    ROW_W-1:0] drain_row    [NUM_BANKS],
    input logic       [ NUM_WAYS-1:0] drain_mask   [NUM_BANKS],
    input logic                       s2_valid,
    input logic       [   BANK_W-1:0] s2_bank,
    input logic       [    ROW_W-1:0] s2_row,
    input logic       [          1:0] found_ecc    [ NUM_WAYS],
    input logic       [ NUM_WAYS-1:0] patch_hit
);

  logic                       wr_go;
  logic       [NUM_BANKS-1:0] macro_clash;
  logic       [ NUM_WAYS-1:0] way_usable;
  logic       [ NUM_WAYS-1:0] way_clean;
  logic       [NUM_BANKS-1:0] wb_over;
  logic                       wr_in_s1;
  logic                       wr_in_s2;
  logic                       drain_in_s2;
  logic       [ NUM_WAYS-1:0] s2_drain_mask;
  logic       [ NUM_WAYS-1:0] reported_corr;
  logic       [    SET_W-1:0] s2_set;
  bzd_entry_t                 written       [NUM_SETS] [NUM_WAYS];
  bzd_entry_t                 expected      [NUM_WAYS];
  logic       [          1:0] past_ecc      [NUM_WAYS];
  logic       [    SET_W-1:0] s3_set;
  logic       [    SET_W-1:0] s4_set;
  logic       [          1:0] log_code;
  logic                       log_way_ok;
  logic                       body_beside_key;

  assign wr_go = wr_valid && wr_mask != '0;

  // Gather per-way and per-bank conditions
  always_comb begin
    macro_clash = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (read_bank[bank] && way_wr_en[way][bank]) macro_clash[bank] = 1'b1;
      end
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      way_usable[way] = (s3_ecc[way] == ECC_OK || s3_ecc[way] == ECC_CORR);
      way_clean[way]  = (s3_ecc[way] == ECC_OK);
    end
    wb_over = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wb_over[bank] = wb_free[bank] > WB_CNT_W'(WB_DEPTH);
    end
    for (int way = 0; way < NUM_WAYS; way++) reported_corr[way] = s3_ecc[way] == ECC_CORR;
  end

  // Keep the youngest entry written to every way of every set, and take the
  // ones of the set in S2 as they stand after that cycle's capture. The reset
  // walk writes invalid entries, which are all zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int way = 0; way < NUM_WAYS; way++) written[set][way] <= '0;
      end
    end else begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (wr_go && wr_set == s2_set && wr_mask[way]) expected[way] <= wr_entry[way];
        else expected[way] <= written[s2_set][way];
        if (wr_go && wr_mask[way]) written[wr_set][way] <= wr_entry[way];
      end
    end
    s2_set <= rd_set;
  end

  // Writes to the set being looked up, in its S1 and S2 cycles
  assign wr_in_s1 = rd_valid && wr_go && wr_set == rd_set;
  assign wr_in_s2 = s2_valid && wr_go && bzd_bank(wr_set) == s2_bank && bzd_row(wr_set) == s2_row;

  // Drain of the set being looked up, in its S2 cycle
  assign drain_in_s2 = s2_valid && drain_valid[s2_bank] && drain_row[s2_bank] == s2_row;
  assign s2_drain_mask = drain_mask[s2_bank];

  // Write-buffer occupancy. The issue hold must leave a free slot for every
  // write record, so a capture never meets a full bank buffer.
  a_capture_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_go |-> wb_free[bzd_bank(wr_set)] != '0);
  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wb_over == '0);
  a_capture_fits_record :
  assert property (@(posedge clk) disable iff (!rst_n) wr_go |-> $countones(wr_mask) <= WB_LANES);

  // Macro ports
  a_one_access_per_macro :
  assert property (@(posedge clk) disable iff (!rst_n) macro_clash == '0);
  a_drain_yields_to_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !drain_valid[bzd_bank(rd_set)]);
  a_read_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_bank));

  // Reset walk
  a_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) |-> walk_active [* ROWS_PER_BANK] ##1 !walk_active);
  a_quiet_during_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy |-> !rd_valid && !wr_valid && !plru_wr_valid);

  // Patch. A record captured in the S1 or S2 cycle of a lookup to its set, or
  // drained in its S2 cycle, must replace those ways at S3.
  a_patch_write_in_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) wr_in_s2 |=> (patch_hit & $past(
      wr_mask
  )) == $past(
      wr_mask
  ));
  a_patch_write_in_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) wr_in_s1 |=> ##1 (patch_hit & $past(
      wr_mask, 2
  )) == $past(
      wr_mask, 2
  ));
  a_patch_drained_in_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) drain_in_s2 |=> (patch_hit & $past(
      s2_drain_mask
  )) == $past(
      s2_drain_mask
  ));
  a_patched_ways_clean :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> (patch_hit & ~way_clean) == '0);

  // Every readable way at S3 holds the youngest entry written to it up to the
  // end of the lookup's S2 cycle
  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_youngest
    a_patch_youngest :
    assert property (@(posedge clk) disable iff (!rst_n)
        s3_valid && (found_ecc[way] == ECC_OK || (found_ecc[way] == ECC_CORR && expected[way].key.valid))
        |-> s3_entry[way] == expected[way]);
  end

  // At most one corrected way is offered for write-back
  a_one_corrected_offered :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> $onehot0(reported_corr));

  // Compare results
  a_one_format :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> (s3_blk_hit & s3_reg_match) == '0);
  a_region_bit_needs_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid |-> ((s3_reg_bit | s3_reg_own) & ~s3_reg_match) == '0);
  a_lost_ways_never_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid |-> ((s3_blk_hit | s3_reg_match) & ~way_usable) == '0);
  a_results_known :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> !$isunknown(
      {s3_blk_hit, s3_reg_match, s3_reg_bit, s3_reg_own, s3_plru}
  ));

  // Error events follow the lookups that saw them
  a_log_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid |-> $past(s3_valid));

  // Keep the ways as reported and the set, to judge the record
  always_ff @(posedge clk) begin
    for (int way = 0; way < NUM_WAYS; way++) past_ecc[way] <= s3_ecc[way];
    s3_set <= s2_set;
    s4_set <= s3_set;
  end

  always_comb begin
    case (bzd_elog_e'(log.etype))
      ELOG_UE_KEY: log_code = ECC_UE_KEY;
      ELOG_UE_BODY: log_code = ECC_UE_BODY;
      default: log_code = ECC_CORR;
    endcase
    log_way_ok = past_ecc[log.way] == log_code;
    body_beside_key = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (log_code == ECC_UE_KEY && past_ecc[way] == ECC_UE_BODY) body_beside_key = 1'b1;
      if (WAY_W'(way) < log.way && past_ecc[way] == log_code) log_way_ok = 1'b0;
      if (log_code != ECC_UE_KEY && past_ecc[way] == ECC_UE_KEY) log_way_ok = 1'b0;
      if (log_code == ECC_CORR && past_ecc[way] == ECC_UE_BODY) log_way_ok = 1'b0;
    end
  end

  // The record names the lowest way of its kind, a lost key before a lost body before a correction
  a_log_names_worst_way :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid |-> log_way_ok);
  a_log_known :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid |-> !$isunknown(log));
  a_log_lost_key_names_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid && log.etype == ELOG_UE_KEY |-> !log.region && log.addr == BADDR_W'(s4_set));

  // A lost body read beside a lost key is flagged as a second error
  a_log_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_second == (log_valid && body_beside_key));

  c_log_region_entry :
  cover property (@(posedge clk) disable iff (!rst_n) log_valid && log.region);
  c_log_second :
  cover property (@(posedge clk) disable iff (!rst_n) log_second);

  c_patch_from_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain_in_s2);
  c_write_in_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) wr_in_s1);
  c_write_in_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) wr_in_s2);
  c_read_blocks_drain :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && wb_free[bzd_bank(
      rd_set
  )] != WB_CNT_W'(WB_DEPTH));

endmodule

bind bzd_dirarray bzd_dirarray_chk u_bzd_dirarray_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_busy    (ctl.init_busy),
    .rd_valid     (arr.rd_valid),
    .rd_set       (arr.rd_set),
    .wr_valid     (arr.wr_valid),
    .wr_set       (arr.wr_set),
    .wr_mask      (arr.wr_mask),
    .plru_wr_valid(arr.plru_wr_valid),
    .wb_free      (arr.wb_free),
    .wr_entry     (arr.wr_entry),
    .s3_valid     (arr.s3_valid),
    .s3_entry     (arr.s3_entry),
    .s3_ecc       (arr.s3_ecc),
    .s3_blk_hit   (arr.s3_blk_hit),
    .s3_reg_match (arr.s3_reg_match),
    .s3_reg_bit   (arr.s3_reg_bit),
    .s3_reg_own   (arr.s3_reg_own),
    .s3_plru      (arr.s3_plru),
    .log_valid    (ev.log_valid),
    .log          (ev.log),
    .log_second   (ev.log_second),
    .walk_active  (walk_active),
    .read_bank    (read_bank),
    .way_wr_en    (way_wr_en),
    .drain_valid  (drain_valid),
    .drain_row    (drain_row),
    .drain_mask   (drain_mask),
    .s2_valid     (s2_valid),
    .s2_bank      (s2_bank),
    .s2_row       (s2_row),
    .found_ecc    (s3_ecc),
    .patch_hit    (patch_hit)
);
