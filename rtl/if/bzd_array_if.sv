// Pipeline access to the directory array

interface bzd_array_if;
  import bzd_pkg::*;

  // S1 read and compare key
  logic rd_valid;
  logic [SET_W-1:0] rd_set;
  logic [TAG_W-1:0] rd_tag;
  logic [3:0] rd_rbi;
  logic [RLOG_W-1:0] rd_rlog;
  logic [CORE_W-1:0] rd_requester;

  // S3 result, corrected and patched with buffered writes
  logic s3_valid;
  bzd_entry_t s3_entry[NUM_WAYS];
  logic [1:0] s3_ecc[NUM_WAYS];
  logic [NUM_WAYS-1:0] s3_blk_hit;
  logic [NUM_WAYS-1:0] s3_reg_match;
  logic [NUM_WAYS-1:0] s3_reg_bit;
  logic [NUM_WAYS-1:0] s3_reg_own;
  logic [PLRU_W-1:0] s3_plru;

  // S5 write record
  logic wr_valid;
  logic [SET_W-1:0] wr_set;
  logic [NUM_WAYS-1:0] wr_mask;
  bzd_entry_t wr_entry[NUM_WAYS];

  // S5 pseudo-LRU update
  logic plru_wr_valid;
  logic [SET_W-1:0] plru_wr_set;
  logic [PLRU_W-1:0] plru_wr_bits;

  // Free write-buffer slots per bank
  logic [WB_CNT_W-1:0] wb_free[NUM_BANKS];

  // Entry of the S4 ECC log record, whose address the lookup rebuilds
  logic log_key_lost;
  logic log_region;
  logic [TAG_W-1:0] log_tag;
  logic [BADDR_W-1:0] log_addr;

  modport array(
      input rd_valid,
      input rd_set,
      input rd_tag,
      input rd_rbi,
      input rd_rlog,
      input rd_requester,
      output s3_valid,
      output s3_entry,
      output s3_ecc,
      output s3_blk_hit,
      output s3_reg_match,
      output s3_reg_bit,
      output s3_reg_own,
      output s3_plru,
      input wr_valid,
      input wr_set,
      input wr_mask,
      input wr_entry,
      input plru_wr_valid,
      input plru_wr_set,
      input plru_wr_bits,
      output wb_free,
      output log_key_lost,
      output log_region,
      output log_tag,
      input log_addr
  );

  modport lookup(
      output rd_valid,
      output rd_set,
      output rd_tag,
      output rd_rbi,
      output rd_rlog,
      output rd_requester,
      input s3_valid,
      input s3_entry,
      input s3_ecc,
      input s3_blk_hit,
      input s3_reg_match,
      input s3_reg_bit,
      input s3_reg_own,
      input s3_plru,
      output wr_valid,
      output wr_set,
      output wr_mask,
      output wr_entry,
      output plru_wr_valid,
      output plru_wr_set,
      output plru_wr_bits,
      input wb_free,
      input log_key_lost,
      input log_region,
      input log_tag,
      output log_addr
  );
endinterface
