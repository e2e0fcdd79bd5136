// S4 decision bypass and classification

module bzd_lookup_bypass
  import bzd_pkg::*;
  import bzd_lookup_pkg::*;
(
    input logic [RLOG_W-1:0] rlog,
    // Stage records are passed whole and each stage reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input bzd_lkp_s4_t s4,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input bzd_lkp_s5_t s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_WAYS-1:0] commit_wr_mask,
    input bzd_entry_t [NUM_WAYS-1:0] commit_wr_entry,
    input logic commit_plru_valid,
    input logic [PLRU_W-1:0] commit_plru,
    output bzd_entry_t [NUM_WAYS-1:0] view,
    output logic [NUM_WAYS-1:0] ue,
    output logic [NUM_WAYS-1:0] ue_key,
    output logic [NUM_WAYS-1:0] corr,
    output logic [PLRU_W-1:0] plru,
    output logic [NUM_WAYS-1:0] blk_hit,
    output logic [NUM_WAYS-1:0] reg_bit,
    output logic [NUM_WAYS-1:0] reg_own,
    output logic [NUM_WAYS-1:0] hit_way,
    output logic [NUM_WAYS-1:0] last_bit,
    output bzd_entry_t hit_entry,
    output bzd_entry_t own_entry,
    output bzd_classify_t cls
);

  logic ahead_decided;
  logic [NUM_WAYS-1:0] written;
  bzd_lkp_cmp_t [NUM_WAYS-1:0] cmp;
  logic [NUM_WAYS-1:0] sel_new;
  logic [NUM_WAYS-1:0] sel_mod;
  logic [NUM_WAYS-1:0] sel_ext;
  bzd_lkp_cmp_t cmp_new;
  bzd_lkp_cmp_t cmp_mod;
  bzd_lkp_cmp_t cmp_ext;
  logic [NUM_WAYS-1:0][CORE_W-1:0] owner;
  logic [GROUP_BLOCKS-1:0] block_bit;
  logic [NUM_CORES-1:0] hit_sharers;
  logic [CORE_W-1:0] hit_owner;

  // Slots of the decision in S5 when it wrote this set
  assign ahead_decided = s5.decided && s4.ahead_same_set;
  assign sel_new = ahead_decided ? s5.new_way : '0;
  assign sel_mod = ahead_decided ? s5.mod_way : '0;
  assign sel_ext = ahead_decided ? s5.ext_way : '0;
  assign written = s4.ahead_same_set ? commit_wr_mask : '0;

  // Compare the slots, not the ways, to keep the S4 loop short. A fold target keeps its
  // compare results, since a lookup on the folded block parks on the fold collision.
  assign cmp_new = lkp_compare(s5.new_entry, s4.key.tag, s4.key.rbi, s4.key.req.src, rlog);
  assign cmp_mod = lkp_compare(s5.mod_entry, s4.key.tag, s4.key.rbi, s4.key.req.src, rlog);
  assign cmp_ext = lkp_compare(s5.ext_entry, s4.key.tag, s4.key.rbi, s4.key.req.src, rlog);

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      view[way]  = written[way] ? commit_wr_entry[way] : s4.entry[way];
      cmp[way]   = s4.cmp[way];
      owner[way] = s4.owner[way];
      if (sel_ext[way]) begin
        cmp[way]   = cmp_ext;
        owner[way] = s5.key.req.src;
      end
      if (sel_mod[way]) begin
        cmp[way]   = cmp_mod;
        owner[way] = s5.mod_owner;
      end
      if (sel_new[way]) begin
        cmp[way]   = cmp_new;
        owner[way] = s5.new_owner;
      end
      ue[way]   = s4.ue[way] && !written[way];
      ue_key[way] = s4.ue_key[way] && !written[way];
      corr[way] = s4.corr[way] && !written[way];
      if (ue[way]) cmp[way] = '0;
    end
  end

  assign plru = (commit_plru_valid && s4.ahead_same_set) ? commit_plru : s4.plru;

  // Hit vectors
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      blk_hit[way] = cmp[way].blk_hit;
      reg_bit[way] = cmp[way].reg_bit;
      reg_own[way] = cmp[way].reg_own;
    end
  end

  assign hit_way   = blk_hit | reg_bit;

  // Region entries that lose their last block if this block is cleared
  assign block_bit = lkp_block_bit(s4.key.rbi);

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      last_bit[way] = (bzd_presence(view[way].body) & ~block_bit) == '0;
    end
  end

  // Select the hit entry and the requester's own region entry
  always_comb begin
    hit_entry   = '0;
    own_entry   = '0;
    hit_sharers = '0;
    hit_owner   = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (hit_way[way]) begin
        hit_entry = hit_entry | view[way];
        hit_owner = hit_owner | owner[way];
      end
      if (blk_hit[way]) hit_sharers = hit_sharers | bzd_sharers(view[way].body);
      if (reg_own[way]) own_entry = own_entry | view[way];
    end
  end

  // Classify
  always_comb begin
    cls = '0;
    cls.opcode = s4.key.req.opcode;
    cls.requester = s4.key.req.src;
    cls.own_region = |reg_own;
    cls.rlog = rlog;
    if (|blk_hit) begin
      cls.hit = HIT_BLOCK;
      cls.hit_state = hit_entry.body.state;
      cls.hit_sharers = hit_sharers;
      cls.hit_owner = hit_owner;
    end else if (|reg_bit) begin
      cls.hit = HIT_REGION;
      cls.hit_state = BST_EM;
      cls.hit_owner = hit_owner;
    end else begin
      cls.hit = HIT_NONE;
    end
  end

endmodule
