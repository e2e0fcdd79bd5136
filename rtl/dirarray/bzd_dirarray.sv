// Directory array

module bzd_dirarray
  import bzd_pkg::*;
  import bzd_dirarray_pkg::*;
  import bzd_secded_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          bzd_ctl_if.array    ctl,
          bzd_array_if.array  arr,
          bzd_event_if.source ev
);

  localparam bit KEY_FITS = bzd_secded_width(KEY_DATA_W) == KEY_CODE_W;
  localparam bit BODY_FITS = bzd_secded_width(BODY_DATA_W) == BODY_CODE_W;
  localparam bit WORD_FITS = BODY_LSB + BODY_CODE_W <= WAY_WORD_W;

  if (!KEY_FITS || !BODY_FITS || !WORD_FITS) begin : gen_layout_check
    $error("way word layout does not match the SECDED code");
  end

  // Reset walk
  logic                          walk_active;
  logic          [    ROW_W-1:0] walk_row;

  // S1 read and S5 capture
  logic                          rd_go;
  logic          [   BANK_W-1:0] rd_bank;
  logic          [NUM_BANKS-1:0] read_bank;
  logic                          wr_go;
  logic          [   BANK_W-1:0] wr_bank;

  // Write buffer
  logic          [ WB_CNT_W-1:0] free_records;
  logic          [NUM_BANKS-1:0] drain_valid;
  logic          [    ROW_W-1:0] drain_row           [NUM_BANKS];
  logic          [ NUM_WAYS-1:0] drain_mask          [NUM_BANKS];
  bzd_entry_t                    drain_entry         [NUM_BANKS] [ NUM_WAYS];
  logic          [NUM_BANKS-1:0] way_wr_en           [ NUM_WAYS];
  logic          [    ROW_W-1:0] way_wr_row          [NUM_BANKS];
  bzd_entry_t                    way_wr_entry        [ NUM_WAYS] [NUM_BANKS];

  // Lookup stages
  logic                          s2_valid;
  logic          [   BANK_W-1:0] s2_bank;
  logic          [    ROW_W-1:0] s2_row;
  logic          [    TAG_W-1:0] s2_tag;
  logic          [          3:0] s2_rbi;
  logic          [   RLOG_W-1:0] s2_rlog;
  logic          [   CORE_W-1:0] s2_requester;
  logic                          s3_valid;
  logic          [    TAG_W-1:0] s3_tag;
  logic          [          3:0] s3_rbi;
  logic          [    TAG_W-1:0] s3_upper_mask;
  logic          [   CORE_W-1:0] s3_requester;

  // S3 ways
  bzd_way_read_t                 s3_read             [ NUM_WAYS];
  bzd_entry_t                    fixed_entry         [ NUM_WAYS];
  logic          [          1:0] fixed_ecc           [ NUM_WAYS];
  logic          [ NUM_WAYS-1:0] patch_hit;
  bzd_entry_t                    patch_entry         [ NUM_WAYS];
  bzd_entry_t                    s3_entry            [ NUM_WAYS];
  logic          [          1:0] s3_ecc              [ NUM_WAYS];
  logic          [ NUM_WAYS-1:0] way_corrected;
  logic          [ NUM_WAYS-1:0] way_ue_body;
  logic          [ NUM_WAYS-1:0] way_ue_key;
  logic          [          1:0] report_ecc          [ NUM_WAYS];
  logic          [    WAY_W-1:0] scrub_start;
  logic          [    WAY_W-1:0] scrub_way;
  logic          [    WAY_W-1:0] lost_key_way;
  logic          [    WAY_W-1:0] lost_body_way;
  logic          [    WAY_W-1:0] log_way;

  // Error events
  logic                          event_corrected;
  logic                          event_uncorrectable;
  logic                          event_log;
  logic                          event_second;
  logic          [          3:0] event_type;
  logic          [    WAY_W-1:0] event_way;
  bzd_key_t                      event_key;

  // Walk every row after reset
  bzd_dirarray_walk u_walk (
      .clk   (clk),
      .rst_n (rst_n),
      .active(walk_active),
      .row   (walk_row)
  );

  assign ctl.init_busy = walk_active || !rst_n;

  // Decode the S1 read and the S5 write
  assign rd_go = arr.rd_valid && !walk_active;
  assign rd_bank = bzd_bank(arr.rd_set);
  assign wr_go = arr.wr_valid && (arr.wr_mask != '0);
  assign wr_bank = bzd_bank(arr.wr_set);

  // One buffer for all banks, drained per bank
  bzd_dirarray_wbuf u_wbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (wr_go),
      .wr_bank     (wr_bank),
      .wr_row      (bzd_row(arr.wr_set)),
      .wr_mask     (arr.wr_mask),
      .wr_entry    (arr.wr_entry),
      .drain_allow (~read_bank & {NUM_BANKS{!walk_active}}),
      .drain_valid (drain_valid),
      .drain_row   (drain_row),
      .drain_mask  (drain_mask),
      .drain_entry (drain_entry),
      .probe_valid (s2_valid),
      .probe_bank  (s2_bank),
      .probe_row   (s2_row),
      .patch_hit   (patch_hit),
      .patch_entry (patch_entry),
      .free_records(free_records)
  );

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    assign read_bank[bank]   = rd_go && (rd_bank == BANK_W'(bank));
    assign arr.wb_free[bank] = free_records;

    // Write invalid entries during the walk, else drain
    assign way_wr_row[bank]  = walk_active ? walk_row : drain_row[bank];

    for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_way_write
      assign way_wr_en[way][bank] = walk_active || (drain_valid[bank] && drain_mask[bank][way]);
      assign way_wr_entry[way][bank] = walk_active ? '0 : drain_entry[bank][way];
    end
  end

  // Carry the lookup to S2 and S3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s2_valid <= rd_go;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_bank       <= rd_bank;
    s2_row        <= bzd_row(arr.rd_set);
    s2_tag        <= arr.rd_tag;
    s2_rbi        <= arr.rd_rbi;
    s2_rlog       <= arr.rd_rlog;
    s2_requester  <= arr.rd_requester;
    s3_tag        <= s2_tag;
    s3_rbi        <= s2_rbi;
    s3_upper_mask <= '1 << s2_rlog;
    s3_requester  <= s2_requester;
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_way
    bzd_dirarray_way u_way (
        .clk     (clk),
        .rd_bank (read_bank),
        .rd_row  (bzd_row(arr.rd_set)),
        .wr_en   (way_wr_en[way]),
        .wr_row  (way_wr_row),
        .wr_entry(way_wr_entry[way]),
        .s2_bank (s2_bank),
        .s3_read (s3_read[way])
    );

    bzd_dirarray_ecc u_ecc (
        .read (s3_read[way]),
        .entry(fixed_entry[way]),
        .ecc  (fixed_ecc[way])
    );

    bzd_dirarray_compare u_compare (
        .read_entry (fixed_entry[way]),
        .read_ecc   (fixed_ecc[way]),
        .patch_hit  (patch_hit[way]),
        .patch_entry(patch_entry[way]),
        .tag        (s3_tag),
        .rbi        (s3_rbi),
        .upper_mask (s3_upper_mask),
        .requester  (s3_requester),
        .entry      (s3_entry[way]),
        .ecc        (s3_ecc[way]),
        .blk_hit    (arr.s3_blk_hit[way]),
        .reg_match  (arr.s3_reg_match[way]),
        .reg_bit    (arr.s3_reg_bit[way]),
        .reg_own    (arr.s3_reg_own[way])
    );

    assign way_corrected[way] = (s3_ecc[way] == ECC_CORR);
    assign way_ue_body[way]   = (s3_ecc[way] == ECC_UE_BODY);
    assign way_ue_key[way]    = (s3_ecc[way] == ECC_UE_KEY);
  end

  // Offer one corrected way per lookup for write-back, so that a decision
  // writes at most WB_LANES ways. The choice starts at the way after the last
  // one offered, because a hard fault in a low way would otherwise hide every
  // higher corrected way of its set. The other corrected ways are returned as
  // ECC_OK and are written back by later lookups of the set.
  always_comb begin
    logic [NUM_WAYS-1:0] from_start;
    logic [NUM_WAYS-1:0] candidates;
    logic [NUM_WAYS-1:0] below;
    from_start = way_corrected & ~((NUM_WAYS'(1) << scrub_start) - 1'b1);
    candidates = (from_start != '0) ? from_start : way_corrected;
    scrub_way  = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      below = (NUM_WAYS'(1) << way) - 1'b1;
      if (candidates[way] && (candidates & below) == '0) scrub_way = WAY_W'(way);
      report_ecc[way] = s3_ecc[way];
      if (way_corrected[way] && !(candidates[way] && (candidates & below) == '0))
        report_ecc[way] = ECC_OK;
    end
  end

  // Advance the start past the offered way
  always_ff @(posedge clk) begin
    if (!rst_n) scrub_start <= '0;
    else if (s3_valid && way_corrected != '0) scrub_start <= scrub_way + 1'b1;
  end

  assign arr.s3_valid = s3_valid;
  assign arr.s3_entry = s3_entry;
  assign arr.s3_ecc   = report_ecc;

  // Pseudo-LRU bits, read at S1 and written at S5
  bzd_dirarray_plru u_plru (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_valid (rd_go),
      .rd_set   (arr.rd_set),
      .wr_valid (arr.plru_wr_valid),
      .wr_set   (arr.plru_wr_set),
      .wr_bits  (arr.plru_wr_bits),
      .clear    (walk_active),
      .clear_row(walk_row),
      .s3_bits  (arr.s3_plru)
  );

  // Find the lowest lost key and the lowest lost body
  assign lost_key_way  = bzd_way_index(bzd_lowest_way(way_ue_key));
  assign lost_body_way = bzd_way_index(bzd_lowest_way(way_ue_body));

  // Log the way of the worst error: the lowest lost key, else the lowest lost body, else the way
  // offered for write-back
  always_comb begin
    if (way_ue_key != '0) log_way = lost_key_way;
    else if (way_ue_body != '0) log_way = lost_body_way;
    else log_way = scrub_way;
  end

  // Count each lookup once per kind and log the worst way
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_corrected     <= 1'b0;
      event_uncorrectable <= 1'b0;
      event_log           <= 1'b0;
      event_second        <= 1'b0;
      event_type          <= ELOG_NONE;
    end else begin
      event_corrected     <= s3_valid && (way_corrected != '0);
      event_uncorrectable <= s3_valid && ((way_ue_body | way_ue_key) != '0);
      event_log           <= s3_valid && ((way_corrected | way_ue_body | way_ue_key) != '0);

      // Log a lost body beside a lost key as a second error. Its own record is dropped, since
      // the record names a single way and the lost key must stay first.
      event_second        <= s3_valid && (way_ue_key != '0) && (way_ue_body != '0);

      if (way_ue_key != '0) event_type <= ELOG_UE_KEY;
      else if (way_ue_body != '0) event_type <= ELOG_UE_BODY;
      else event_type <= ELOG_CORRECTED;
    end
  end

  // Keep the logged way and its corrected key
  always_ff @(posedge clk) begin
    event_way <= log_way;
    event_key <= s3_entry[log_way].key;
  end

  // Hand the key to the lookup, which holds the home id and the set to rebuild the address
  assign arr.log_key_lost = event_type == ELOG_UE_KEY;
  assign arr.log_region = !arr.log_key_lost && event_key.valid && event_key.fmt == FMT_REGION;
  assign arr.log_tag = event_key.tag;

  always_comb begin
    ev.ev               = '0;
    ev.ev.corrected     = 2'(event_corrected);
    ev.ev.uncorrectable = 2'(event_uncorrectable);
    ev.log_valid        = event_log;
    ev.log_second       = event_second;
    ev.log.etype        = event_type;
    ev.log.source       = '0;
    ev.log.way          = event_way;
    ev.log.region       = arr.log_region;
    ev.log.addr         = arr.log_addr;
  end

endmodule
