// Tracker and retry-queue reference model

package bzd_tracker_ref_pkg;
  import bzd_pkg::*;

  localparam int NEVER = 32'h7fff_ffff;

  // Latency bounds for steps whose cycle the specification leaves open
  localparam int RETIRE_MAX = 4;
  localparam int WAKE_MIN = 1;
  localparam int WAKE_MAX = 2;
  localparam int FOLLOW_MAX = 8;
  localparam int REJECT_MAX = 3;
  localparam int HOLD_MAX = 2;

  typedef struct {
    bit active;
    bit gen_known;
    bit [GEN_W-1:0] gen;
    bzd_trk_alloc_t data;
    bit compack_seen;
    bit [NUM_CORES-1:0] pending_cores;
    bit [GROUP_BLOCKS-1:0] pending_blocks;
    bit [GROUP_BLOCKS-1:0] sent_blocks;
    bit [NUM_CORES-1:0] sent_cores;
    int count;
    bit follow_owed;
    bit follow_llc;
    bit [1:0] follow_grant;
    int follow_since;
    int zero_events;
    int done_cycle;
    int alloc_cycle;
    int serial;
  } tracker_t;

  typedef struct {
    bzd_req_t req;
    bzd_wait_t wait_on;
    bit id_known;
    bit [RQ_W-1:0] id;
    bit in_flight;
    int ready_min;
    int ready_max;
    int park_cycle;
    int issue_cycle;
  } retry_t;

  typedef struct {
    bit blk_hit;
    bzd_wait_t blk_wait;
    bzd_wait_t blk_waits[$];
    bit reg_hit;
    bzd_wait_t reg_wait;
    bzd_wait_t reg_waits[$];
    bit rq_hit;
    bzd_wait_t rq_waits[$];
    bit [NUM_WAYS-1:0] way_lock;
  } search_t;

  // Everything seen at the tracker's ports in one cycle
  typedef struct {
    int cycle;
    bit [RLOG_W-1:0] rlog;
    bit srch_valid;
    bit [BADDR_W-1:0] srch_addr;
    bit [SET_W-1:0] srch_set;
    bit srch_rq_valid;
    bit [RQ_W-1:0] srch_rq_id;
    bit blk_hit;
    bzd_wait_t blk_wait;
    bit reg_hit;
    bzd_wait_t reg_wait;
    bit rq_hit;
    bzd_wait_t rq_wait;
    bit [NUM_WAYS-1:0] way_lock;
    int free_count;
    bit [TRK_W-1:0] alloc_tid[2];
    bit [GEN_W-1:0] alloc_gen[2];
    bit alloc_valid[2];
    bzd_trk_alloc_t alloc_data[2];
    bit park_valid;
    bzd_req_t park_req;
    bzd_wait_t park_wait;
    bit park_rq_valid;
    bit [RQ_W-1:0] park_rq_id;
    bit done_valid;
    bit [RQ_W-1:0] done_rq_id;
    bit rq_valid;
    bit rq_ready;
    bit [RQ_W-1:0] rq_id;
    bzd_req_t rq_req;
    int rq_free;
    bit rq_hold_new;
    bit rq_pair;
    bit retiring;
    bit ack_valid;
    bit ack_ready;
    bzd_ack_t ack;
    bit ack_early;
    bit ack_accept;
    bit sent_valid;
    bit [TRK_W-1:0] sent_tid;
    bit [GEN_W-1:0] sent_gen;
    bit [CORE_W-1:0] sent_core;
    bit [GROUP_BLOCKS-1:0] sent_mask;
    bit fol_rsp_valid;
    bit fol_rsp_ready;
    bzd_msg_t fol_rsp_msg;
    bit fol_llc_valid;
    bit fol_llc_ready;
    bzd_llc_cmd_t fol_llc_cmd;
    bzd_events_t ev;
    bit log_valid;
    bzd_elog_t log;
    bit idle;
    bit [NUM_TRACKERS-1:0] hold;
    bit pace_valid;
    bit pace_ready;
    bzd_msg_t pace_msg;
  } sample_t;

  typedef struct {
    int cycle;
    bzd_ack_t ack;
  } reject_t;

  class bzd_tracker_ref;
    tracker_t trk[NUM_TRACKERS];

    // Recoveries: the older trackers that each waits for (id and use), the cycle its last one
    // retired, and the cores that its BackInvs reached
    bit [NUM_TRACKERS-1:0] blocker_mask[NUM_TRACKERS];
    int blocker_serial[NUM_TRACKERS][NUM_TRACKERS];
    int release_cycle[NUM_TRACKERS];
    bit [NUM_CORES-1:0] backinv_cores[NUM_TRACKERS];
    retry_t rq[$];
    search_t expect_search[int];
    reject_t reject_log[$];
    reject_t reject_count[$];
    int errors;
    int checks;
    int serial;
    bit last_screen;
    bit verbose;

    // Statistics for the coverage checks
    int stat_allocs;
    int stat_retires;
    int stat_accepted;
    int stat_rejected;
    int stat_follow_llc;
    int stat_follow_rsp;
    int stat_parks;
    int stat_parks_ready;
    int stat_reparks;
    int stat_issues;
    int stat_wait_kind[4];
    int stat_wake_kind[4];
    int stat_blk_hits;
    int stat_reg_hits;
    int stat_rq_hits;
    int stat_rq_full;
    int stat_hold;
    int stat_stale_gen;
    int stat_compack_first;
    int stat_out_of_order;
    int stat_reset_dropped;
    int stat_sent_reports;
    int stat_early_rejected;
    int stat_early_core_rejected;
    int stat_early_request_rejected;
    int stat_marked_rejected;
    int stat_marked_awaited;
    int stat_recoveries;
    int stat_recoveries_held;
    int stat_recover_backinvs;
    int stat_held_cycles;
    int recent_retire_cycle[$];
    int recent_retire_set[$];

    function new();
      reset();
      errors = 0;
      checks = 0;
      serial = 0;
      last_screen = 0;
      verbose = 0;
    endfunction

    function void reset();
      stat_reset_dropped += active_count();
      foreach (trk[i]) begin
        trk[i].active = 0;
        trk[i].gen_known = 1;
        trk[i].gen = '0;
        trk[i].done_cycle = -1;
        trk[i].follow_owed = 0;
      end
      rq.delete();
      recent_retire_cycle.delete();
      recent_retire_set.delete();
      expect_search.delete();
      reject_log.delete();
      reject_count.delete();
    endfunction

    function void fail(int cycle, string message);
      errors++;
      $error("cycle %0d: %s", cycle, message);
      if (errors >= 40) begin
        $display("TEST FAILED: stopped after %0d errors", errors);
        $finish;
      end
    endfunction

    function void check(bit condition, int cycle, string message);
      checks++;
      if (!condition) fail(cycle, message);
    endfunction

    function int active_count();
      int n = 0;
      foreach (trk[i]) if (trk[i].active) n++;
      return n;
    endfunction

    function int popcount16(bit [GROUP_BLOCKS-1:0] value);
      return $countones(value);
    endfunction

    function bit same_region(bit [BADDR_W-1:0] a, bit [BADDR_W-1:0] b, bit [RLOG_W-1:0] rlog);
      return (a >> rlog) == (b >> rlog);
    endfunction

    // First block and size of the blocks that a tracker locks
    function void lock_span(bzd_trk_alloc_t d, output longint first, output longint size);
      size  = d.region_lock ? (longint'(1) << d.rlog) : 1;
      first = longint'(d.addr) - (longint'(d.addr) % size);
    endfunction

    function bit locks_share(bzd_trk_alloc_t a, bzd_trk_alloc_t b);
      longint a_first, a_size, b_first, b_size;
      lock_span(a, a_first, a_size);
      lock_span(b, b_first, b_size);
      return a_first < b_first + b_size && b_first < a_first + a_size;
    endfunction

    // A recovery waits for the trackers that locked one of its blocks before it
    function bit recovery_blocked(int id);
      for (int other = 0; other < NUM_TRACKERS; other++) begin
        if (blocker_mask[id][other] && trk[other].active &&
            trk[other].serial == blocker_serial[id][other])
          return 1;
      end
      return 0;
    endfunction

    function string wait_text(bzd_wait_t w);
      case (w.kind)
        WAIT_TRACKER: return $sformatf("tracker %0d gen %0d", w.tid, w.gen);
        WAIT_SET: return $sformatf("set %0d", w.set);
        WAIT_FREE: return "free";
        default: return "none";
      endcase
    endfunction

    function string ack_text(bzd_ack_t a);
      return $sformatf(
          "op %0d src %0d tracker %0d gen %0d addr %h mask %h sent %0d",
          a.opcode,
          a.src,
          a.tracker,
          a.gen,
          a.addr,
          a.mask,
          a.data_sent
      );
    endfunction

    // Find a retry entry by its request, or by its bound id
    function int find_req(bzd_req_t req);
      foreach (rq[i]) if (rq[i].req == req) return i;
      return -1;
    endfunction

    function int find_id(bit [RQ_W-1:0] id);
      foreach (rq[i]) if (rq[i].id_known && rq[i].id == id) return i;
      return -1;
    endfunction

    // Screen an acknowledgement or data message against the tracker state
    function bit screen(bzd_ack_t a);
      tracker_t t;
      bit address_ok;
      t = trk[a.tracker];
      if (!t.active || !t.gen_known || a.gen != t.gen) return 0;
      address_ok = (a.addr == t.data.addr);
      case (a.opcode)
        OP_COMPACK:
        return t.data.kind == TRK_REQ && t.data.expect_compack && !t.compack_seen && a.src == t.data.requester &&
               address_ok;
        OP_INVACK: begin
          case (t.data.kind)
            TRK_REQ:
            return t.data.follow != FOLLOW_FWD && t.pending_cores[a.src] && t.sent_cores[a.src] &&
                address_ok && a.mask == '0;
            // An S victim's Invs carry no mask and an EM victim's BackInv carries the
            // block's bit, and the InvAck echoes what its core received
            TRK_EVICT_BLOCK:
            return t.pending_cores[a.src] && t.sent_cores[a.src] && address_ok &&
                a.mask == t.sent_blocks;
            TRK_EVICT_REGION:
            return a.src == t.data.requester && address_ok && $countones(
                a.mask
            ) == 1 && (a.mask & t.pending_blocks & t.sent_blocks) != 0;
            // A recovery's InvAck echoes the mask that it was allocated with, which leaves out
            // the blocks of the region that other entries track
            default:
            return t.pending_cores[a.src] && t.sent_cores[a.src] && address_ok &&
                a.mask == t.data.pending_blocks;
          endcase
        end
        OP_FWDACK, OP_FWDDATA:
        return t.data.kind == TRK_REQ && t.data.follow == FOLLOW_FWD && t.pending_cores[a.src] &&
            t.sent_cores[a.src] && address_ok;
        OP_WBDATA: begin
          case (t.data.kind)
            TRK_EVICT_BLOCK: return t.pending_cores[a.src] && t.sent_cores[a.src] && address_ok;
            TRK_EVICT_REGION:
            return a.src == t.data.requester && bzd_group_base(
                a.addr
            ) == bzd_group_base(
                t.data.addr
            ) && t.pending_blocks[a.addr[3:0]] && t.sent_blocks[a.addr[3:0]];
            // Any block of the recovery mask, written back or not, and no other block of the region
            TRK_RECOVER:
            return t.pending_cores[a.src] && t.sent_cores[a.src] && (t.data.region_lock ?
                bzd_group_base(a.addr) == bzd_group_base(t.data.addr) &&
                t.data.pending_blocks[a.addr[3:0]] : address_ok);
            default: return 0;
          endcase
        end
        default: return 0;
      endcase
    endfunction

    // Answer from a pending target whose snoop has not left
    function bit early(bzd_ack_t a);
      tracker_t t = trk[a.tracker];
      bit [3:0] block = a.addr[3:0];
      if (!t.active || a.gen != t.gen) return 0;
      if (t.data.kind == TRK_REQ) begin
        if (!(a.opcode inside {OP_INVACK, OP_FWDACK, OP_FWDDATA})) return 0;
        return t.pending_cores[a.src] && !t.sent_cores[a.src];
      end
      if (a.opcode != OP_INVACK && a.opcode != OP_WBDATA) return 0;
      if (t.data.kind != TRK_EVICT_REGION) return t.pending_cores[a.src] && !t.sent_cores[a.src];
      if (a.opcode == OP_INVACK) return (a.mask & t.pending_blocks & ~t.sent_blocks) != 0;
      return t.pending_blocks[block] && !t.sent_blocks[block];
    endfunction

    // Apply an accepted acknowledgement
    function void apply_ack(int cycle, bzd_ack_t a);
      int id = a.tracker;
      if (a.opcode == OP_COMPACK) begin
        trk[id].compack_seen = 1;
        if (trk[id].count != 0) stat_compack_first++;
      end else if (a.opcode == OP_INVACK || a.opcode == OP_FWDACK) begin
        if (trk[id].data.kind == TRK_EVICT_REGION) trk[id].pending_blocks &= ~a.mask;
        else trk[id].pending_cores[a.src] = 0;
        trk[id].count--;
        if (trk[id].count == 0) begin
          trk[id].zero_events++;
          case (trk[id].data.follow)
            FOLLOW_READSEND: owe_follow(id, cycle, 1);
            FOLLOW_GRANTM: owe_follow(id, cycle, 0);
            FOLLOW_FWD: if (a.opcode == OP_FWDACK && !a.data_sent) owe_follow(id, cycle, 1);
            default: ;
          endcase
        end
      end
      update_done(id, cycle);
    endfunction

    function void owe_follow(int id, int cycle, bit llc);
      trk[id].follow_owed  = 1;
      trk[id].follow_llc   = llc;
      trk[id].follow_grant = llc ? trk[id].data.grant : GRANT_M;
      trk[id].follow_since = cycle;
    endfunction

    function void update_done(int id, int cycle);
      if (trk[id].done_cycle >= 0) return;
      if (trk[id].count == 0 && !trk[id].follow_owed && (!trk[id].data.expect_compack || trk[id].compack_seen))
        trk[id].done_cycle = cycle;
    endfunction

    // Check a follow-up on one port against the trackers that owe one
    function int match_follow(int cycle, bit llc, bzd_msg_t msg, bzd_llc_cmd_t cmd);
      int id;
      tracker_t t;
      id = llc ? cmd.tracker : msg.tracker;
      t  = trk[id];
      if (!t.active || !t.follow_owed || t.follow_llc != llc) begin
        fail(cycle, $sformatf(
             "%s follow-up from tracker %0d, which owes none on that port",
             llc ? "ReadSend" : "GrantM",
             id
             ));
        return -1;
      end
      if (llc) begin
        check(
            cmd.op == LLC_READSEND && cmd.addr == t.data.addr && cmd.core == t.data.requester &&
              cmd.txn == t.data.txn && cmd.grant == t.follow_grant && cmd.gen == t.gen,
            cycle, $sformatf(
            "ReadSend of tracker %0d: op %0d addr %h core %0d txn %0d grant %0d gen %0d, expected addr %h core %0d txn %0d grant %0d gen %0d",
            id,
            cmd.op,
            cmd.addr,
            cmd.core,
            cmd.txn,
            cmd.grant,
            cmd.gen,
            t.data.addr,
            t.data.requester,
            t.data.txn,
            t.follow_grant,
            t.gen
            ));
      end else begin
        check(
            msg.opcode == OP_GRANTM && msg.addr == t.data.addr && msg.txn == t.data.txn &&
              msg.grant == GRANT_M && msg.gen == t.gen &&
              (msg.targets == (NUM_CORES'(1) << t.data.requester) ||
               (msg.targets == '0 && msg.requester == t.data.requester)),
            cycle, $sformatf(
            "GrantM of tracker %0d: op %0d addr %h targets %h requester %0d txn %0d grant %0d gen %0d, expected addr %h core %0d txn %0d gen %0d",
            id,
            msg.opcode,
            msg.addr,
            msg.targets,
            msg.requester,
            msg.txn,
            msg.grant,
            msg.gen,
            t.data.addr,
            t.data.requester,
            t.data.txn,
            t.gen
            ));
      end
      return id;
    endfunction

    // Wait condition satisfied at once at a park in this cycle
    function void park_readiness(int cycle, int index, bit retiring[NUM_TRACKERS],
                                 int free_at_park);
      bzd_wait_t w = rq[index].wait_on;
      bit any_retiring = 0;
      bit set_active = 0;
      bit set_retiring = 0;
      rq[index].ready_min = NEVER;
      rq[index].ready_max = NEVER;
      foreach (retiring[i]) if (retiring[i]) any_retiring = 1;
      case (w.kind)
        WAIT_NONE: begin
          rq[index].ready_min = cycle;
          rq[index].ready_max = cycle;
        end
        WAIT_TRACKER: begin
          if (!trk[w.tid].active || trk[w.tid].gen != w.gen || retiring[w.tid]) begin
            rq[index].ready_min = cycle;
            rq[index].ready_max = cycle;
          end
        end
        WAIT_SET: begin
          foreach (trk[i]) begin
            if (trk[i].active && trk[i].data.set == w.set) begin
              if (retiring[i]) set_retiring = 1;
              else set_active = 1;
            end
          end
          foreach (recent_retire_set[i]) if (recent_retire_set[i] == w.set) set_retiring = 1;
          if (!set_active) begin
            rq[index].ready_min = cycle;
            rq[index].ready_max = cycle;
          end else if (set_retiring) begin
            rq[index].ready_min = cycle;
          end
        end
        default: begin
          if (free_at_park >= 2) begin
            rq[index].ready_min = cycle;
            rq[index].ready_max = cycle;
          end else if (recent_retire_set.size() > 0) begin
            rq[index].ready_min = cycle;
          end
        end
      endcase
      if (rq[index].ready_max == cycle) stat_parks_ready++;
    endfunction

    // Wake the entries that a retirement releases
    function void wake(int cycle, int id);
      foreach (rq[i]) begin
        bit hit;
        if (rq[i].in_flight || rq[i].ready_max != NEVER) continue;
        case (rq[i].wait_on.kind)
          WAIT_TRACKER: hit = (rq[i].wait_on.tid == id);
          WAIT_SET: hit = (rq[i].wait_on.set == trk[id].data.set);
          WAIT_FREE: hit = 1;
          default: hit = 0;
        endcase
        if (hit) begin
          if (rq[i].ready_min == NEVER) rq[i].ready_min = cycle;
          rq[i].ready_max = cycle;
          stat_wake_kind[rq[i].wait_on.kind]++;
        end
      end
    endfunction

    // Expected search result against the state of the S2 cycle
    function search_t search(bit [BADDR_W-1:0] addr, bit [SET_W-1:0] set, bit rq_valid,
                             bit [RQ_W-1:0] rq_id, bit [RLOG_W-1:0] rlog);
      search_t s;
      int own;
      s.blk_hit  = 0;
      s.reg_hit  = 0;
      s.rq_hit   = 0;
      s.way_lock = '0;
      s.blk_wait = '0;
      s.reg_wait = '0;
      foreach (trk[i]) begin
        if (!trk[i].active) continue;
        if (trk[i].data.set == set) s.way_lock |= trk[i].data.way_mask;
        if (!trk[i].data.region_lock && trk[i].data.addr == addr) begin
          s.blk_hit = 1;
          s.blk_wait.kind = WAIT_TRACKER;
          s.blk_wait.tid = TRK_W'(i);
          s.blk_wait.gen = trk[i].gen;
          s.blk_wait.set = trk[i].data.set;
          s.blk_waits.push_back(s.blk_wait);
        end
        if (trk[i].data.region_lock && same_region(addr, trk[i].data.addr, trk[i].data.rlog)) begin
          s.reg_hit = 1;
          s.reg_wait.kind = WAIT_TRACKER;
          s.reg_wait.tid = TRK_W'(i);
          s.reg_wait.gen = trk[i].gen;
          s.reg_wait.set = trk[i].data.set;
          s.reg_waits.push_back(s.reg_wait);
        end
      end
      own = rq.size();
      if (rq_valid) begin
        own = find_id(rq_id);
        if (own < 0) own = rq.size();
      end
      for (int i = 0; i < own; i++) begin
        if (same_region(rq[i].req.addr, addr, rlog)) begin
          s.rq_hit = 1;
          s.rq_waits.delete();
          if (!rq[i].in_flight) s.rq_waits.push_back(rq[i].wait_on);
          if (rq[i].in_flight || rq[i].ready_min != NEVER)
            s.rq_waits.push_back('{kind: WAIT_NONE, tid: '0, gen: '0, set: '0});
        end
      end
      return s;
    endfunction

    function bit wait_equal(bzd_wait_t a, bzd_wait_t b);
      if (a.kind != b.kind) return 0;
      if (a.kind == WAIT_TRACKER) return a.tid == b.tid && a.gen == b.gen;
      if (a.kind == WAIT_SET) return a.set == b.set;
      return 1;
    endfunction

    // Process one cycle. The sample of the next cycle gives the free count after it.
    function void step(sample_t s, int next_free_count);
      bit retiring[NUM_TRACKERS];
      int allocs;
      int retired;
      int candidates[$];
      int c = s.cycle;

      // Check the pool offers
      check(s.free_count == NUM_TRACKERS - active_count(), c, $sformatf(
            "free_count %0d, expected %0d", s.free_count, NUM_TRACKERS - active_count()));
      for (int slot = 0; slot < 2; slot++) begin
        if (s.free_count > slot) begin
          int id = s.alloc_tid[slot];
          check(!trk[id].active, c, $sformatf("alloc_tid[%0d] %0d is an active tracker", slot, id));
          if (trk[id].gen_known)
            check(s.alloc_gen[slot] == GEN_W'(trk[id].gen + 1), c, $sformatf(
                  "alloc_gen[%0d] %0d for tracker %0d, expected %0d",
                  slot,
                  s.alloc_gen[slot],
                  id,
                  GEN_W'(trk[id].gen + 1)
                  ));
        end
      end
      if (s.free_count >= 2)
        check(s.alloc_tid[0] != s.alloc_tid[1], c, $sformatf(
              "both slots offer tracker %0d", s.alloc_tid[0]));
      begin
        int lowest[$];
        foreach (trk[i]) if (!trk[i].active && lowest.size() < 2) lowest.push_back(i);
        for (int slot = 0; slot < lowest.size(); slot++)
        check(s.alloc_tid[slot] == lowest[slot], c, $sformatf(
              "alloc_tid[%0d] %0d, the lowest free ids are %p", slot, s.alloc_tid[slot], lowest));
      end

      // Check the retry queue state
      check(s.rq_free == RETRY_DEPTH - rq.size(), c, $sformatf(
            "rq_free %0d, expected %0d", s.rq_free, RETRY_DEPTH - rq.size()));
      if (rq.size() == RETRY_DEPTH) stat_rq_full++;
      check_issue(s);
      check_hold(s);
      check_recovery_hold(s);
      check_pace(s);

      // Check the search result of the lookup two cycles back
      if (expect_search.exists(c)) check_search(s, expect_search[c]);
      if (expect_search.exists(c - 8)) expect_search.delete(c - 8);

      // Screen the acknowledgement of this cycle
      // An answer that response in took no later than its snoop's flit is never awaited
      if (s.ack_valid && s.ack_ready) begin
        bit awaited = screen(s.ack);
        bit pass = awaited && !s.ack_early;
        last_screen = pass;
        if (s.ack_early) begin
          stat_marked_rejected++;
          if (awaited) stat_marked_awaited++;
        end
        if (verbose)
          $display(
              "cycle %0d: ack %s early %0d accept %0d, model %0d", c, ack_text(s.ack), s.ack_early,
              s.ack_accept, pass
          );
        check(s.ack_accept == pass, c, $sformatf(
              "accept %0d, expected %0d for %s early %0d", s.ack_accept, pass, ack_text(s.ack),
              s.ack_early));
        if (pass) begin
          stat_accepted++;
          apply_ack(c, s.ack);
        end else begin
          reject_t r;
          r.cycle = c;
          r.ack   = s.ack;
          reject_log.push_back(r);
          reject_count.push_back(r);
          stat_rejected++;
          if (trk[s.ack.tracker].gen_known && s.ack.gen != trk[s.ack.tracker].gen) stat_stale_gen++;
          if (early(s.ack)) begin
            stat_early_rejected++;
            if (trk[s.ack.tracker].data.kind == TRK_REQ) stat_early_request_rejected++;
            else if (trk[s.ack.tracker].data.kind != TRK_EVICT_REGION) stat_early_core_rejected++;
          end
        end
      end

      // Count a snoop report for acknowledgements from the next cycle on
      if (s.sent_valid) begin
        stat_sent_reports++;
        if (trk[s.sent_tid].active && trk[s.sent_tid].gen == s.sent_gen) begin
          trk[s.sent_tid].sent_blocks |= s.sent_mask;
          trk[s.sent_tid].sent_cores[s.sent_core] = 1;
        end
      end

      // Check the follow-ups of this cycle
      if (s.fol_llc_valid) begin
        int id = match_follow(c, 1, s.fol_rsp_msg, s.fol_llc_cmd);
        if (id >= 0 && s.fol_llc_ready) begin
          trk[id].follow_owed = 0;
          stat_follow_llc++;
          update_done(id, c);
        end
      end
      if (s.fol_rsp_valid) begin
        int id = match_follow(c, 0, s.fol_rsp_msg, s.fol_llc_cmd);
        if (id >= 0 && s.fol_rsp_ready) begin
          trk[id].follow_owed = 0;
          stat_follow_rsp++;
          update_done(id, c);
        end
      end
      foreach (trk[i]) begin
        if (trk[i].active && trk[i].follow_owed && c - trk[i].follow_since > FOLLOW_MAX &&
            !(trk[i].follow_llc ? s.fol_llc_valid : s.fol_rsp_valid))
          fail(c, $sformatf(
               "tracker %0d owes a %s since cycle %0d and has not offered it",
               i,
               trk[i].follow_llc ? "ReadSend" : "GrantM",
               trk[i].follow_since
               ));
      end

      // Infer the retirements of this cycle from the free count
      allocs  = int'(s.alloc_valid[0]) + int'(s.alloc_valid[1]);
      retired = next_free_count - s.free_count + allocs;
      foreach (trk[i]) begin
        retiring[i] = 0;
        if (trk[i].active && trk[i].done_cycle >= 0) candidates.push_back(i);
      end
      candidates.sort() with (trk[item].done_cycle * NUM_TRACKERS + item);
      if (retired < 0 || retired > candidates.size()) begin
        fail(c, $sformatf(
             "free count goes %0d to %0d with %0d allocations, but %0d trackers can retire",
             s.free_count,
             next_free_count,
             allocs,
             candidates.size()
             ));
        retired = (retired < 0) ? 0 : candidates.size();
      end
      for (int i = 0; i < retired; i++) retiring[candidates[i]] = 1;
      check(s.retiring == (retired > 0), c, $sformatf(
            "retiring %0d with %0d trackers retiring in the cycle", s.retiring, retired));
      check(retired <= 1, c, $sformatf("%0d trackers retire in one cycle", retired));
      foreach (candidates[i]) begin
        int id = candidates[i];
        if (!retiring[id] && c - trk[id].done_cycle >= RETIRE_MAX)
          fail(c, $sformatf(
               "tracker %0d finished in cycle %0d and has not retired", id, trk[id].done_cycle));
      end
      foreach (retiring[i]) begin
        if (!retiring[i]) continue;
        check(trk[i].done_cycle < c, c, $sformatf(
              "tracker %0d retires in cycle %0d, the cycle of its last message", i, c));
        check(trk[i].zero_events == 1 || (trk[i].data.count == 0 && trk[i].zero_events == 0), c,
              $sformatf(
              "tracker %0d retires with its count reaching zero %0d times", i, trk[i].zero_events));
        stat_retires++;
      end
      foreach (retiring[i])
      if (retiring[i] && verbose) $display("cycle %0d: tracker %0d retires", c, i);
      while (recent_retire_cycle.size() > 0 && recent_retire_cycle[0] < c - 3) begin
        void'(recent_retire_cycle.pop_front());
        void'(recent_retire_set.pop_front());
      end
      foreach (retiring[i]) begin
        if (retiring[i]) begin
          recent_retire_cycle.push_back(c);
          recent_retire_set.push_back(trk[i].data.set);
        end
      end
      foreach (retiring[i]) if (retiring[i]) wake(c, i);
      foreach (retiring[i]) if (retiring[i]) trk[i].active = 0;
      foreach (trk[i]) begin
        if (trk[i].active && trk[i].data.kind == TRK_RECOVER && release_cycle[i] == NEVER &&
            !recovery_blocked(i))
          release_cycle[i] = c;
      end

      // Apply the allocations, slot 0 before slot 1
      if (s.alloc_valid[1]) check(s.alloc_valid[0], c, "slot 1 allocated without slot 0");
      for (int slot = 0; slot < 2; slot++) begin
        if (!s.alloc_valid[slot]) continue;
        allocate(c, s.alloc_tid[slot], s.alloc_gen[slot], s.alloc_data[slot]);
      end

      // Apply the park, completion and issue
      if (s.park_valid) park(s, retiring);
      if (s.done_valid) begin
        int index = find_id(s.done_rq_id);
        if (index < 0 || !rq[index].in_flight)
          fail(c, $sformatf("done for retry entry %0d, not in flight", s.done_rq_id));
        else rq.delete(index);
      end
      if (s.rq_valid && s.rq_ready) begin
        int index = find_id(s.rq_id);
        if (index >= 0) begin
          rq[index].in_flight   = 1;
          rq[index].issue_cycle = c;
          stat_issues++;
        end
      end

      // Record the expected result of this cycle's search
      if (s.srch_valid)
        expect_search[c+2] = search(s.srch_addr, s.srch_set, s.srch_rq_valid, s.srch_rq_id, s.rlog);

      check_events(s);
    endfunction

    function void allocate(int c, int id, bit [GEN_W-1:0] gen, bzd_trk_alloc_t data);
      if (trk[id].active) begin
        fail(c, $sformatf("allocation of active tracker %0d", id));
        return;
      end
      if (trk[id].gen_known)
        check(gen == GEN_W'(trk[id].gen + 1), c, $sformatf(
              "tracker %0d generation %0d, expected %0d", id, gen, GEN_W'(trk[id].gen + 1)));
      if (verbose)
        $display(
            "cycle %0d: allocate tracker %0d gen %0d kind %0d addr %h count %0d follow %0d",
            c,
            id,
            gen,
            data.kind,
            data.addr,
            data.count,
            data.follow
        );
      trk[id].active = 1;
      trk[id].gen_known = 1;
      trk[id].gen = gen;
      trk[id].data = data;
      trk[id].compack_seen = 0;
      trk[id].pending_cores = data.pending_cores;
      trk[id].pending_blocks = data.pending_blocks;
      trk[id].sent_blocks = '0;
      trk[id].sent_cores = '0;
      trk[id].count = data.count;
      trk[id].follow_owed = 0;
      trk[id].zero_events = 0;
      trk[id].done_cycle = -1;
      trk[id].alloc_cycle = c;
      trk[id].serial = serial++;
      blocker_mask[id] = '0;
      backinv_cores[id] = '0;
      release_cycle[id] = NEVER;
      if (data.kind == TRK_RECOVER) begin
        for (int i = 0; i < NUM_TRACKERS; i++) begin
          if (i != id && trk[i].active && locks_share(trk[i].data, data)) begin
            blocker_mask[id][i] = 1'b1;
            blocker_serial[id][i] = trk[i].serial;
          end
        end
        if (blocker_mask[id] == '0) release_cycle[id] = c;
        else stat_recoveries_held++;
        stat_recoveries++;
      end
      stat_allocs++;
      if (data.count == 0 && data.follow == FOLLOW_READSEND) owe_follow(id, c, 1);
      if (data.count == 0 && data.follow == FOLLOW_GRANTM) owe_follow(id, c, 0);
      update_done(id, c);
    endfunction

    function void park(sample_t s, bit retiring[NUM_TRACKERS]);
      int c = s.cycle;
      int index;
      stat_wait_kind[s.park_wait.kind]++;
      if (s.park_rq_valid) begin
        index = find_id(s.park_rq_id);
        if (index < 0 || !rq[index].in_flight) begin
          fail(c, $sformatf("re-park into retry entry %0d, which is not in flight", s.park_rq_id));
          return;
        end
        rq[index].req = s.park_req;
        stat_reparks++;
      end else begin
        retry_t entry;
        if (rq.size() >= RETRY_DEPTH) begin
          fail(c, "park into a full retry queue");
          return;
        end
        entry.req = s.park_req;
        entry.id_known = 0;
        entry.id = '0;
        entry.park_cycle = c;
        rq.push_back(entry);
        index = rq.size() - 1;
      end
      if (verbose)
        $display(
            "cycle %0d: park addr %h wait %s own %0d",
            c,
            s.park_req.addr,
            wait_text(
                s.park_wait
            ),
            s.park_rq_valid
        );
      rq[index].in_flight = 0;
      rq[index].park_cycle = c;
      rq[index].wait_on = s.park_wait;
      park_readiness(c, index, retiring, s.free_count);
      stat_parks++;
    endfunction

    // The shown entry is ready and no older entry is surely ready
    function void check_issue(sample_t s);
      int c = s.cycle;
      int shown = -1;
      if (s.rq_valid) begin
        shown = find_req(s.rq_req);
        if (shown < 0) begin
          fail(c, $sformatf("rq_valid shows request %h, which is not parked", s.rq_req));
          return;
        end
        if (rq[shown].in_flight)
          fail(c, $sformatf("rq_valid shows entry %0d again while it is in flight", s.rq_id));
        if (rq[shown].ready_min == NEVER || rq[shown].ready_min > c - WAKE_MIN)
          fail(c, $sformatf(
               "retry entry of addr %h (wait %s) shown before its wait ended",
               rq[shown].req.addr,
               wait_text(
                   rq[shown].wait_on
               )
               ));
        else if (rq[shown].ready_max == NEVER || rq[shown].ready_max > rq[shown].ready_min)
          rq[shown].ready_max = rq[shown].ready_min;
        check(s.rq_pair == (rq[shown].wait_on.kind == WAIT_FREE), c, $sformatf(
              "rq_pair %0d for an entry that waited on %s", s.rq_pair, wait_text(rq[shown].wait_on)
              ));
        if (rq[shown].id_known) begin
          check(rq[shown].id == s.rq_id, c, $sformatf(
                "retry entry id %0d, expected %0d", s.rq_id, rq[shown].id));
        end else begin
          int other = find_id(s.rq_id);
          check(other < 0, c, $sformatf("retry entry id %0d given to two parked requests", s.rq_id
                ));
          rq[shown].id_known = 1;
          rq[shown].id = s.rq_id;
        end
      end
      for (int i = 0; i < ((shown < 0) ? rq.size() : shown); i++) begin
        if (!rq[i].in_flight && rq[i].ready_max <= c - WAKE_MAX) begin
          fail(c, $sformatf(
               "retry entry of addr %h ready since cycle %0d is not issued (%s)",
               rq[i].req.addr,
               rq[i].ready_max,
               (shown < 0) ? "rq_valid low" : "a younger entry is shown"
               ));
          rq[i].ready_max = c;
        end
      end
      for (int i = 0; i < shown; i++) begin
        if (!rq[i].in_flight) begin
          stat_out_of_order++;
          break;
        end
      end
    endfunction

    function void check_hold(sample_t s);
      int c = s.cycle;
      bit any_free_wait = 0;
      foreach (rq[i]) if (rq[i].wait_on.kind == WAIT_FREE) any_free_wait = 1;
      if (rq.size() > 0 && !rq[0].in_flight && rq[0].wait_on.kind == WAIT_FREE && rq[0].ready_min == NEVER &&
          c - rq[0].park_cycle >= 2) begin
        check(s.rq_hold_new, c, "rq_hold_new low while the oldest entry waits for free trackers");
        stat_hold++;
      end
      if (!any_free_wait)
        check(!s.rq_hold_new, c, "rq_hold_new high with no entry waiting for free trackers");
    endfunction

    // A recovery is held while an older lock on its blocks is active, and released a few
    // cycles after the last one retires
    function void check_recovery_hold(sample_t s);
      int c = s.cycle;
      foreach (trk[i]) begin
        if (!trk[i].active || trk[i].data.kind != TRK_RECOVER || trk[i].alloc_cycle >= c) continue;
        if (recovery_blocked(i)) begin
          check(s.hold[i], c, $sformatf("recovery %0d not held while an older lock is active", i));
          stat_held_cycles++;
        end else if (c >= release_cycle[i] + HOLD_MAX) begin
          check(!s.hold[i], c, $sformatf(
                "recovery %0d still held %0d cycles after its last older lock retired",
                i,
                c - release_cycle[i]
                ));
        end
      end
    endfunction

    // A recovery BackInv goes to one core once, with the tracker's address and mask, and
    // only after every older lock on its blocks has retired
    function void check_pace(sample_t s);
      int c = s.cycle;
      int id;
      bit [GROUP_BLOCKS-1:0] mask;
      if (!(s.pace_valid && s.pace_ready)) return;
      id = s.pace_msg.tracker;
      if (!trk[id].active || trk[id].data.kind != TRK_RECOVER || trk[id].gen != s.pace_msg.gen) begin
        fail(c, $sformatf("BackInv of tracker %0d gen %0d, which is no live recovery", id,
                          s.pace_msg.gen));
        return;
      end
      mask = trk[id].data.pending_blocks;
      check(!recovery_blocked(id), c, $sformatf(
            "recovery %0d sends a BackInv while an older lock on its blocks is active", id));
      check(c - trk[id].alloc_cycle >= 511, c, $sformatf(
            "recovery %0d offers a BackInv %0d cycles after its allocation, before the 512-cycle delay",
            id, c - trk[id].alloc_cycle));
      check(s.pace_msg.opcode == OP_BACKINV && s.pace_msg.dir_inv && s.pace_msg.addr == trk[id].data.addr &&
              s.pace_msg.mask == mask && $onehot(s.pace_msg.targets), c, $sformatf(
            "recovery %0d BackInv op %0d addr %h mask %h targets %h, expected addr %h mask %h",
            id,
            s.pace_msg.opcode,
            s.pace_msg.addr,
            s.pace_msg.mask,
            s.pace_msg.targets,
            trk[id].data.addr,
            mask
            ));
      check((s.pace_msg.targets & backinv_cores[id]) == '0, c, $sformatf(
            "recovery %0d sends a second BackInv to a core", id));
      backinv_cores[id] |= s.pace_msg.targets;
      stat_recover_backinvs++;
    endfunction

    function void check_search(sample_t s, search_t e);
      int c = s.cycle;
      bit found = 0;
      check(s.blk_hit == e.blk_hit, c, $sformatf("blk_hit %0d, expected %0d", s.blk_hit, e.blk_hit
            ));
      // A recovery can lock blocks that older trackers lock too, and any of them may be named
      if (s.blk_hit && e.blk_hit) begin
        found = 0;
        foreach (e.blk_waits[i]) if (wait_equal(s.blk_wait, e.blk_waits[i])) found = 1;
        check(found, c, $sformatf(
              "blk_wait %s names none of the %0d block locks, such as %s",
              wait_text(s.blk_wait), e.blk_waits.size(), wait_text(e.blk_wait)));
      end
      check(s.reg_hit == e.reg_hit, c, $sformatf("reg_hit %0d, expected %0d", s.reg_hit, e.reg_hit
            ));
      if (s.reg_hit && e.reg_hit) begin
        found = 0;
        foreach (e.reg_waits[i]) if (wait_equal(s.reg_wait, e.reg_waits[i])) found = 1;
        check(found, c, $sformatf(
              "reg_wait %s names none of the %0d region locks, such as %s",
              wait_text(s.reg_wait), e.reg_waits.size(), wait_text(e.reg_wait)));
      end
      check(s.rq_hit == e.rq_hit, c, $sformatf("rq_hit %0d, expected %0d", s.rq_hit, e.rq_hit));
      found = 0;
      if (s.rq_hit && e.rq_hit) begin
        foreach (e.rq_waits[i]) if (wait_equal(s.rq_wait, e.rq_waits[i])) found = 1;
        check(found, c, $sformatf(
              "rq_wait %s is neither the youngest older entry's wait nor WAIT_NONE for a ready one",
              wait_text(
                  s.rq_wait
              )
              ));
      end
      check(s.way_lock == e.way_lock, c, $sformatf(
            "way_lock %h, expected %h", s.way_lock, e.way_lock));
      if (e.blk_hit) stat_blk_hits++;
      if (e.reg_hit) stat_reg_hits++;
      if (e.rq_hit) stat_rq_hits++;
    endfunction

    // Rejected acknowledgements are counted and logged within a few cycles, in order
    function void check_events(sample_t s);
      int c = s.cycle;
      check(
          s.ev.lookup == 0 && s.ev.region_hit == 0 && s.ev.demotion == 0 && s.ev.merge == 0 &&
            s.ev.dir_inv == 0 && s.ev.stale == 0 && s.ev.corrected == 0 && s.ev.uncorrectable == 0,
          c, $sformatf("tracker counts events of another unit: %h", s.ev));
      for (int n = 0; n < int'(s.ev.rejected); n++) begin
        if (reject_count.size() == 0) fail(c, "rejected event with no rejected acknowledgement");
        else void'(reject_count.pop_front());
      end
      if (s.log_valid) begin
        if (reject_log.size() == 0) begin
          fail(c, $sformatf(
               "error log record type %0d with no rejected acknowledgement", s.log.etype));
        end else begin
          reject_t r = reject_log.pop_front();
          check(
              s.log.etype == ELOG_ACK && s.log.source == NODE_W'(r.ack.src) && s.log.addr == r.ack.addr,
              c, $sformatf(
              "error log type %0d source %0d addr %h, expected type 6 source %0d addr %h",
              s.log.etype,
              s.log.source,
              s.log.addr,
              r.ack.src,
              r.ack.addr
              ));
        end
      end
      if (reject_count.size() > 0 && c - reject_count[0].cycle > REJECT_MAX) begin
        fail(c, $sformatf(
             "rejected %s in cycle %0d was not counted",
             ack_text(
                 reject_count[0].ack
             ),
             reject_count[0].cycle
             ));
        void'(reject_count.pop_front());
      end
      if (reject_log.size() > 0 && c - reject_log[0].cycle > REJECT_MAX) begin
        fail(c, $sformatf(
             "rejected %s in cycle %0d was not logged",
             ack_text(
                 reject_log[0].ack
             ),
             reject_log[0].cycle
             ));
        void'(reject_log.pop_front());
      end
    endfunction

    function void dump(int cycle);
      $display("cycle %0d: %0d active trackers, %0d retry entries", cycle, active_count(),
               rq.size());
      foreach (rq[i])
      $display(
          "  entry %0d: id %0d/%0d addr %h wait %s in_flight %0d ready %0d..%0d parked %0d",
          i,
          rq[i].id_known,
          rq[i].id,
          rq[i].req.addr,
          wait_text(
              rq[i].wait_on
          ),
          rq[i].in_flight,
          rq[i].ready_min,
          rq[i].ready_max,
          rq[i].park_cycle
      );
    endfunction

    // Model view for the stimulus: locks of a block or region
    function bit block_locked(bit [BADDR_W-1:0] addr, bit [RLOG_W-1:0] rlog);
      foreach (trk[i]) begin
        if (!trk[i].active) continue;
        if (!trk[i].data.region_lock && trk[i].data.addr == addr) return 1;
        if (trk[i].data.region_lock && same_region(addr, trk[i].data.addr, trk[i].data.rlog))
          return 1;
      end
      return 0;
    endfunction

    function bit region_touched(bit [BADDR_W-1:0] addr, bit [RLOG_W-1:0] rlog);
      foreach (trk[i]) if (trk[i].active && same_region(addr, trk[i].data.addr, rlog)) return 1;
      return 0;
    endfunction

    function bit retry_entry_ready(bzd_req_t req);
      int index = find_req(req);
      return index >= 0 && rq[index].ready_max != NEVER;
    endfunction

  endclass

endpackage
