// Acknowledgement screening

module bzd_tracker_screen
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Response-in events
    input  logic     ack_valid,
    input  bzd_ack_t ack,
    input  logic     ack_early,
    output logic     ack_ready,
    output logic     ack_accept,

    // Tracker state
    input logic           [NUM_TRACKERS-1:0] active,
    input logic           [       GEN_W-1:0] gen        [NUM_TRACKERS],
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS],
    input logic           [NUM_TRACKERS-1:0] compack_due,

    // Allocation at S5
    input logic             alloc_valid[2],
    input logic [TRK_W-1:0] alloc_tid  [2],

    // Snoops sent on snoop out
    input logic                    sent_valid,
    input logic [       TRK_W-1:0] sent_tracker,
    input logic [       GEN_W-1:0] sent_gen,
    input logic [      CORE_W-1:0] sent_core,
    input logic [GROUP_BLOCKS-1:0] sent_mask,

    // Update of the addressed tracker
    output logic                    update_valid,
    output logic [       TRK_W-1:0] update_tid,
    output logic                    update_core_clear,
    output logic [      CORE_W-1:0] update_core,
    output logic                    update_block_clear,
    output logic [GROUP_BLOCKS-1:0] update_block_mask,
    output logic                    update_count,
    output logic                    update_compack,
    output logic                    update_fwdack,
    output logic                    update_data_sent,

    // Rejections
    output bzd_events_t ev,
    output logic        log_valid,
    output bzd_elog_t   log
);

  bzd_trk_kind_e                    entry_kind;
  logic          [     BADDR_W-1:0] entry_addr;
  logic                             entry_region_lock;
  logic                             entry_backinv;
  bzd_opcode_e                      screen_opcode;
  logic          [      CORE_W-1:0] entry_requester;
  bzd_follow_e                      entry_follow;
  logic          [   NUM_CORES-1:0] entry_cores;
  logic          [GROUP_BLOCKS-1:0] entry_blocks;
  logic                             entry_live;
  logic                             core_pending;
  logic                             is_owner;
  logic                             is_request;
  logic                             is_forward;
  logic                             is_region_victim;
  logic                             addr_block;
  logic                             addr_group;
  logic          [GROUP_BLOCKS-1:0] own_bit;
  logic          [GROUP_BLOCKS-1:0] entry_recover_mask;
  logic                             mask_as_sent;
  logic                             mask_one_open;
  logic                             wb_block_open;
  logic                             recover_block;
  logic                             take_invack;
  logic                             take_region_invack;
  logic                             take_forward;
  logic                             take_wbdata;
  logic                             take_region_wbdata;
  logic                             take_compack;
  logic                             valid_in;
  logic                             reject;
  logic                             sent_live;
  logic          [GROUP_BLOCKS-1:0] sent_blocks        [NUM_TRACKERS];
  logic          [GROUP_BLOCKS-1:0] open_blocks        [NUM_TRACKERS];
  logic          [   NUM_CORES-1:0] sent_cores         [NUM_TRACKERS];
  logic          [   NUM_CORES-1:0] open_cores         [NUM_TRACKERS];
  logic          [   NUM_CORES-1:0] sent_core_bit;
  logic          [NUM_TRACKERS-1:0] backinv_sent;

  // Hold ready low until the first cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) ack_ready <= 1'b0;
    else ack_ready <= 1'b1;
  end

  assign valid_in  = ack_valid && ack_ready;

  // Record the snoops that have left for each tracker's current use
  assign sent_live = sent_valid && active[sent_tracker] && (gen[sent_tracker] == sent_gen);
  assign sent_core_bit = NUM_CORES'(1) << sent_core;

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : gen_sent
    logic alloc_hit;

    assign alloc_hit = (alloc_valid[0] && (alloc_tid[0] == TRK_W'(t))) ||
        (alloc_valid[1] && (alloc_tid[1] == TRK_W'(t)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent_blocks[t] <= '0;
        sent_cores[t]  <= '0;
      end else if (alloc_hit) begin
        sent_blocks[t] <= '0;
        sent_cores[t]  <= '0;
      end else if (sent_live && (sent_tracker == TRK_W'(t))) begin
        sent_blocks[t] <= sent_blocks[t] | sent_mask;
        sent_cores[t]  <= sent_cores[t] | sent_core_bit;
      end
    end

    // Mask before the tracker mux, so the screen path gains no gate. A core's answer counts
    // only once the snoop that this use of the tracker sent to it has left.
    assign open_blocks[t] = trk[t].pending_blocks & sent_blocks[t];
    assign open_cores[t] = trk[t].pending_cores & sent_cores[t];

    // A block victim in EM sends a BackInv with the block's bit, one in S sends Invs
    assign backinv_sent[t] = (sent_blocks[t] != '0);
  end

  // Read the addressed tracker
  assign entry_kind = bzd_trk_kind_e'(trk[ack.tracker].kind);
  assign entry_addr = trk[ack.tracker].addr;
  assign entry_region_lock = trk[ack.tracker].region_lock;
  assign entry_backinv = backinv_sent[ack.tracker];
  assign entry_requester = trk[ack.tracker].requester;
  assign entry_follow = bzd_follow_e'(trk[ack.tracker].follow);
  assign entry_cores = open_cores[ack.tracker];
  assign entry_blocks = open_blocks[ack.tracker];
  assign entry_live = active[ack.tracker] && (gen[ack.tracker] == ack.gen);
  assign core_pending = entry_cores[ack.src];
  assign is_owner = (ack.src == entry_requester);
  assign is_request = (entry_kind == TRK_REQ);
  assign is_forward = is_request && (entry_follow == FOLLOW_FWD);
  assign is_region_victim = (entry_kind == TRK_EVICT_REGION);

  // Compare addresses
  assign addr_group = (ack.addr[BADDR_W-1:BLOCK_INDEX_W] == entry_addr[BADDR_W-1:BLOCK_INDEX_W]);
  assign addr_block = (ack.addr == entry_addr);

  // Rebuild the mask that the snoop carried
  assign own_bit = GROUP_BLOCKS'(1) << entry_addr[BLOCK_INDEX_W-1:0];
  assign entry_recover_mask = trk[ack.tracker].pending_blocks;

  always_comb begin
    case (entry_kind)
      TRK_EVICT_BLOCK: mask_as_sent = (ack.mask == (entry_backinv ? own_bit : '0));
      TRK_RECOVER: mask_as_sent = (ack.mask == entry_recover_mask);
      default: mask_as_sent = (ack.mask == '0);
    endcase
  end

  assign mask_one_open = (ack.mask != '0) && ((ack.mask & (ack.mask - 1'b1)) == '0) &&
      ((ack.mask & ~entry_blocks) == '0);
  assign wb_block_open = entry_blocks[ack.addr[BLOCK_INDEX_W-1:0]];
  assign recover_block = entry_recover_mask[ack.addr[BLOCK_INDEX_W-1:0]];

  // Screen each message type
  assign take_invack = !is_region_victim && !is_forward && core_pending && addr_block && mask_as_sent;
  assign take_region_invack = is_region_victim && is_owner && addr_block && mask_one_open;
  assign take_forward = is_forward && core_pending && addr_block;
  // A region recovery takes WbData only for the blocks of its mask, which leaves out the blocks
  // that other entries track
  assign take_wbdata = !is_request && !is_region_victim && core_pending &&
      (entry_region_lock ? addr_group && recover_block : addr_block);
  assign take_region_wbdata = is_region_victim && is_owner && addr_group && wb_block_open;
  assign take_compack = compack_due[ack.tracker] && is_owner && addr_block;

  // Decode an early answer as a message that no tracker awaits. The bit comes from a flip-flop
  // of the event queue and joins the opcode ahead of the tracker mux, so the screen path gains
  // no gate.
  assign screen_opcode = ack_early ? OP_NONE : bzd_opcode_e'(ack.opcode);

  always_comb begin
    update_core_clear  = 1'b0;
    update_block_clear = 1'b0;
    update_count       = 1'b0;
    update_compack     = 1'b0;
    update_fwdack      = 1'b0;
    ack_accept         = 1'b0;
    case (screen_opcode)
      OP_INVACK: begin
        ack_accept         = take_invack || take_region_invack;
        update_core_clear  = take_invack;
        update_block_clear = take_region_invack;
        update_count       = 1'b1;
      end
      OP_FWDACK: begin
        ack_accept        = take_forward;
        update_core_clear = 1'b1;
        update_count      = 1'b1;
        update_fwdack     = 1'b1;
      end
      OP_FWDDATA: ack_accept = take_forward;
      OP_WBDATA:  ack_accept = take_wbdata || take_region_wbdata;
      OP_COMPACK: begin
        ack_accept     = take_compack;
        update_compack = 1'b1;
      end
      default:    ack_accept = 1'b0;
    endcase
    ack_accept = ack_accept && valid_in && entry_live;
  end

  assign update_valid = ack_accept;
  assign update_tid = ack.tracker;
  assign update_core = ack.src;
  assign update_block_mask = ack.mask;
  assign update_data_sent = ack.data_sent;

  // Count and log rejected messages
  assign reject = valid_in && !ack_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev        <= '0;
      log_valid <= 1'b0;
      log       <= '0;
    end else begin
      ev.rejected <= {1'b0, reject};
      log_valid   <= reject;
      if (reject) log <= '{etype: ELOG_ACK, source: NODE_W'(ack.src), addr: ack.addr, default: '0};
    end
  end

endmodule
