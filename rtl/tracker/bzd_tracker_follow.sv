// Tracker follow-up senders

module bzd_tracker_follow
  import bzd_pkg::*;
  import bzd_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker state
    input logic           [NUM_TRACKERS-1:0] follow_pend,
    input logic           [       GEN_W-1:0] gen        [NUM_TRACKERS],
    input bzd_trk_alloc_t                    trk        [NUM_TRACKERS],

    // Hand-off to the pool
    output logic [NUM_TRACKERS-1:0] follow_take,
    output logic [NUM_TRACKERS-1:0] follow_busy,

    // GrantM to response out
    output logic     rsp_valid,
    input  logic     rsp_ready,
    output bzd_msg_t rsp_msg,

    // ReadSend to the LLC port
    output logic         llc_valid,
    input  logic         llc_ready,
    output bzd_llc_cmd_t llc_cmd
);

  logic           [NUM_TRACKERS-1:0] llc_request;
  logic           [NUM_TRACKERS-1:0] rsp_request;
  logic           [NUM_TRACKERS-1:0] llc_grant;
  logic           [NUM_TRACKERS-1:0] rsp_grant;
  logic                              llc_load;
  logic                              rsp_load;
  bzd_trk_alloc_t                    llc_entry;
  bzd_trk_alloc_t                    rsp_entry;
  logic           [       GEN_W-1:0] llc_gen;
  logic           [       GEN_W-1:0] rsp_gen;
  logic           [       TRK_W-1:0] rsp_tid;
  logic           [       TRK_W-1:0] rsp_tid_q;
  logic           [       GEN_W-1:0] rsp_gen_q;
  logic           [     BADDR_W-1:0] rsp_addr_q;
  logic           [      CORE_W-1:0] rsp_core_q;
  logic           [       TXN_W-1:0] rsp_txn_q;

  // Split pending follow-ups by channel
  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : gen_request
    assign rsp_request[i] = follow_pend[i] && (trk[i].follow == FOLLOW_GRANTM);
    assign llc_request[i] = follow_pend[i] && (trk[i].follow != FOLLOW_GRANTM);
  end

  // Load each output register when it is empty or draining
  assign llc_load = (llc_request != '0) && (!llc_valid || llc_ready);
  assign rsp_load = (rsp_request != '0) && (!rsp_valid || rsp_ready);

  bzd_arb_rr #(
      .N(NUM_TRACKERS)
  ) u_llc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (llc_request),
      .advance(llc_load),
      .gnt    (llc_grant)
  );

  bzd_arb_rr #(
      .N(NUM_TRACKERS)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rsp_request),
      .advance(rsp_load),
      .gnt    (rsp_grant)
  );

  assign follow_take = (llc_load ? llc_grant : '0) | (rsp_load ? rsp_grant : '0);

  // Select the granted trackers
  always_comb begin
    llc_entry = '0;
    rsp_entry = '0;
    llc_gen   = '0;
    rsp_gen   = '0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (llc_grant[i]) begin
        llc_entry = llc_entry | trk[i];
        llc_gen   = llc_gen | gen[i];
      end
      if (rsp_grant[i]) begin
        rsp_entry = rsp_entry | trk[i];
        rsp_gen   = rsp_gen | gen[i];
      end
    end
  end

  assign rsp_tid = bzd_trk_index(rsp_grant);

  // Hold the ReadSend until the LLC port takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llc_valid <= 1'b0;
      llc_cmd   <= '0;
    end else if (llc_load) begin
      llc_valid <= 1'b1;
      llc_cmd <= '{
          op: LLC_READSEND,
          addr: llc_entry.addr,
          core: llc_entry.requester,
          txn: llc_entry.txn,
          grant: llc_entry.grant,
          tracker: bzd_trk_index(llc_grant),
          gen: llc_gen,
          buf_id: '0
      };
    end else if (llc_ready) begin
      llc_valid <= 1'b0;
    end
  end

  // Hold the GrantM until response out takes it. The tracker index keeps its reset, because
  // it addresses follow_busy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_tid_q <= '0;
    end else if (rsp_load) begin
      rsp_valid <= 1'b1;
      rsp_tid_q <= rsp_tid;
    end else if (rsp_ready) begin
      rsp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_load) begin
      rsp_gen_q  <= rsp_gen;
      rsp_addr_q <= rsp_entry.addr;
      rsp_core_q <= rsp_entry.requester;
      rsp_txn_q  <= rsp_entry.txn;
    end
  end

  always_comb begin
    rsp_msg         = '0;
    rsp_msg.opcode  = OP_GRANTM;
    rsp_msg.targets = NUM_CORES'(1) << rsp_core_q;
    rsp_msg.txn     = rsp_txn_q;
    rsp_msg.tracker = rsp_tid_q;
    rsp_msg.gen     = rsp_gen_q;
    rsp_msg.addr    = rsp_addr_q;
    rsp_msg.grant   = GRANT_M;
  end

  // Keep a tracker alive while its follow-up waits in a register
  always_comb begin
    follow_busy = '0;
    if (llc_valid) follow_busy[llc_cmd.tracker] = 1'b1;
    if (rsp_valid) follow_busy[rsp_tid_q] = 1'b1;
  end

endmodule
