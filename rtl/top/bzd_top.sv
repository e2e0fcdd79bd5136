// Brazos-DIR directory slice

module bzd_top
  import bzd_pkg::*;
#(
    parameter int unsigned SNP_CREDITS = 8,
    parameter int unsigned RSP_CREDITS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [HOME_W-1:0] home_id,

    // Request in
    input logic req_in_valid,
    output logic req_in_ready,
    input logic req_in_head,
    input logic req_in_tail,
    input logic [FLIT_W-1:0] req_in_flit,

    // Response in
    input logic rsp_in_valid,
    output logic rsp_in_ready,
    input logic rsp_in_head,
    input logic rsp_in_tail,
    input logic [FLIT_W-1:0] rsp_in_flit,

    // Snoop out
    output logic snp_out_valid,
    output logic snp_out_head,
    output logic snp_out_tail,
    output logic [FLIT_W-1:0] snp_out_flit,
    input logic snp_out_credit,

    // Response out
    output logic rsp_out_valid,
    output logic rsp_out_head,
    output logic rsp_out_tail,
    output logic [FLIT_W-1:0] rsp_out_flit,
    input logic rsp_out_credit,

    // LLC request
    output logic llc_req_valid,
    input logic llc_req_ready,
    output logic [1:0] llc_req_op,
    output logic [BADDR_W-1:0] llc_req_addr,
    output logic [CORE_W-1:0] llc_req_core,
    output logic [TXN_W-1:0] llc_req_txn,
    output logic [1:0] llc_req_grant,
    output logic [TRK_W-1:0] llc_req_tracker,
    output logic [GEN_W-1:0] llc_req_gen,
    output logic [BLOCK_BITS-1:0] llc_req_data,

    // LLC response
    input logic llc_rsp_valid,
    output logic llc_rsp_ready,
    input logic [1:0] llc_rsp_op,
    input logic [BADDR_W-1:0] llc_rsp_addr,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq
);

  // Check the build size against the flit fields and the way word. The issue stage
  // compares free trackers and retry entries with credit counts of up to 8, which
  // narrower counters would wrap, so both sizes have a floor.
  if (NUM_CORES < 2 || NUM_CORES != (1 << CORE_W) || CORE_W >= NODE_W) begin : gen_cores_check
    $error("NUM_CORES must be a power of two from 2 to 128");
  end
  if (NUM_TRACKERS < 8 || NUM_TRACKERS > (1 << FLIT_TRK_W) || NUM_TRACKERS != (1 << TRK_W))
  begin : gen_trackers_check
    $error("NUM_TRACKERS must be a power of two from 8 to 64");
  end
  if (NUM_SETS < 2 * NUM_BANKS * NUM_BANKS || NUM_SETS != (1 << SET_W)) begin : gen_sets_check
    $error("NUM_SETS must be a power of two of at least 32");
  end
  if (RETRY_DEPTH < 4 || RETRY_DEPTH != (1 << RQ_W)) begin : gen_retry_check
    $error("RETRY_DEPTH must be a power of two of at least 4");
  end
  if (BODY_LSB + BODY_CODE_W > WAY_WORD_W) begin : gen_word_check
    $error("the key and body codewords do not fit the way word");
  end

  // Unit boundaries
  bzd_ctl_if ctl ();
  bzd_req_if req_bus ();
  bzd_array_if arr ();
  bzd_search_if srch ();
  bzd_victim_if vic ();
  bzd_decide_if dec_bus ();
  bzd_egress_if egr ();
  bzd_follow_if fol ();
  bzd_ack_if ack_bus ();
  bzd_sent_if sent ();
  bzd_recover_if rcv ();
  bzd_buf_if buf_if ();
  bzd_msg_if pace ();
  bzd_msg_if err ();
  bzd_apb_if apb ();
  bzd_drain_if drain ();
  bzd_event_if ev_ingress ();
  bzd_event_if ev_array ();
  bzd_event_if ev_lookup ();
  bzd_event_if ev_tracker ();
  bzd_event_if ev_protocol ();
  bzd_event_if ev_evict ();

  // APB pins
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  bzd_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .home_id(home_id),
      .req_in_valid(req_in_valid),
      .req_in_ready(req_in_ready),
      .req_in_head(req_in_head),
      .req_in_tail(req_in_tail),
      .req_in_flit(req_in_flit),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_ready(rsp_in_ready),
      .rsp_in_head(rsp_in_head),
      .rsp_in_tail(rsp_in_tail),
      .rsp_in_flit(rsp_in_flit),
      .ctl(ctl),
      .req(req_bus),
      .ack(ack_bus),
      .sent(sent),
      .buf_if(buf_if),
      .err(err),
      .drain(drain),
      .ev(ev_ingress)
  );

  bzd_dirarray u_dirarray (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ctl),
      .arr(arr),
      .ev(ev_array)
  );

  bzd_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .home_id(home_id),
      .ctl(ctl),
      .req(req_bus),
      .arr(arr),
      .srch(srch),
      .vic(vic),
      .dec(dec_bus),
      .egr(egr),
      .ev(ev_lookup)
  );

  bzd_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ctl),
      .srch(srch),
      .ack(ack_bus),
      .fol(fol),
      .sent(sent),
      .rcv(rcv),
      .ev(ev_tracker)
  );

  bzd_protocol #(
      .SNP_CREDITS(SNP_CREDITS),
      .RSP_CREDITS(RSP_CREDITS)
  ) u_protocol (
      .clk(clk),
      .rst_n(rst_n),
      .home_id(home_id),
      .dec(dec_bus),
      .egr(egr),
      .fol(fol),
      .sent(sent),
      .pace(pace),
      .err(err),
      .buf_if(buf_if),
      .drain(drain),
      .snp_out_valid(snp_out_valid),
      .snp_out_head(snp_out_head),
      .snp_out_tail(snp_out_tail),
      .snp_out_flit(snp_out_flit),
      .snp_out_credit(snp_out_credit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_head(rsp_out_head),
      .rsp_out_tail(rsp_out_tail),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_credit(rsp_out_credit),
      .llc_req_valid(llc_req_valid),
      .llc_req_ready(llc_req_ready),
      .llc_req_op(llc_req_op),
      .llc_req_addr(llc_req_addr),
      .llc_req_core(llc_req_core),
      .llc_req_txn(llc_req_txn),
      .llc_req_grant(llc_req_grant),
      .llc_req_tracker(llc_req_tracker),
      .llc_req_gen(llc_req_gen),
      .llc_req_data(llc_req_data),
      .llc_rsp_valid(llc_rsp_valid),
      .llc_rsp_ready(llc_rsp_ready),
      .llc_rsp_op(llc_rsp_op),
      .llc_rsp_addr(llc_rsp_addr),
      .ev(ev_protocol)
  );

  bzd_evict u_evict (
      .clk(clk),
      .rst_n(rst_n),
      .ctl(ctl),
      .vic(vic),
      .rcv(rcv),
      .pace(pace),
      .ev(ev_evict)
  );

  bzd_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .ctl(ctl),
      .drain(drain),
      .ev_ingress(ev_ingress),
      .ev_array(ev_array),
      .ev_lookup(ev_lookup),
      .ev_tracker(ev_tracker),
      .ev_protocol(ev_protocol),
      .ev_evict(ev_evict),
      .irq(irq)
  );

endmodule
