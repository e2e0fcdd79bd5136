// Reference directory and tracker stand-in for the lookup testbench

package bzd_lookup_ref_pkg;
  import bzd_pkg::*;

  // One directory entry, block or region format
  typedef struct packed {
    logic region;
    logic [BADDR_W-1:0] base;
    logic em;
    logic [NUM_CORES-1:0] sharers;
    logic [CORE_W-1:0] owner;
    logic [GROUP_BLOCKS-1:0] presence;
  } ref_entry_t;

  // What one decided request must produce
  typedef struct {
    bit stale;
    bit unchanged;
    bit [3:0] stale_type;
    bit demotion;
    bit [1:0] hit;
    bit need_tracker;
    bit [1:0] follow;
    bit [1:0] follow_grant;
    bit [NUM_CORES-1:0] pending;
    bit snp_valid;
    bzd_msg_t snp;
    bit rsp_valid;
    bzd_msg_t rsp;
    bit llc_valid;
    bzd_llc_cmd_t llc;
    bit drop_valid;
    bit [BUF_W-1:0] drop_buf;
    bit need_way;
    int touched[$];
  } outcome_t;

  function automatic ref_entry_t block_entry(bit [BADDR_W-1:0] addr, bit em,
                                             bit [NUM_CORES-1:0] sharers);
    ref_entry_t e = '0;
    e.base = addr;
    e.em = em;
    e.sharers = sharers;
    return e;
  endfunction

  function automatic ref_entry_t region_entry(bit [BADDR_W-1:0] base, bit [CORE_W-1:0] owner,
                                              bit [GROUP_BLOCKS-1:0] presence);
    ref_entry_t e = '0;
    e.region = 1;
    e.base = base;
    e.owner = owner;
    e.presence = presence;
    return e;
  endfunction

  function automatic string entry_text(ref_entry_t e);
    /*verilator no_inline_task*/
    if (e.region) return $sformatf("region %h owner %0d presence %h", e.base, e.owner, e.presence);
    return $sformatf("block %h %s %h", e.base, e.em ? "EM" : "S", e.sharers);
  endfunction

  // Entry as the array stores it, turned back into reference form. The array keeps presence
  // bit i for block i of the region, and the reference places it in the 16-block group.
  function automatic ref_entry_t from_array(bzd_entry_t a, bit [SET_W-1:0] set,
                                            bit [HOME_W-1:0] home, bit [RLOG_W-1:0] rlog, bit hash);
    ref_entry_t e = '0;
    e.region = a.key.fmt;
    e.base   = bzd_unmap(a.key.tag, set, home, rlog, hash);
    if (e.region) begin
      e.owner = bzd_owner(a.body);
      e.presence = bzd_presence(a.body) << e.base[3:0];
    end else begin
      e.em = a.body.state;
      e.sharers = a.body.vec;
    end
    return e;
  endfunction

  class bzd_dir_ref;
    ref_entry_t sets[int][$];
    bit [RLOG_W-1:0] rlog;
    bit hash;
    bit lazy;
    bit [HOME_W-1:0] home;
    int stat_stale;
    int stat_demotion;
    int stat_merge;
    int stat_region_hit;
    int stat_decided;

    function new(bit [HOME_W-1:0] home_id, bit [RLOG_W-1:0] region_log, bit hashed, bit lazy_merge);
      home = home_id;
      rlog = region_log;
      hash = hashed;
      lazy = lazy_merge;
    endfunction

    function bit [SET_W-1:0] set_of(bit [BADDR_W-1:0] addr);
      bzd_amap_t m = bzd_map(addr, rlog, hash);
      return m.set;
    endfunction

    function bit [BADDR_W-1:0] region_base(bit [BADDR_W-1:0] addr);
      return (addr >> rlog) << rlog;
    endfunction

    function bit [GROUP_BLOCKS-1:0] block_bit(bit [BADDR_W-1:0] addr);
      return GROUP_BLOCKS'(1) << addr[3:0];
    endfunction

    function int find_block(int set, bit [BADDR_W-1:0] addr);
      if (!sets.exists(set)) return -1;
      for (int i = 0; i < sets[set].size(); i++)
      if (!sets[set][i].region && sets[set][i].base == addr) return i;
      return -1;
    endfunction

    function int find_region_bit(int set, bit [BADDR_W-1:0] addr);
      if (!sets.exists(set)) return -1;
      for (int i = 0; i < sets[set].size(); i++)
      if (sets[set][i].region && sets[set][i].base == region_base(
              addr
          ) && (sets[set][i].presence & block_bit(
              addr
          )) != 0)
        return i;
      return -1;
    endfunction

    function int find_region_owner(int set, bit [BADDR_W-1:0] addr, bit [CORE_W-1:0] owner);
      if (!sets.exists(set)) return -1;
      for (int i = 0; i < sets[set].size(); i++)
      if (sets[set][i].region && sets[set][i].base == region_base(
              addr
          ) && sets[set][i].owner == owner)
        return i;
      return -1;
    endfunction

    function int find_entry(int set, ref_entry_t e);
      if (!sets.exists(set)) return -1;
      for (int i = 0; i < sets[set].size(); i++) if (sets[set][i] == e) return i;
      return -1;
    endfunction

    function int count(int set);
      return sets.exists(set) ? sets[set].size() : 0;
    endfunction

    function int first_core(bit [NUM_CORES-1:0] cores);
      for (int c = 0; c < NUM_CORES; c++) if (cores[c]) return c;
      return -1;
    endfunction

    function bzd_msg_t message(bzd_opcode_e opcode, bit [NUM_CORES-1:0] targets,
                               bit [BADDR_W-1:0] addr);
      bzd_msg_t m = '0;
      m.opcode = opcode;
      m.targets = targets;
      m.addr = addr;
      return m;
    endfunction

    // Outcome of one request against the current state, from the Requests table
    function outcome_t decide(bzd_req_t req);
      outcome_t o;
      int set = set_of(req.addr);
      int blk = find_block(set, req.addr);
      int region_index = find_region_bit(set, req.addr);
      int own = find_region_owner(set, req.addr, req.src);
      bit [NUM_CORES-1:0] me = NUM_CORES'(1) << req.src;
      bit is_s = 0;
      bit is_owned = 0;
      int owner = -1;
      bzd_opcode_e opcode = bzd_opcode_e'(req.opcode);
      o.stale = 0;
      o.unchanged = 0;
      o.stale_type = '0;
      o.demotion = 0;
      o.need_tracker = 0;
      o.follow = FOLLOW_NONE;
      o.follow_grant = GRANT_NONE;
      o.pending = '0;
      o.snp_valid = 0;
      o.rsp_valid = 0;
      o.llc_valid = 0;
      o.drop_valid = 0;
      o.need_way = 0;
      o.snp = '0;
      o.rsp = '0;
      o.llc = '0;
      o.drop_buf = '0;
      o.hit = HIT_NONE;
      if (blk >= 0) begin
        o.hit = HIT_BLOCK;
        o.touched.push_back(blk);
        if (sets[set][blk].em) begin
          is_owned = 1;
          owner = first_core(sets[set][blk].sharers);
        end else begin
          is_s = 1;
        end
      end else if (region_index >= 0) begin
        o.hit = HIT_REGION;
        o.touched.push_back(region_index);
        is_owned = 1;
        owner = sets[set][region_index].owner;
      end

      // Upgrade from a non-sharer is a stale GetM
      if (opcode == OP_UPGRADE && !(is_s && sets[set][blk].sharers[req.src])) begin
        opcode = OP_GETM;
        o.stale = 1;
        o.stale_type = ELOG_STALE_UPG;
      end

      case (opcode)
        OP_GETS, OP_GETM: begin
          o.need_tracker = 1;
          if (is_owned && owner == req.src) begin
            o.stale = 1;
            o.unchanged = 1;
            if (o.stale_type == '0) o.stale_type = ELOG_STALE_OWNER;
            read_send(o, req, (opcode == OP_GETS) ? GRANT_E : GRANT_M);
          end else if (is_owned) begin
            o.snp_valid = 1;
            o.snp = message((opcode == OP_GETS) ? OP_FWDGETS : OP_FWDGETM, NUM_CORES'(1) << owner,
                            req.addr);
            o.snp.requester = req.src;
            o.snp.txn = req.txn;
            o.follow = FOLLOW_FWD;
            o.follow_grant = (opcode == OP_GETS) ? GRANT_S : GRANT_M;
            o.pending = NUM_CORES'(1) << owner;
            if (opcode == OP_GETS && region_index >= 0) o.demotion = 1;
            if (opcode == OP_GETS) o.need_way = (region_index >= 0);
            else o.need_way = (region_index >= 0) && (own < 0);
            if (opcode == OP_GETM && own >= 0 && own != region_index) o.touched.push_back(own);
          end else if (is_s && opcode == OP_GETS) begin
            read_send(o, req, GRANT_S);
          end else if (is_s) begin
            invalidate_others(o, req, sets[set][blk].sharers & ~me, 0);
          end else begin
            read_send(o, req, (opcode == OP_GETS) ? GRANT_E : GRANT_M);
            o.need_way = (own < 0);
            if (own >= 0) o.touched.push_back(own);
          end
        end
        OP_UPGRADE: begin
          o.need_tracker = 1;
          invalidate_others(o, req, sets[set][blk].sharers & ~me, 1);
        end
        default: begin
          bit match;
          if (opcode == OP_PUTS) match = is_s && sets[set][blk].sharers[req.src];
          else match = is_owned && owner == req.src;
          o.rsp_valid = 1;
          o.rsp = message(OP_PUTACK, me, req.addr);
          o.rsp.txn = req.txn;
          o.stale = !match;
          o.unchanged = !match;
          if (!match) o.stale_type = ELOG_STALE_PUT;
          if (opcode == OP_PUTM && match) begin
            o.llc_valid = 1;
            o.llc.op = LLC_WRITE;
            o.llc.addr = req.addr;
            o.llc.buf_id = req.buf_id;
          end
          if (opcode == OP_PUTM && !match) begin
            o.drop_valid = 1;
            o.drop_buf   = req.buf_id;
          end
        end
      endcase
      return o;
    endfunction

    function void read_send(ref outcome_t o, input bzd_req_t req, input bit [1:0] grant);
      o.llc_valid = 1;
      o.llc.op = LLC_READSEND;
      o.llc.addr = req.addr;
      o.llc.core = req.src;
      o.llc.txn = req.txn;
      o.llc.grant = grant;
    endfunction

    function void invalidate_others(ref outcome_t o, input bzd_req_t req,
                                    input bit [NUM_CORES-1:0] others, input bit upgrade);
      if (others == '0) begin
        if (upgrade) begin
          o.rsp_valid = 1;
          o.rsp = message(OP_GRANTM, NUM_CORES'(1) << req.src, req.addr);
          o.rsp.txn = req.txn;
          o.rsp.grant = GRANT_M;
        end else begin
          read_send(o, req, GRANT_M);
        end
        return;
      end
      o.snp_valid = 1;
      o.snp = message(OP_INV, others, req.addr);
      o.follow = upgrade ? FOLLOW_GRANTM : FOLLOW_READSEND;
      o.follow_grant = GRANT_M;
      o.pending = others;
    endfunction

    // Fold is due when the victim is an EM block whose owner has a region entry here
    function int fold_target(int set, int victim);
      ref_entry_t v = sets[set][victim];
      if (!lazy || rlog == 0 || v.region || !v.em) return -1;
      return find_region_owner(set, v.base, CORE_W'(first_core(v.sharers)));
    endfunction

    // Apply the decided request after any victim has been removed or folded
    function void apply(bzd_req_t req, outcome_t o);
      int set = set_of(req.addr);
      int blk = find_block(set, req.addr);
      int region_index = find_region_bit(set, req.addr);
      int own = find_region_owner(set, req.addr, req.src);
      bit [NUM_CORES-1:0] me = NUM_CORES'(1) << req.src;
      bzd_opcode_e opcode = bzd_opcode_e'(req.opcode);
      stat_decided++;
      if (o.stale) stat_stale++;
      if (o.demotion) stat_demotion++;
      if (o.hit == HIT_REGION) stat_region_hit++;
      if (opcode == OP_UPGRADE && o.stale) opcode = OP_GETM;
      if (o.unchanged) return;
      case (opcode)
        OP_GETS: begin
          if (blk >= 0 && !sets[set][blk].em) begin
            sets[set][blk].sharers |= me;
          end else if (blk >= 0) begin
            sets[set][blk].em = 0;
            sets[set][blk].sharers |= me;
          end else if (region_index >= 0) begin
            bit [NUM_CORES-1:0] pair = me | (NUM_CORES'(1) << sets[set][region_index].owner);
            clear_bit(set, region_index, req.addr);
            sets[set].push_back(block_entry(req.addr, 0, pair));
          end else begin
            make_private(set, req);
          end
        end
        default: begin
          if (blk >= 0 && !sets[set][blk].em) begin
            sets[set][blk].em = 1;
            sets[set][blk].sharers = me;
          end else if (blk >= 0) begin
            sets[set][blk].sharers = '0;
            if (own >= 0) begin
              sets[set][own].presence |= block_bit(req.addr);
              sets[set].delete(blk);
            end else if (rlog == 0) begin
              sets[set][blk].sharers = me;
            end else begin
              sets[set][blk] = region_entry(region_base(req.addr), req.src, block_bit(req.addr));
            end
          end else begin
            if (region_index >= 0) clear_bit(set, region_index, req.addr);
            make_private(set, req);
          end
        end
        OP_PUTS: begin
          sets[set][blk].sharers &= ~me;
          if (sets[set][blk].sharers == '0) sets[set].delete(blk);
        end
        OP_PUTE, OP_PUTM: begin
          if (blk >= 0) sets[set].delete(blk);
          else clear_bit(set, region_index, req.addr);
        end
      endcase
    endfunction

    function void remove(int set, int index);
      sets[set].delete(index);
    endfunction

    function void fold(int set, int target, bit [BADDR_W-1:0] addr);
      sets[set][target].presence |= block_bit(addr);
      stat_merge++;
    endfunction

    function void clear_bit(int set, int index, bit [BADDR_W-1:0] addr);
      sets[set][index].presence &= ~block_bit(addr);
      if (sets[set][index].presence == '0) sets[set].delete(index);
    endfunction

    function void make_private(int set, bzd_req_t req);
      int own = find_region_owner(set, req.addr, req.src);
      if (own >= 0) sets[set][own].presence |= block_bit(req.addr);
      else if (rlog == 0) sets[set].push_back(block_entry(req.addr, 1, NUM_CORES'(1) << req.src));
      else sets[set].push_back(region_entry(region_base(req.addr), req.src, block_bit(req.addr)));
    endfunction

    // Entries that a decision would hold after its own changes, for the way count
    function int count_after(bzd_req_t req, outcome_t o);
      int set = set_of(req.addr);
      int region_index = find_region_bit(set, req.addr);
      int n = count(set);
      bzd_opcode_e opcode = bzd_opcode_e'(req.opcode);
      if (region_index >= 0 && !o.unchanged && (opcode == OP_GETS || opcode == OP_GETM || opcode == OP_UPGRADE) &&
          sets[set][region_index].presence == block_bit(
              req.addr
          ) && sets[set][region_index].owner != req.src)
        n--;
      return n;
    endfunction

  endclass

  // Tracker and retry-queue stand-in that answers the pipeline from its own records
  typedef struct {
    bit active;
    bit [GEN_W-1:0] gen;
    bzd_trk_alloc_t data;
    int alloc_cycle;
    int retire_cycle;
  } stub_tracker_t;

  typedef struct {
    int set;
    bit [NUM_WAYS-1:0] way_mask;
    int alloc_cycle;
    int retire_cycle;
  } stub_history_t;

  typedef struct {
    bit [RQ_W-1:0] id;
    bzd_req_t req;
    bzd_wait_t wait_on;
    bit ready;
    bit in_flight;
  } stub_entry_t;

  class bzd_tracker_stub;
    stub_tracker_t trk[NUM_TRACKERS];
    stub_entry_t rq[$];
    stub_history_t history[$];
    bit [RLOG_W-1:0] rlog;
    int retire_min;
    int retire_max;
    bit hold_all;
    int errors;

    function new();
      foreach (trk[i]) begin
        trk[i].active = 0;
        trk[i].gen = GEN_W'(i * 7);
      end
      retire_min = 5;
      retire_max = 40;
      hold_all = 0;
      errors = 0;
    endfunction

    function void fail(int cycle, string message);
      errors++;
      $error("cycle %0d: tracker stand-in: %s", cycle, message);
    endfunction

    function int free_count();
      int n = 0;
      foreach (trk[i]) if (!trk[i].active) n++;
      return n;
    endfunction

    // Offer the lowest free trackers, slot 0 first
    function void offer(output bit [TRK_W-1:0] tid[2], output bit [GEN_W-1:0] gen[2]);
      int slot = 0;
      tid[0] = '0;
      tid[1] = '0;
      gen[0] = '0;
      gen[1] = '0;
      foreach (trk[i]) begin
        if (!trk[i].active && slot < 2) begin
          tid[slot] = TRK_W'(i);
          gen[slot] = GEN_W'(trk[i].gen + 1);
          slot++;
        end
      end
    endfunction

    function bit same_region(bit [BADDR_W-1:0] a, bit [BADDR_W-1:0] b, bit [RLOG_W-1:0] region_log);
      return (a >> region_log) == (b >> region_log);
    endfunction

    // Search against the current state, older retry entries only for a retried lookup
    function void search(input bit [BADDR_W-1:0] addr, input bit [SET_W-1:0] set,
                         input bit rq_valid, input bit [RQ_W-1:0] rq_id, output bit blk_hit,
                         output bzd_wait_t blk_wait, output bit reg_hit, output bzd_wait_t reg_wait,
                         output bit rq_hit, output bzd_wait_t rq_wait,
                         output bit [NUM_WAYS-1:0] way_lock);
      int own = rq.size();
      blk_hit  = 0;
      reg_hit  = 0;
      rq_hit   = 0;
      blk_wait = '0;
      reg_wait = '0;
      rq_wait  = '0;
      way_lock = '0;
      foreach (trk[i]) begin
        if (!trk[i].active) continue;
        if (trk[i].data.set == set) way_lock |= trk[i].data.way_mask;
        if (!trk[i].data.region_lock && trk[i].data.addr == addr) begin
          blk_hit  = 1;
          blk_wait = '{kind: WAIT_TRACKER, tid: TRK_W'(i), gen: trk[i].gen, set: trk[i].data.set};
        end
        if (trk[i].data.region_lock && same_region(addr, trk[i].data.addr, trk[i].data.rlog)) begin
          reg_hit  = 1;
          reg_wait = '{kind: WAIT_TRACKER, tid: TRK_W'(i), gen: trk[i].gen, set: trk[i].data.set};
        end
      end
      if (rq_valid) foreach (rq[i]) if (rq[i].id == rq_id) own = i;
      for (int i = 0; i < own; i++) begin
        if (same_region(rq[i].req.addr, addr, rlog)) begin
          rq_hit = 1;
          if (rq[i].ready || rq[i].in_flight)
            rq_wait = '{kind: WAIT_NONE, tid: '0, gen: '0, set: '0};
          else rq_wait = rq[i].wait_on;
        end
      end
    endfunction

    function int free_id();
      for (int id = 0; id < RETRY_DEPTH; id++) begin
        bit used = 0;
        foreach (rq[i]) if (rq[i].id == id) used = 1;
        if (!used) return id;
      end
      return -1;
    endfunction

    function int find_id(bit [RQ_W-1:0] id);
      foreach (rq[i]) if (rq[i].id == id) return i;
      return -1;
    endfunction

    function int oldest_ready();
      foreach (rq[i]) if (rq[i].ready && !rq[i].in_flight) return i;
      return -1;
    endfunction

    // A way was locked at some time from cycle `from` up to the cycle before `to`
    function bit locked_between(int set, int way, int from, int to);
      foreach (trk[i])
      if (trk[i].active && trk[i].alloc_cycle < to && trk[i].data.set == set && trk[i].data.way_mask[way])
        return 1;
      foreach (history[i])
      if (history[i].alloc_cycle < to && history[i].retire_cycle >= from && history[i].set == set &&
            history[i].way_mask[way])
        return 1;
      return 0;
    endfunction

    function bit hold_new();
      return rq.size() > 0 && rq[0].wait_on.kind == WAIT_FREE;
    endfunction

    // Retirements of this cycle wake their waiters
    function void retire(int cycle, int id);
      foreach (rq[i]) begin
        if (rq[i].ready || rq[i].in_flight) continue;
        case (rq[i].wait_on.kind)
          WAIT_TRACKER: if (rq[i].wait_on.tid == id) rq[i].ready = 1;
          WAIT_SET: if (rq[i].wait_on.set == trk[id].data.set) rq[i].ready = 1;
          WAIT_FREE: rq[i].ready = 1;
          default: ;
        endcase
      end
      trk[id].active = 0;
      history.push_back('{set: trk[id].data.set, way_mask: trk[id].data.way_mask,
                        alloc_cycle: trk[id].alloc_cycle, retire_cycle: cycle});
      while (history.size() > 0 && history[0].retire_cycle < cycle - 16) void'(history.pop_front());
    endfunction

    function void allocate(int cycle, int id, bit [GEN_W-1:0] gen, bzd_trk_alloc_t data);
      if (trk[id].active) fail(cycle, $sformatf("allocation of active tracker %0d", id));
      if (gen != GEN_W'(trk[id].gen + 1))
        fail(cycle, $sformatf("allocation of tracker %0d with generation %0d", id, gen));
      trk[id].active = 1;
      trk[id].gen = gen;
      trk[id].data = data;
      trk[id].alloc_cycle = cycle;
      trk[id].retire_cycle = hold_all ? 32'h7fff_ffff :
          cycle + retire_min + int'($urandom_range(retire_max - retire_min));
    endfunction

    function void park(int cycle, bzd_req_t req, bzd_wait_t w, bit own, bit [RQ_W-1:0] own_id,
                       bit retiring[NUM_TRACKERS]);
      int index;
      bit set_active = 0;
      if (own) begin
        index = find_id(own_id);
        if (index < 0 || !rq[index].in_flight) begin
          fail(cycle, $sformatf("re-park into retry entry %0d, which is not in flight", own_id));
          return;
        end
        if (rq[index].req != req)
          fail(cycle, $sformatf("re-park of entry %0d changes its request", own_id));
      end else begin
        stub_entry_t e;
        int id = free_id();
        if (id < 0) begin
          fail(cycle, "park into a full retry queue");
          return;
        end
        e.id  = RQ_W'(id);
        e.req = req;
        rq.push_back(e);
        index = rq.size() - 1;
      end
      rq[index].wait_on = w;
      rq[index].in_flight = 0;
      rq[index].ready = 0;
      case (w.kind)
        WAIT_NONE: rq[index].ready = 1;
        WAIT_TRACKER:
        rq[index].ready = !trk[w.tid].active || trk[w.tid].gen != w.gen || retiring[w.tid];
        WAIT_SET: begin
          foreach (trk[i])
          if (trk[i].active && !retiring[i] && trk[i].data.set == w.set) set_active = 1;
          rq[index].ready = !set_active;
        end
        default: foreach (retiring[i]) if (retiring[i]) rq[index].ready = 1;
      endcase
    endfunction

  endclass

endpackage
