// Acknowledgement screening properties

module bzd_tracker_fv_ack
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
  import bzd_tracker_fv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pick_now,
    input logic           [       TRK_W-1:0] tracker_x,
    input logic                              ack_valid,
    input bzd_ack_t                          ack_msg,
    input logic                              ack_early,
    input logic                              ack_ready,
    input logic                              ack_accept,
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [       GEN_W-1:0] gen        [NUM_TRACKERS],
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS],
    input logic           [NUM_TRACKERS-1:0] compack_due,
    input logic                              do_alloc,
    input logic                              do_evict,
    input logic           [       TRK_W-1:0] alloc_tid  [           2],
    input logic                              sent_valid,
    input logic           [       TRK_W-1:0] sent_tid,
    input logic           [       GEN_W-1:0] sent_gen,
    input logic           [      CORE_W-1:0] sent_core,
    input logic           [GROUP_BLOCKS-1:0] sent_mask,
    input logic           [GROUP_BLOCKS-1:0] sent_blocks[NUM_TRACKERS],
    input logic           [   NUM_CORES-1:0] sent_cores [NUM_TRACKERS]
);

  bzd_trk_alloc_t                    entry;
  logic                              live;
  logic                              watched;
  logic                              from_pending_core;
  logic                              from_snooped_core;
  logic                              from_owner;
  logic                              same_block;
  logic                              same_group;
  logic           [GROUP_BLOCKS-1:0] own_block;
  logic                              one_open_block;
  logic           [GROUP_BLOCKS-1:0] reported_blocks;
  logic           [   NUM_CORES-1:0] reported_cores;
  logic           [GROUP_BLOCKS-1:0] open_blocks;
  logic                              awaited;
  logic                              repeated;

  // Acknowledgement kept for the duplicate check
  logic                              kept;
  bzd_ack_t                          kept_ack;

  // Collect the snoop reports of the watched tracker's current use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported_blocks <= '0;
      reported_cores  <= '0;
    end else if ((do_alloc && alloc_tid[0] == tracker_x) ||
                 (do_evict && alloc_tid[1] == tracker_x)) begin
      reported_blocks <= '0;
      reported_cores  <= '0;
    end else if (sent_valid && sent_tid == tracker_x && active[tracker_x] &&
                 gen[tracker_x] == sent_gen) begin
      reported_blocks <= reported_blocks | sent_mask;
      reported_cores  <= reported_cores | (NUM_CORES'(1) << sent_core);
    end
  end

  // Read the addressed tracker
  assign entry = trk[ack_msg.tracker];
  assign live = active[ack_msg.tracker] && gen[ack_msg.tracker] == ack_msg.gen;
  assign watched = ack_msg.tracker == tracker_x;
  assign from_pending_core = entry.pending_cores[ack_msg.src];
  assign from_snooped_core = from_pending_core && reported_cores[ack_msg.src];
  assign from_owner = ack_msg.src == entry.requester;
  assign same_block = ack_msg.addr == entry.addr;
  assign same_group = (ack_msg.addr >> 4) == (entry.addr >> 4);

  // Rebuild the masks that the snoops carried
  always_comb begin
    for (int b = 0; b < GROUP_BLOCKS; b++) begin
      own_block[b]   = (b == int'(entry.addr[3:0]));
    end
  end

  // Take a region victim's block as open once it is pending and its BackInv was reported
  assign open_blocks = entry.pending_blocks & reported_blocks;
  assign one_open_block = (ack_msg.mask != '0) &&
      ((ack_msg.mask & (ack_msg.mask - 1'b1)) == '0) &&
      ((ack_msg.mask & open_blocks) == ack_msg.mask);

  // Decide which messages the tracker awaits, one row per case of the screening table. A
  // tracker awaits a core only once its snoop to that core was reported.
  always_comb begin
    awaited = 1'b0;
    case (ack_msg.opcode)
      OP_INVACK: begin
        case (entry.kind)
          TRK_REQ:
          awaited = entry.follow != FOLLOW_FWD && from_snooped_core && same_block &&
              ack_msg.mask == '0;
          TRK_EVICT_BLOCK:
          awaited = from_snooped_core && same_block &&
              ack_msg.mask == ((reported_blocks != '0) ? own_block : '0);
          TRK_RECOVER:
          awaited = from_snooped_core && same_block && ack_msg.mask == entry.pending_blocks;
          TRK_EVICT_REGION: awaited = from_owner && same_block && one_open_block;
          default: awaited = 1'b0;
        endcase
      end
      OP_FWDACK, OP_FWDDATA: begin
        awaited = entry.kind == TRK_REQ && entry.follow == FOLLOW_FWD && from_snooped_core &&
            same_block;
      end
      OP_WBDATA: begin
        case (entry.kind)
          TRK_EVICT_BLOCK: awaited = from_snooped_core && same_block;
          TRK_RECOVER:
          awaited = from_snooped_core && (entry.region_lock ?
              (same_group && entry.pending_blocks[ack_msg.addr[3:0]]) : same_block);
          TRK_EVICT_REGION:
          awaited = from_owner && same_group && open_blocks[ack_msg.addr[3:0]];
          default: awaited = 1'b0;
        endcase
      end
      OP_COMPACK: awaited = compack_due[ack_msg.tracker] && from_owner && same_block;
      default: awaited = 1'b0;
    endcase
  end

  // Prove the screen for the watched tracker, which can be any: accepted exactly when awaited
  // by a live tracker and not marked early
  always_comb begin
    if (rst_n && watched) begin
      if (ack_accept) assert (ack_valid && ack_ready && !ack_early && live && awaited);
      if (ack_valid && ack_ready && !ack_early && live && awaited) assert (ack_accept);
    end
  end

  // Keep one accepted acknowledgement, and drop it when that use of its tracker ends, since
  // later copies are rejected by the generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept <= 1'b0;
      kept_ack <= '0;
    end else if (!kept) begin
      if (pick_now && ack_accept && ack_msg.opcode inside {OP_INVACK, OP_FWDACK, OP_COMPACK}) begin
        kept <= 1'b1;
        kept_ack <= ack_msg;
      end
    end else if (!(active[kept_ack.tracker] && gen[kept_ack.tracker] == kept_ack.gen)) begin
      kept <= 1'b0;
    end
  end

  // Reject the same acknowledgement when it comes again
  assign repeated = kept && ack_valid && ack_msg.opcode == kept_ack.opcode &&
      ack_msg.src == kept_ack.src && ack_msg.tracker == kept_ack.tracker &&
      ack_msg.gen == kept_ack.gen && ack_msg.addr == kept_ack.addr && ack_msg.mask == kept_ack.mask;

  always_comb begin
    if (rst_n && repeated) assert (!ack_accept);
  end

  // Lemmas: the answered target stays answered while that use of the tracker lasts, every
  // active tracker has a legal kind, lock grain and region size, and the screen holds the
  // watched tracker's reports as collected above
  always_comb begin
    if (rst_n) begin
      assert (sent_blocks[tracker_x] == reported_blocks);
      assert (sent_cores[tracker_x] == reported_cores);
      for (int i = 0; i < NUM_TRACKERS; i++) begin
        if (active[i]) begin
          assert (trk[i].rlog <= RLOG_W'(MAX_RLOG) && trk[i].kind <= 3'(TRK_RECOVER));
          if (trk[i].kind != TRK_RECOVER)
            assert (trk[i].region_lock == (trk[i].kind == TRK_EVICT_REGION));
        end
      end
      if (kept) assert (kept_ack.opcode inside {OP_INVACK, OP_FWDACK, OP_COMPACK});
      if (kept && active[kept_ack.tracker] && gen[kept_ack.tracker] == kept_ack.gen) begin
        case (kept_ack.opcode)
          OP_COMPACK: assert (!compack_due[kept_ack.tracker]);
          OP_FWDACK:  assert (!trk[kept_ack.tracker].pending_cores[kept_ack.src]);
          default: begin
            if (trk[kept_ack.tracker].kind == TRK_EVICT_REGION) begin
              assert ((trk[kept_ack.tracker].pending_blocks & kept_ack.mask) == '0);
            end else begin
              assert (!trk[kept_ack.tracker].pending_cores[kept_ack.src]);
            end
          end
        endcase
      end
    end
  end

endmodule

bind bzd_tracker_fv bzd_tracker_fv_ack u_ack (.*);
