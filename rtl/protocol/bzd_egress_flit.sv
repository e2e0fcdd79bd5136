// Credited flit port

module bzd_egress_flit
  import bzd_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 2,
    parameter int unsigned CREDITS = 8,
    parameter logic [NUM_SOURCES-1:0] SINGLE_TARGET = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [HOME_W-1:0] home_id,

    // Descriptor sources, lowest index first after reset
    input logic [NUM_SOURCES-1:0] src_valid,
    input bzd_msg_t src_msg[NUM_SOURCES],
    output logic [NUM_SOURCES-1:0] src_pop,

    // Mesh port
    output logic out_valid,
    output logic out_head,
    output logic out_tail,
    output logic [FLIT_W-1:0] out_flit,
    input logic out_credit,

    output logic dir_inv_sent
);

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  logic [CREDIT_W-1:0] credits;
  logic lock_valid;
  logic [NUM_SOURCES-1:0] lock_grant;
  logic [NUM_CORES-1:0] sent_mask;

  logic [NUM_SOURCES-1:0] arb_req;
  logic [NUM_SOURCES-1:0] grant;
  logic granted;
  logic single;
  bzd_msg_t msg;
  logic [NUM_CORES-1:0] remaining;
  logic [NUM_CORES-1:0] target_bit;
  logic [CORE_W-1:0] target;
  logic last_target;
  logic send;
  logic done;
  logic forward;
  logic snoop;
  logic response;
  bzd_hdr_t header;

  // Keep the grant on a descriptor until its last target is sent
  assign arb_req = lock_valid ? lock_grant : src_valid;

  bzd_arb_rr #(
      .N(NUM_SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req),
      .advance(done),
      .gnt(grant)
  );

  // Select the granted descriptor
  always_comb begin
    msg = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (grant[s]) msg = msg | src_msg[s];
    end
  end

  // Pick the lowest target not yet sent
  assign granted = (grant != '0);
  assign remaining = msg.targets & ~sent_mask;
  assign target_bit = remaining & (~remaining + 1'b1);
  assign last_target = ((remaining & ~target_bit) == '0);

  always_comb begin
    target = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      target = target | ({CORE_W{target_bit[c]}} & CORE_W'(c));
    end
  end

  // Build the header with only the fields that the opcode carries
  assign forward = (msg.opcode == OP_FWDGETS) || (msg.opcode == OP_FWDGETM);
  assign snoop = forward || (msg.opcode == OP_INV) || (msg.opcode == OP_BACKINV);
  assign response = (msg.opcode == OP_GRANTM) || (msg.opcode == OP_PUTACK) || (msg.opcode == OP_ERROR);

  always_comb begin
    header = '0;
    header.opcode = msg.opcode;
    header.src = NODE_W'(home_id);
    header.dst = NODE_W'(target);
    header.addr = msg.addr;
    if (forward) header.requester = NODE_W'(msg.requester);
    if (forward || response) header.txn = msg.txn;
    if (snoop || msg.opcode == OP_GRANTM) begin
      header.tracker = FLIT_TRK_W'(msg.tracker);
      header.gen = msg.gen;
    end
    if (msg.opcode == OP_GRANTM) header.grant = msg.grant;
    if (msg.opcode == OP_BACKINV) header.mask = msg.mask;
    if (msg.opcode == OP_ERROR) header.err_code = msg.err_code;
  end

  // Sources of one-target descriptors pop on every flit, which keeps their ready off the
  // target search. A multi-target descriptor without targets leaves without a flit.
  assign single = ((grant & SINGLE_TARGET) != '0);
  assign send = granted && (credits != '0) && (single || (remaining != '0));
  assign done = single ? send : granted && ((send && last_target) || (remaining == '0));
  assign src_pop = grant & {NUM_SOURCES{done}};

  assign out_valid = rst_n && send;
  assign out_head = out_valid;
  assign out_tail = out_valid;
  assign out_flit = out_valid ? header : '0;
  assign dir_inv_sent = out_valid && msg.dir_inv;

  // Track targets sent from the current descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid <= 1'b0;
      lock_grant <= '0;
      sent_mask  <= '0;
    end else if (done) begin
      lock_valid <= 1'b0;
      sent_mask  <= '0;
    end else if (send) begin
      lock_valid <= 1'b1;
      lock_grant <= grant;
      sent_mask  <= sent_mask | target_bit;
    end
  end

  // Count credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(CREDITS);
    end else begin
      credits <= credits + CREDIT_W'(out_credit) - CREDIT_W'(send);
    end
  end

endmodule
