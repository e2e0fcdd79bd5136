// Protocol decision table

module bzd_proto_decide
  import bzd_pkg::*;
(
    input  bzd_classify_t cls,
    output bzd_decision_t dec
);

  logic [NUM_CORES-1:0] requester_bit;
  logic [NUM_CORES-1:0] owner_bit;
  logic [NUM_CORES-1:0] others;
  logic found_s;
  logic found_em;
  logic is_owner;
  logic is_sharer;
  logic own_region;
  logic upgrade_ok;
  logic as_getm;
  logic [PENDING_W-1:0] count;
  bzd_decision_t result;

  // What the directory holds for the requester
  assign requester_bit = NUM_CORES'(1) << cls.requester;
  assign owner_bit = NUM_CORES'(1) << cls.hit_owner;
  assign found_s = cls.hit == HIT_BLOCK && cls.hit_state == BST_S;
  assign found_em = cls.hit == HIT_REGION || (cls.hit == HIT_BLOCK && cls.hit_state == BST_EM);
  assign is_owner = found_em && cls.hit_owner == cls.requester;
  assign is_sharer = found_s && (cls.hit_sharers & requester_bit) != '0;
  assign others = found_s ? (cls.hit_sharers & ~requester_bit) : '0;

  // Region entries exist only above region size 1
  assign own_region = cls.own_region && cls.rlog != '0;

  // An Upgrade from anyone but a recorded sharer is served as GetM
  assign upgrade_ok = cls.opcode == OP_UPGRADE && is_sharer;
  assign as_getm = cls.opcode == OP_GETM || (cls.opcode == OP_UPGRADE && !is_sharer);

  always_comb begin
    result = '0;
    result.region_hit = cls.hit == HIT_REGION;

    // GetS
    if (cls.opcode == OP_GETS) begin
      result.need_tracker   = 1'b1;
      result.expect_compack = 1'b1;
      if (cls.hit == HIT_NONE) begin
        result.llc_op = LLC_READSEND;
        result.grant = GRANT_E;
        result.new_action = own_region ? NACT_EXTEND : NACT_PRIVATE;
      end else if (is_owner) begin
        result.llc_op = LLC_READSEND;
        result.grant = GRANT_E;
        result.stale = 1'b1;
        result.stale_type = ELOG_STALE_OWNER;
      end else if (found_s) begin
        result.hit_action = HACT_ADD_SHARER;
        result.llc_op = LLC_READSEND;
        result.grant = GRANT_S;
      end else begin
        result.snoop_op = OP_FWDGETS;
        result.snoop_targets = owner_bit;
        result.follow = FOLLOW_FWD;
        result.follow_grant = GRANT_S;
        result.grant = GRANT_S;
        if (cls.hit == HIT_BLOCK) begin
          result.hit_action = HACT_TO_S_PAIR;
        end else begin
          result.hit_action = HACT_CLEAR_BIT;
          result.new_action = NACT_S_PAIR;
          result.demotion   = 1'b1;
        end
      end
    end

    // GetM, and an Upgrade served as GetM
    if (as_getm) begin
      result.need_tracker   = 1'b1;
      result.expect_compack = 1'b1;
      if (cls.hit == HIT_NONE) begin
        result.llc_op = LLC_READSEND;
        result.grant = GRANT_M;
        result.new_action = own_region ? NACT_EXTEND : NACT_PRIVATE;
      end else if (is_owner) begin
        result.llc_op = LLC_READSEND;
        result.grant = GRANT_M;
        result.stale = 1'b1;
        result.stale_type = ELOG_STALE_OWNER;
      end else if (found_s) begin
        result.hit_action = HACT_TO_EM;
        result.grant = GRANT_M;
        if (others != '0) begin
          result.snoop_op = OP_INV;
          result.snoop_targets = others;
          result.follow = FOLLOW_READSEND;
          result.follow_grant = GRANT_M;
        end else begin
          result.llc_op = LLC_READSEND;
        end
      end else begin
        result.snoop_op = OP_FWDGETM;
        result.snoop_targets = owner_bit;
        result.follow = FOLLOW_FWD;
        result.follow_grant = GRANT_M;
        result.grant = GRANT_M;
        if (cls.hit == HIT_BLOCK) begin
          result.hit_action = own_region ? HACT_INVALIDATE : HACT_REPLACE_PRIVATE;
          result.new_action = own_region ? NACT_EXTEND : NACT_NONE;
        end else begin
          result.hit_action = HACT_CLEAR_BIT;
          result.new_action = own_region ? NACT_EXTEND : NACT_PRIVATE;
        end
      end
      if (cls.opcode == OP_UPGRADE) begin
        result.stale = 1'b1;
        result.stale_type = ELOG_STALE_UPG;
      end
    end

    // Upgrade from a sharer
    if (upgrade_ok) begin
      result.need_tracker = 1'b1;
      result.expect_compack = 1'b1;
      result.hit_action = HACT_TO_EM;
      result.grant = GRANT_M;
      if (others != '0) begin
        result.snoop_op = OP_INV;
        result.snoop_targets = others;
        result.follow = FOLLOW_GRANTM;
        result.follow_grant = GRANT_M;
      end else begin
        result.rsp_op = OP_GRANTM;
      end
    end

    // PutS
    if (cls.opcode == OP_PUTS) begin
      result.rsp_op = OP_PUTACK;
      if (is_sharer) begin
        result.hit_action = HACT_REMOVE_SHARER;
      end else begin
        result.stale = 1'b1;
        result.stale_type = ELOG_STALE_PUT;
      end
    end

    // PutE and PutM
    if (cls.opcode == OP_PUTE || cls.opcode == OP_PUTM) begin
      result.rsp_op = OP_PUTACK;
      if (is_owner) begin
        result.hit_action = (cls.hit == HIT_BLOCK) ? HACT_INVALIDATE : HACT_CLEAR_BIT;
        if (cls.opcode == OP_PUTM) result.llc_op = LLC_WRITE;
      end else begin
        result.stale = 1'b1;
        result.stale_type = ELOG_STALE_PUT;
        result.drop_data = cls.opcode == OP_PUTM;
      end
    end

  end

  // Snoop acknowledgements to await
  always_comb begin
    count = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      count = count + PENDING_W'(result.snoop_targets[core]);
    end
  end

  always_comb begin
    dec = result;
    dec.count = count;
  end

endmodule
