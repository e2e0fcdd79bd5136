// Brazos-DIR shared definitions

package bzd_pkg;

  // Build sizes, full size unless a reduced build defines them
`ifdef BZD_NUM_CORES
  localparam int unsigned NUM_CORES = `BZD_NUM_CORES;
`else
  localparam int unsigned NUM_CORES = 128;
`endif
`ifdef BZD_NUM_TRACKERS
  localparam int unsigned NUM_TRACKERS = `BZD_NUM_TRACKERS;
`else
  localparam int unsigned NUM_TRACKERS = 64;
`endif
`ifdef BZD_NUM_SETS
  localparam int unsigned NUM_SETS = `BZD_NUM_SETS;
`else
  localparam int unsigned NUM_SETS = 1024;
`endif
`ifdef BZD_RETRY_DEPTH
  localparam int unsigned RETRY_DEPTH = `BZD_RETRY_DEPTH;
`else
  localparam int unsigned RETRY_DEPTH = 32;
`endif

  // Fixed by the mesh flit format at every size
  localparam int unsigned NODE_W = 8;
  localparam int unsigned FLIT_TRK_W = 6;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned TXN_W = 8;
  localparam int unsigned FLIT_W = 128;
  localparam int unsigned PADDR_W = 48;
  localparam int unsigned BLOCK_OFFSET_W = 6;
  localparam int unsigned BADDR_W = PADDR_W - BLOCK_OFFSET_W;
  localparam int unsigned BLOCK_BITS = 512;
  localparam int unsigned DATA_FLITS = 4;
  localparam int unsigned GROUP_BLOCKS = 16;

  // Fixed array organization
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned RLOG_W = 3;
  localparam int unsigned MAX_RLOG = 4;

  // Derived widths. One slice sits in every tile, so the home field is as wide as a core id.
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned HOME_W = CORE_W;
  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned WAY_W = $clog2(NUM_WAYS);
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned ROWS_PER_BANK = NUM_SETS / NUM_BANKS;
  localparam int unsigned ROW_W = SET_W - BANK_W;
  localparam int unsigned TAG_W = BADDR_W - HOME_W - SET_W;
  localparam int unsigned TRK_W = $clog2(NUM_TRACKERS);
  localparam int unsigned TRK_CNT_W = $clog2(NUM_TRACKERS + 1);
  localparam int unsigned RQ_W = $clog2(RETRY_DEPTH);
  localparam int unsigned RQ_CNT_W = $clog2(RETRY_DEPTH + 1);
  localparam int unsigned PLRU_W = NUM_WAYS - 1;
  localparam int unsigned PENDING_MAX = (NUM_CORES > GROUP_BLOCKS) ? NUM_CORES : GROUP_BLOCKS;
  localparam int unsigned PENDING_W = $clog2(PENDING_MAX + 1);
  localparam int unsigned ERR_CODE_W = 4;

  // Data buffers: request pool (PutM) and response pool (FwdData, WbData)
  localparam int unsigned REQ_BUFS = 8;
  localparam int unsigned RSP_BUFS = 8;
  localparam int unsigned BUF_W = 4;

  // Egress decision queues, reserved by the issue hold
  localparam int unsigned SNP_DEC_DEPTH = 16;
  localparam int unsigned RSP_DEC_DEPTH = 8;
  localparam int unsigned LLC_DEC_DEPTH = 8;
  localparam int unsigned EGQ_CNT_W = 5;
  localparam int unsigned SNP_SLOTS_PER_LOOKUP = 2;

  // Array write buffer, in write records shared by the four banks
  localparam int unsigned WB_DEPTH = 16;
  localparam int unsigned WB_CNT_W = $clog2(WB_DEPTH + 1);

  // Pipeline
  localparam int unsigned PIPE_STAGES = 5;
  localparam int unsigned PACE_W = 8;
  localparam int unsigned PACE_RESET = 8;
  localparam int unsigned CNT_W = 32;

  // Body vector: a full sharer vector, or a region's presence bits above its owner id
  localparam int unsigned REGION_BODY_W = GROUP_BLOCKS + CORE_W;
  localparam int unsigned BODY_VEC_W = (NUM_CORES > REGION_BODY_W) ? NUM_CORES : REGION_BODY_W;

  // ECC codeword widths
  localparam int unsigned KEY_DATA_W = 1 + 1 + TAG_W;
  localparam int unsigned KEY_CODE_W = bzd_secded_pkg::bzd_secded_width(KEY_DATA_W);
  localparam int unsigned BODY_DATA_W = 1 + BODY_VEC_W;
  localparam int unsigned BODY_CODE_W = bzd_secded_pkg::bzd_secded_width(BODY_DATA_W);
  localparam int unsigned WAY_WORD_W = 256;

  // Way word layout: two copies of the key codeword, then the body codeword
  localparam int unsigned KEY_A_LSB = 0;
  localparam int unsigned KEY_B_LSB = KEY_CODE_W;
  localparam int unsigned BODY_LSB = 2 * KEY_CODE_W;

  // Opcodes
  typedef enum logic [4:0] {
    OP_NONE    = 5'd0,
    OP_GETS    = 5'd1,
    OP_GETM    = 5'd2,
    OP_UPGRADE = 5'd3,
    OP_PUTS    = 5'd4,
    OP_PUTE    = 5'd5,
    OP_PUTM    = 5'd6,
    OP_INV     = 5'd8,
    OP_FWDGETS = 5'd9,
    OP_FWDGETM = 5'd10,
    OP_BACKINV = 5'd11,
    OP_INVACK  = 5'd16,
    OP_FWDACK  = 5'd17,
    OP_FWDDATA = 5'd18,
    OP_WBDATA  = 5'd19,
    OP_COMPACK = 5'd20,
    OP_GRANTM  = 5'd24,
    OP_PUTACK  = 5'd25,
    OP_ERROR   = 5'd26,
    OP_DATA    = 5'd28
  } bzd_opcode_e;

  typedef enum logic [2:0] {
    CLASS_RESERVED = 3'd0,
    CLASS_REQUEST  = 3'd1,
    CLASS_SNOOP    = 3'd2,
    CLASS_RSP_IN   = 3'd3,
    CLASS_RSP_OUT  = 3'd4,
    CLASS_DATA     = 3'd5
  } bzd_msg_class_e;

  typedef enum logic [1:0] {
    GRANT_NONE = 2'd0,
    GRANT_S    = 2'd1,
    GRANT_E    = 2'd2,
    GRANT_M    = 2'd3
  } bzd_grant_e;

  typedef enum logic [ERR_CODE_W-1:0] {
    ERRC_NONE      = 4'd0,
    ERRC_RESERVED  = 4'd1,
    ERRC_CLASS     = 4'd2,
    ERRC_HOME      = 4'd3,
    ERRC_MALFORMED = 4'd4
  } bzd_err_code_e;

  // Mesh flit header, bit 0 is the opcode's LSB
  typedef struct packed {
    logic [11:0] reserved;
    logic [ERR_CODE_W-1:0] err_code;
    logic data_sent;
    logic [GROUP_BLOCKS-1:0] mask;
    logic [1:0] grant;
    logic [BADDR_W-1:0] addr;
    logic [GEN_W-1:0] gen;
    logic [FLIT_TRK_W-1:0] tracker;
    logic [TXN_W-1:0] txn;
    logic [NODE_W-1:0] requester;
    logic [NODE_W-1:0] dst;
    logic [NODE_W-1:0] src;
    logic [4:0] opcode;
  } bzd_hdr_t;

  // LLC port commands
  typedef enum logic [1:0] {
    LLC_NONE      = 2'd0,
    LLC_READSEND  = 2'd1,
    LLC_WRITE     = 2'd2,
    LLC_FLUSH     = 2'd3
  } bzd_llc_op_e;

  typedef enum logic [1:0] {
    LLCR_NONE       = 2'd0,
    LLCR_WRITE_DONE = 2'd1,
    LLCR_FLUSH_DONE = 2'd2
  } bzd_llc_rsp_e;

  // Entry formats
  typedef enum logic {
    FMT_BLOCK  = 1'b0,
    FMT_REGION = 1'b1
  } bzd_fmt_e;

  typedef enum logic {
    BST_S  = 1'b0,
    BST_EM = 1'b1
  } bzd_bstate_e;

  typedef struct packed {
    logic valid;
    logic fmt;
    logic [TAG_W-1:0] tag;
  } bzd_key_t;

  // Block body: {state, sharers}. Region body: {0, presence above the owner id}.
  typedef struct packed {
    logic state;
    logic [BODY_VEC_W-1:0] vec;
  } bzd_body_t;

  typedef struct packed {
    bzd_key_t key;
    bzd_body_t body;
  } bzd_entry_t;

  typedef enum logic [1:0] {
    ECC_OK      = 2'd0,
    ECC_CORR    = 2'd1,
    ECC_UE_BODY = 2'd2,
    ECC_UE_KEY  = 2'd3
  } bzd_ecc_e;

  // Requests as they travel from ingress through the pipeline and the retry queue
  typedef struct packed {
    logic [4:0] opcode;
    logic [CORE_W-1:0] src;
    logic [TXN_W-1:0] txn;
    logic [BADDR_W-1:0] addr;
    logic [BUF_W-1:0] buf_id;
  } bzd_req_t;

  // Tracker kinds and follow-ups
  typedef enum logic [2:0] {
    TRK_REQ          = 3'd0,
    TRK_EVICT_BLOCK  = 3'd1,
    TRK_EVICT_REGION = 3'd2,
    TRK_RECOVER      = 3'd3
  } bzd_trk_kind_e;

  typedef enum logic [1:0] {
    FOLLOW_NONE     = 2'd0,
    FOLLOW_READSEND = 2'd1,
    FOLLOW_GRANTM   = 2'd2,
    FOLLOW_FWD      = 2'd3
  } bzd_follow_e;

  typedef struct packed {
    logic [2:0] kind;
    logic [BADDR_W-1:0] addr;
    logic region_lock;
    logic [RLOG_W-1:0] rlog;
    logic [SET_W-1:0] set;
    logic [NUM_WAYS-1:0] way_mask;
    logic [CORE_W-1:0] requester;
    logic [TXN_W-1:0] txn;
    logic [1:0] grant;
    logic [1:0] follow;
    logic expect_compack;
    logic [NUM_CORES-1:0] pending_cores;
    logic [GROUP_BLOCKS-1:0] pending_blocks;
    logic [PENDING_W-1:0] count;
  } bzd_trk_alloc_t;

  // Outcome of one flush walk step at S4
  typedef enum logic [1:0] {
    FLUSH_EVICTED = 2'd0,
    FLUSH_EMPTY   = 2'd1,
    FLUSH_RETRY   = 2'd2
  } bzd_flush_result_e;

  // Decision table (S4): what the lookup found and what the protocol decides
  typedef enum logic [1:0] {
    HIT_NONE   = 2'd0,
    HIT_BLOCK  = 2'd1,
    HIT_REGION = 2'd2
  } bzd_hit_e;

  typedef enum logic [2:0] {
    HACT_KEEP           = 3'd0,
    HACT_ADD_SHARER     = 3'd1,
    HACT_REMOVE_SHARER  = 3'd2,
    HACT_TO_EM          = 3'd3,
    HACT_TO_S_PAIR      = 3'd4,
    HACT_INVALIDATE     = 3'd5,
    HACT_CLEAR_BIT      = 3'd6,
    HACT_REPLACE_PRIVATE = 3'd7
  } bzd_hit_action_e;

  typedef enum logic [1:0] {
    NACT_NONE    = 2'd0,
    NACT_EXTEND  = 2'd1,
    NACT_PRIVATE = 2'd2,
    NACT_S_PAIR  = 2'd3
  } bzd_new_action_e;

  typedef struct packed {
    logic [4:0] opcode;
    logic [CORE_W-1:0] requester;
    logic [1:0] hit;
    logic hit_state;
    logic [NUM_CORES-1:0] hit_sharers;
    logic [CORE_W-1:0] hit_owner;
    logic own_region;
    logic [RLOG_W-1:0] rlog;
  } bzd_classify_t;

  typedef struct packed {
    logic [2:0] hit_action;
    logic [1:0] new_action;
    logic [4:0] snoop_op;
    logic [NUM_CORES-1:0] snoop_targets;
    logic [1:0] llc_op;
    logic [1:0] grant;
    logic [4:0] rsp_op;
    logic [1:0] follow;
    logic [1:0] follow_grant;
    logic need_tracker;
    logic expect_compack;
    logic [PENDING_W-1:0] count;
    logic drop_data;
    logic stale;
    logic [3:0] stale_type;
    logic demotion;
    logic region_hit;
  } bzd_decision_t;

  // Retry queue wait conditions
  typedef enum logic [1:0] {
    WAIT_TRACKER = 2'd0,
    WAIT_SET     = 2'd1,
    WAIT_FREE    = 2'd2,
    WAIT_NONE    = 2'd3
  } bzd_wait_e;

  typedef struct packed {
    logic [1:0] kind;
    logic [TRK_W-1:0] tid;
    logic [GEN_W-1:0] gen;
    logic [SET_W-1:0] set;
  } bzd_wait_t;

  // Outbound mesh message descriptor; snoops may name several targets
  typedef struct packed {
    logic [4:0] opcode;
    logic [NUM_CORES-1:0] targets;
    logic [CORE_W-1:0] requester;
    logic [TXN_W-1:0] txn;
    logic [TRK_W-1:0] tracker;
    logic [GEN_W-1:0] gen;
    logic [BADDR_W-1:0] addr;
    logic [1:0] grant;
    logic [GROUP_BLOCKS-1:0] mask;
    logic [ERR_CODE_W-1:0] err_code;
    logic dir_inv;
  } bzd_msg_t;

  typedef struct packed {
    logic [1:0] op;
    logic [BADDR_W-1:0] addr;
    logic [CORE_W-1:0] core;
    logic [TXN_W-1:0] txn;
    logic [1:0] grant;
    logic [TRK_W-1:0] tracker;
    logic [GEN_W-1:0] gen;
    logic [BUF_W-1:0] buf_id;
  } bzd_llc_cmd_t;

  // Acknowledgement and data-message events from response in
  typedef struct packed {
    logic [4:0] opcode;
    logic [CORE_W-1:0] src;
    logic [TRK_W-1:0] tracker;
    logic [GEN_W-1:0] gen;
    logic [BADDR_W-1:0] addr;
    logic [GROUP_BLOCKS-1:0] mask;
    logic data_sent;
  } bzd_ack_t;

  // Event counts per cycle from one unit
  typedef struct packed {
    logic [1:0] lookup;
    logic [1:0] region_hit;
    logic [1:0] demotion;
    logic [1:0] merge;
    logic [1:0] dir_inv;
    logic [1:0] rejected;
    logic [1:0] stale;
    logic [1:0] corrected;
    logic [1:0] uncorrectable;
  } bzd_events_t;

  typedef enum logic [3:0] {
    ELOG_NONE         = 4'd0,
    ELOG_RESERVED     = 4'd1,
    ELOG_CLASS        = 4'd2,
    ELOG_HOME         = 4'd3,
    ELOG_MALFORMED    = 4'd4,
    ELOG_RANGE        = 4'd5,
    ELOG_ACK          = 4'd6,
    ELOG_STALE_PUT    = 4'd7,
    ELOG_STALE_UPG    = 4'd8,
    ELOG_STALE_OWNER  = 4'd9,
    ELOG_CORRECTED    = 4'd10,
    ELOG_UE_BODY      = 4'd11,
    ELOG_UE_KEY       = 4'd12,
    ELOG_REFUSED      = 4'd13
  } bzd_elog_e;

  // Way and region name the entry of an ECC record and are zero in every other record
  typedef struct packed {
    logic [3:0] etype;
    logic [NODE_W-1:0] source;
    logic [WAY_W-1:0] way;
    logic region;
    logic [BADDR_W-1:0] addr;
  } bzd_elog_t;

  // Decision trace at S5, sampled by testbench monitors bound to bzd_lookup
  typedef struct packed {
    logic valid;
    logic parked;
    logic retried;
    bzd_req_t req;
    logic [SET_W-1:0] set;
    logic [1:0] hit;
    logic stale;
    logic demotion;
    logic evict;
    logic fold;
    logic victim_region;
    logic [BADDR_W-1:0] victim_addr;
    logic [CORE_W-1:0] victim_owner;
    logic [GROUP_BLOCKS-1:0] victim_mask;
    logic recover;
    logic uncontained;
  } bzd_trace_t;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAMS = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_MODE = 12'h00C;
  localparam logic [11:0] REG_CONTROL = 12'h010;
  localparam logic [11:0] REG_PACE = 12'h014;
  localparam logic [11:0] REG_IRQ_EN = 12'h018;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h01C;
  localparam logic [11:0] REG_ERR_INFO = 12'h020;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h024;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h028;
  localparam logic [11:0] REG_ERR_COUNT = 12'h02C;
  localparam logic [11:0] REG_CNT_BASE = 12'h040;
  localparam int unsigned NUM_COUNTERS = 10;
  localparam logic [31:0] BZD_ID_VALUE = 32'h425A_4401;

  localparam logic [RLOG_W-1:0] MODE_RLOG_RESET = 3'd3;
  localparam logic MODE_HASH_RESET = 1'b0;
  localparam logic MODE_LAZY_RESET = 1'b1;

  // Message class of an opcode
  function automatic logic [2:0] bzd_class(input logic [4:0] opcode);
    logic [2:0] cls;
    case (opcode)
      OP_GETS, OP_GETM, OP_UPGRADE, OP_PUTS, OP_PUTE, OP_PUTM: cls = CLASS_REQUEST;
      OP_INV, OP_FWDGETS, OP_FWDGETM, OP_BACKINV: cls = CLASS_SNOOP;
      OP_INVACK, OP_FWDACK, OP_FWDDATA, OP_WBDATA, OP_COMPACK: cls = CLASS_RSP_IN;
      OP_GRANTM, OP_PUTACK, OP_ERROR: cls = CLASS_RSP_OUT;
      OP_DATA: cls = CLASS_DATA;
      default: cls = CLASS_RESERVED;
    endcase
    return cls;
  endfunction

  // Number of flits of a message
  function automatic logic [2:0] bzd_flits(input logic [4:0] opcode);
    logic [2:0] n;
    case (opcode)
      OP_PUTM, OP_FWDDATA, OP_WBDATA, OP_DATA: n = 3'd5;
      default: n = 3'd1;
    endcase
    return n;
  endfunction

  // Fold a wide field into a narrow one by XOR of its chunks, the last chunk zero-extended
  function automatic logic [HOME_W-1:0] bzd_fold_home(input logic [TAG_W-1:0] upper);
    logic [HOME_W-1:0] folded;
    folded = '0;
    for (int unsigned index = 0; index < TAG_W; index++) folded[index%HOME_W] ^= upper[index];
    return folded;
  endfunction

  function automatic logic [SET_W-1:0] bzd_fold_set(input logic [TAG_W-1:0] upper);
    logic [SET_W-1:0] folded;
    folded = '0;
    for (int unsigned index = 0; index < TAG_W; index++) folded[index%SET_W] ^= upper[index];
    return folded;
  endfunction

  // Address map of one block address under a region size of 2^rlog blocks
  typedef struct packed {
    logic [HOME_W-1:0] home;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    logic [TAG_W-1:0] upper;
    logic [3:0] rbi;
  } bzd_amap_t;

  function automatic bzd_amap_t bzd_map(input logic [BADDR_W-1:0] addr, input logic [RLOG_W-1:0] rlog,
                                        input logic hash);
    bzd_amap_t m;
    logic [BADDR_W-1:0] shifted;
    logic [3:0] rbi_mask;
    shifted = addr >> rlog;
    rbi_mask = 4'((5'd1 << rlog) - 5'd1);
    m.rbi = addr[3:0] & rbi_mask;
    m.home = shifted[HOME_W-1:0];
    m.set = shifted[HOME_W+SET_W-1:HOME_W];
    m.upper = shifted[BADDR_W-1:HOME_W+SET_W];
    m.tag = (m.upper << rlog) | TAG_W'(m.rbi);
    if (hash) begin
      m.home = m.home ^ bzd_fold_home(m.upper);
      m.set = m.set ^ bzd_fold_set(m.upper);
    end
    return m;
  endfunction

  // Block address rebuilt from a stored tag, its set and this slice's home id
  function automatic logic [BADDR_W-1:0] bzd_unmap(input logic [TAG_W-1:0] tag, input logic [SET_W-1:0] set,
                                                   input logic [HOME_W-1:0] home_id,
                                                   input logic [RLOG_W-1:0] rlog, input logic hash);
    logic [TAG_W-1:0] upper;
    logic [3:0] rbi;
    logic [SET_W-1:0] raw_set;
    logic [HOME_W-1:0] raw_home;
    logic [BADDR_W-1:0] addr;
    upper = tag >> rlog;
    rbi = tag[3:0] & 4'((5'd1 << rlog) - 5'd1);
    raw_set = hash ? (set ^ bzd_fold_set(upper)) : set;
    raw_home = hash ? (home_id ^ bzd_fold_home(upper)) : home_id;
    addr = {upper, raw_set, raw_home} << rlog;
    addr[3:0] = addr[3:0] | rbi;
    return addr;
  endfunction

  // First block of the 16-block group, the base of every BackInv mask
  function automatic logic [BADDR_W-1:0] bzd_group_base(input logic [BADDR_W-1:0] addr);
    return {addr[BADDR_W-1:4], 4'b0000};
  endfunction

  // Mask of the blocks of one region within its 16-block group
  function automatic logic [GROUP_BLOCKS-1:0] bzd_region_mask(input logic [BADDR_W-1:0] addr,
                                                              input logic [RLOG_W-1:0] rlog);
    logic [3:0] base;
    logic [GROUP_BLOCKS-1:0] ones;
    base = addr[3:0] & ~4'((5'd1 << rlog) - 5'd1);
    ones = GROUP_BLOCKS'((17'd1 << (5'd1 << rlog)) - 17'd1);
    return ones << base;
  endfunction

  // Same region under a region size of 2^rlog
  function automatic logic bzd_same_region(input logic [BADDR_W-1:0] a, input logic [BADDR_W-1:0] b,
                                           input logic [RLOG_W-1:0] rlog);
    return (a >> rlog) == (b >> rlog);
  endfunction

  // Bank of a set: XOR fold of the set index
  function automatic logic [BANK_W-1:0] bzd_bank(input logic [SET_W-1:0] set);
    logic [BANK_W-1:0] folded;
    folded = '0;
    for (int unsigned index = 0; index < SET_W; index++) folded[index%BANK_W] ^= set[index];
    return folded;
  endfunction

  function automatic logic [ROW_W-1:0] bzd_row(input logic [SET_W-1:0] set);
    return set[SET_W-1:BANK_W];
  endfunction

  // Block body sharers, zero-extended into the body vector at few cores
  function automatic logic [NUM_CORES-1:0] bzd_sharers(input bzd_body_t body);
    return body.vec[NUM_CORES-1:0];
  endfunction

  function automatic logic [BODY_VEC_W-1:0] bzd_sharer_vec(input logic [NUM_CORES-1:0] sharers);
    return BODY_VEC_W'(sharers);
  endfunction

  // Region body fields
  function automatic logic [CORE_W-1:0] bzd_owner(input bzd_body_t body);
    return body.vec[CORE_W-1:0];
  endfunction

  function automatic logic [GROUP_BLOCKS-1:0] bzd_presence(input bzd_body_t body);
    return body.vec[CORE_W+GROUP_BLOCKS-1:CORE_W];
  endfunction

  // Lowest set bit of a way vector, as a one-hot, zero when none is set
  function automatic logic [NUM_WAYS-1:0] bzd_lowest_way(input logic [NUM_WAYS-1:0] ways);
    return ways & (~ways + 1'b1);
  endfunction

  // Way number of a one-hot way vector
  function automatic logic [WAY_W-1:0] bzd_way_index(input logic [NUM_WAYS-1:0] onehot);
    logic [WAY_W-1:0] index;
    index = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (onehot[way]) index = index | WAY_W'(way);
    end
    return index;
  endfunction

  function automatic bzd_body_t bzd_region_body(input logic [CORE_W-1:0] owner,
                                                input logic [GROUP_BLOCKS-1:0] presence);
    bzd_body_t body;
    body = '0;
    body.vec[CORE_W-1:0] = owner;
    body.vec[CORE_W+GROUP_BLOCKS-1:CORE_W] = presence;
    return body;
  endfunction

  // Tree pseudo-LRU over 16 ways. Node n has children 2n+1 and 2n+2, a node bit of 0
  // points the victim walk left, and a touch points every node on the path away from the way.
  function automatic logic [PLRU_W-1:0] bzd_plru_touch(input logic [PLRU_W-1:0] bits,
                                                       input logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    int unsigned node;
    next = bits;
    node = 0;
    for (int level = WAY_W - 1; level >= 0; level--) begin
      next[node] = ~way[level];
      node = 2 * node + 1 + int'(way[level]);
    end
    return next;
  endfunction

endpackage
