// Victim choice, fold and eviction build

module bzd_evict
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bzd_ctl_if.evict ctl,
    bzd_victim_if.evict vic,
    bzd_recover_if.evict rcv,
    bzd_msg_if.source pace,
    bzd_event_if.source ev
);

  localparam int unsigned TREE_NODES = 2 * NUM_WAYS - 1;
  localparam int unsigned FIRST_LEAF = NUM_WAYS - 1;

  // S3 fold candidates
  logic fold_enable;
  logic [TAG_W-1:0] upper_mask;
  logic [NUM_WAYS-1:0] pre_block_em;
  logic [NUM_WAYS-1:0] pre_region;
  logic [CORE_W-1:0] pre_block_owner[NUM_WAYS];
  logic [CORE_W-1:0] pre_region_owner[NUM_WAYS];
  logic [NUM_WAYS-1:0] fold_match[NUM_WAYS];
  logic [NUM_WAYS-1:0] fold_ok;
  logic [WAY_W-1:0] fold_way[NUM_WAYS];

  // S4 way choice
  logic [NUM_WAYS-1:0] eligible;
  logic [TREE_NODES-1:0] subtree_eligible;
  logic has_free;
  logic [WAY_W-1:0] first_free;
  logic [FIRST_LEAF-1:0] node_right;
  logic [NUM_WAYS-1:0] victim_bit;
  logic [NUM_WAYS-1:0] fold_allowed;
  logic [WAY_W-1:0] plru_way;
  logic [WAY_W-1:0] fold_target;

  // S5 eviction build
  bzd_entry_t victim;
  logic victim_block;
  logic victim_region;
  logic victim_em;
  logic [CORE_W-1:0] region_owner;
  logic [GROUP_BLOCKS-1:0] region_size_mask;
  logic [GROUP_BLOCKS-1:0] presence;
  logic [GROUP_BLOCKS-1:0] region_blocks;
  logic [GROUP_BLOCKS-1:0] block_bit;
  logic [GROUP_BLOCKS-1:0] capture_blocks;

  // Index of the single set bit of a sharer vector
  function automatic logic [CORE_W-1:0] core_index(input logic [NUM_CORES-1:0] vec);
    logic [CORE_W-1:0] index;
    index = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      index = index | ({CORE_W{vec[c]}} & CORE_W'(c));
    end
    return index;
  endfunction

  function automatic logic [PENDING_W-1:0] count_cores(input logic [NUM_CORES-1:0] vec);
    logic [PENDING_W-1:0] count;
    count = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      count = count + PENDING_W'(vec[c]);
    end
    return count;
  endfunction

  function automatic logic [PENDING_W-1:0] count_blocks(input logic [GROUP_BLOCKS-1:0] vec);
    logic [PENDING_W-1:0] count;
    count = '0;
    for (int b = 0; b < GROUP_BLOCKS; b++) begin
      count = count + PENDING_W'(vec[b]);
    end
    return count;
  endfunction

  // Classify each way read at S3
  assign fold_enable = ctl.lazy && (ctl.rlog != '0);
  assign upper_mask  = {TAG_W{1'b1}} << ctl.rlog;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      pre_block_em[w] = vic.pre_entry[w].key.valid && (vic.pre_entry[w].key.fmt == FMT_BLOCK) &&
          (vic.pre_entry[w].body.state == BST_EM);
      pre_region[w] = vic.pre_entry[w].key.valid && (vic.pre_entry[w].key.fmt == FMT_REGION);
      pre_block_owner[w] = core_index(bzd_sharers(vic.pre_entry[w].body));
      pre_region_owner[w] = bzd_owner(vic.pre_entry[w].body);
    end
  end

  // Find the owner's region entry for each owned block, lowest way first
  always_comb begin
    for (int v = 0; v < NUM_WAYS; v++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        fold_match[v][w] = fold_enable && pre_block_em[v] && pre_region[w] &&
            (pre_region_owner[w] == pre_block_owner[v]) &&
            (((vic.pre_entry[v].key.tag ^ vic.pre_entry[w].key.tag) & upper_mask) == '0);
      end
      fold_ok[v]  = fold_match[v] != '0;
      fold_way[v] = bzd_way_index(bzd_lowest_way(fold_match[v]));
    end
  end

  assign vic.pre_fold_ok = fold_ok;
  assign vic.pre_fold_way = fold_way;

  // Mark subtrees of the pseudo-LRU tree that hold an eligible way
  assign eligible = vic.ch_valid & ~vic.ch_locked & ~vic.ch_touched;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      subtree_eligible[FIRST_LEAF+w] = eligible[w];
    end
    for (int n = FIRST_LEAF - 1; n >= 0; n--) begin
      subtree_eligible[n] = subtree_eligible[2*n+1] || subtree_eligible[2*n+2];
    end
  end

  // Turn every node toward a side that holds an eligible way, all nodes at once
  always_comb begin
    for (int n = 0; n < FIRST_LEAF; n++) begin
      if (vic.ch_plru[n]) node_right[n] = subtree_eligible[2*n+2];
      else node_right[n] = !subtree_eligible[2*n+1];
    end
  end

  // Mark the way that every node on its path turns toward
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      int unsigned node;
      logic [WAY_W-1:0] way;
      way = WAY_W'(w);
      node = 0;
      victim_bit[w] = 1'b1;
      for (int level = WAY_W - 1; level >= 0; level--) begin
        if (node_right[node] != way[level]) victim_bit[w] = 1'b0;
        node = 2 * node + 1 + int'(way[level]);
      end
    end
  end

  // Decide each way's fold beside the walk, so the victim only selects
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      fold_allowed[w] = vic.ch_fold_ok[w] && !vic.ch_locked[vic.ch_fold_way[w]] &&
          !vic.ch_touched[vic.ch_fold_way[w]];
    end
  end

  always_comb begin
    plru_way = '0;
    fold_target = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      plru_way = plru_way | ({WAY_W{victim_bit[w]}} & WAY_W'(w));
      fold_target = fold_target | ({WAY_W{victim_bit[w]}} & vic.ch_fold_way[w]);
    end
  end

  // Take the first invalid way before any victim
  assign has_free = (vic.ch_valid != '1);

  assign first_free = bzd_way_index(bzd_lowest_way(~vic.ch_valid));

  assign vic.ch_found = vic.ch_need && (has_free || subtree_eligible[0]);
  assign vic.ch_evict = vic.ch_need && !has_free && subtree_eligible[0];
  assign vic.ch_fold = vic.ch_evict && ((victim_bit & fold_allowed) != '0);
  assign vic.ch_fold_way_out = vic.ch_fold ? fold_target : '0;

  always_comb begin
    if (!vic.ch_need) vic.ch_way = '0;
    else if (has_free) vic.ch_way = first_free;
    else vic.ch_way = plru_way;
  end

  // Place the victim's blocks at its address
  assign victim = vic.bl_victim;
  assign victim_block = victim.key.valid && (victim.key.fmt == FMT_BLOCK);
  assign victim_region = victim.key.valid && (victim.key.fmt == FMT_REGION);
  assign victim_em = victim_block && (victim.body.state == BST_EM);

  assign region_owner = bzd_owner(victim.body);
  assign region_size_mask = GROUP_BLOCKS'((17'd1 << (5'd1 << ctl.rlog)) - 17'd1);
  assign presence = bzd_presence(victim.body) & region_size_mask;
  assign region_blocks = presence << vic.bl_addr[3:0];
  assign block_bit = GROUP_BLOCKS'(1) << vic.bl_addr[3:0];

  // Tracker of the eviction
  always_comb begin
    vic.bl_alloc = '0;
    vic.bl_alloc.set = vic.bl_set;
    vic.bl_alloc.addr = vic.bl_addr;
    vic.bl_alloc.rlog = ctl.rlog;
    vic.bl_alloc.follow = FOLLOW_NONE;
    if (vic.bl_recover) begin
      vic.bl_alloc.kind = TRK_RECOVER;
      vic.bl_alloc.region_lock = victim_region;
      vic.bl_alloc.pending_cores = '1;
      vic.bl_alloc.pending_blocks = vic.bl_recover_mask;
      vic.bl_alloc.count = PENDING_W'(NUM_CORES);
    end else if (victim_region) begin
      vic.bl_alloc.kind = TRK_EVICT_REGION;
      vic.bl_alloc.region_lock = 1'b1;
      vic.bl_alloc.requester = region_owner;
      vic.bl_alloc.pending_cores = NUM_CORES'(1) << region_owner;
      vic.bl_alloc.pending_blocks = region_blocks;
      vic.bl_alloc.count = count_blocks(presence);
    end else begin
      vic.bl_alloc.kind = TRK_EVICT_BLOCK;
      vic.bl_alloc.pending_cores = bzd_sharers(victim.body);
      if (victim_em) begin
        vic.bl_alloc.requester = core_index(bzd_sharers(victim.body));
        vic.bl_alloc.count = PENDING_W'(1);
      end else begin
        vic.bl_alloc.count = count_cores(bzd_sharers(victim.body));
      end
    end
  end

  // Inv to every sharer, or one BackInv to the owner
  always_comb begin
    vic.bl_snp = '0;
    vic.bl_snp.opcode = victim_em ? OP_BACKINV : OP_INV;
    vic.bl_snp.targets = bzd_sharers(victim.body);
    vic.bl_snp.tracker = vic.bl_tid;
    vic.bl_snp.gen = vic.bl_gen;
    vic.bl_snp.addr = vic.bl_addr;
    vic.bl_snp.mask = victim_em ? block_bit : '0;
    vic.bl_snp.dir_inv = 1'b1;
  end

  assign vic.bl_snp_valid = victim_block && !vic.bl_recover;

  // Region victims and recoveries leave through the pacer
  assign capture_blocks = vic.bl_recover ? vic.bl_recover_mask : region_blocks;

  bzd_evict_pacer u_pacer (
      .clk(clk),
      .rst_n(rst_n),
      .interval(ctl.pace),
      .capture_valid(vic.bl_commit && (victim_region || vic.bl_recover)),
      .capture_recover(vic.bl_recover),
      .capture_tid(vic.bl_tid),
      .capture_gen(vic.bl_gen),
      .capture_owner(region_owner),
      .capture_addr(vic.bl_addr),
      .capture_blocks(capture_blocks),
      .hold(rcv.hold),
      .pace(pace)
  );

  // Flush walk, started only while request in is stopped
  bzd_evict_flush u_flush (
      .clk(clk),
      .rst_n(rst_n),
      .start(ctl.req_stop && ctl.walk_start),
      .done(ctl.walk_done),
      .flush_valid(vic.flush_valid),
      .flush_set(vic.flush_set),
      .flush_take(vic.flush_take),
      .report_valid(vic.report_valid),
      .report_set(vic.report_set),
      .report_result(vic.report_result)
  );

  // Evictions count their invalidations at the snoop port
  assign ev.ev = '0;
  assign ev.log_valid = 1'b0;
  assign ev.log = '0;
  assign ev.log_second = 1'b0;

endmodule
