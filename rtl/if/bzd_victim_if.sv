// Pipeline access to victim choice, fold and eviction building

interface bzd_victim_if;
  import bzd_pkg::*;

  // S3 fold precompute
  bzd_entry_t pre_entry[NUM_WAYS];
  // Lost ways at S3, read only by the eviction checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_WAYS-1:0] pre_ue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_WAYS-1:0] pre_fold_ok;
  logic [WAY_W-1:0] pre_fold_way[NUM_WAYS];

  // S4 way choice
  logic ch_need;
  logic [NUM_WAYS-1:0] ch_valid;
  logic [NUM_WAYS-1:0] ch_locked;
  logic [NUM_WAYS-1:0] ch_touched;
  logic [NUM_WAYS-1:0] ch_fold_ok;
  logic [WAY_W-1:0] ch_fold_way[NUM_WAYS];
  logic [PLRU_W-1:0] ch_plru;
  logic ch_found;
  logic [WAY_W-1:0] ch_way;
  logic ch_evict;
  logic ch_fold;
  logic [WAY_W-1:0] ch_fold_way_out;

  // S5 eviction build
  bzd_entry_t bl_victim;
  logic [SET_W-1:0] bl_set;
  logic [TRK_W-1:0] bl_tid;
  logic [GEN_W-1:0] bl_gen;
  logic bl_commit;
  logic bl_recover;
  logic [BADDR_W-1:0] bl_addr;
  logic [GROUP_BLOCKS-1:0] bl_recover_mask;
  bzd_trk_alloc_t bl_alloc;
  logic bl_snp_valid;
  bzd_msg_t bl_snp;

  // Flush walk steps and their S4 outcome
  logic flush_valid;
  logic [SET_W-1:0] flush_set;
  logic flush_take;
  logic report_valid;
  logic [SET_W-1:0] report_set;
  logic [1:0] report_result;

  modport evict(
      input pre_entry,
      input pre_ue,
      output pre_fold_ok,
      output pre_fold_way,
      input ch_need,
      input ch_valid,
      input ch_locked,
      input ch_touched,
      input ch_fold_ok,
      input ch_fold_way,
      input ch_plru,
      output ch_found,
      output ch_way,
      output ch_evict,
      output ch_fold,
      output ch_fold_way_out,
      input bl_victim,
      input bl_set,
      input bl_tid,
      input bl_gen,
      input bl_commit,
      input bl_recover,
      input bl_addr,
      input bl_recover_mask,
      output bl_alloc,
      output bl_snp_valid,
      output bl_snp,
      output flush_valid,
      output flush_set,
      input flush_take,
      input report_valid,
      input report_set,
      input report_result
  );

  modport lookup(
      output pre_entry,
      output pre_ue,
      input pre_fold_ok,
      input pre_fold_way,
      output ch_need,
      output ch_valid,
      output ch_locked,
      output ch_touched,
      output ch_fold_ok,
      output ch_fold_way,
      output ch_plru,
      input ch_found,
      input ch_way,
      input ch_evict,
      input ch_fold,
      input ch_fold_way_out,
      output bl_victim,
      output bl_set,
      output bl_tid,
      output bl_gen,
      output bl_commit,
      output bl_recover,
      output bl_addr,
      output bl_recover_mask,
      input bl_alloc,
      input bl_snp_valid,
      input bl_snp,
      input flush_valid,
      input flush_set,
      output flush_take,
      output report_valid,
      output report_set,
      output report_result
  );
endinterface
