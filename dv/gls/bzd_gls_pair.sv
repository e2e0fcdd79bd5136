// Netlist in lockstep with the design

module bzd_gls_pair
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [HOME_W-1:0] home_id,
    input logic req_in_valid,
    output logic req_in_ready,
    input logic req_in_head,
    input logic req_in_tail,
    input logic [FLIT_W-1:0] req_in_flit,
    input logic rsp_in_valid,
    output logic rsp_in_ready,
    input logic rsp_in_head,
    input logic rsp_in_tail,
    input logic [FLIT_W-1:0] rsp_in_flit,
    output logic snp_out_valid,
    output logic snp_out_head,
    output logic snp_out_tail,
    output logic [FLIT_W-1:0] snp_out_flit,
    input logic snp_out_credit,
    output logic rsp_out_valid,
    output logic rsp_out_head,
    output logic rsp_out_tail,
    output logic [FLIT_W-1:0] rsp_out_flit,
    input logic rsp_out_credit,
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
    input logic llc_rsp_valid,
    output logic llc_rsp_ready,
    input logic [1:0] llc_rsp_op,
    input logic [BADDR_W-1:0] llc_rsp_addr,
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

  // Outputs of the design
  logic design_req_in_ready;
  logic design_rsp_in_ready;
  logic design_snp_out_valid;
  logic design_snp_out_head;
  logic design_snp_out_tail;
  logic [FLIT_W-1:0] design_snp_out_flit;
  logic design_rsp_out_valid;
  logic design_rsp_out_head;
  logic design_rsp_out_tail;
  logic [FLIT_W-1:0] design_rsp_out_flit;
  logic design_llc_req_valid;
  logic [1:0] design_llc_req_op;
  logic [BADDR_W-1:0] design_llc_req_addr;
  logic [CORE_W-1:0] design_llc_req_core;
  logic [TXN_W-1:0] design_llc_req_txn;
  logic [1:0] design_llc_req_grant;
  logic [TRK_W-1:0] design_llc_req_tracker;
  logic [GEN_W-1:0] design_llc_req_gen;
  logic [BLOCK_BITS-1:0] design_llc_req_data;
  logic design_llc_rsp_ready;
  logic [31:0] design_prdata;
  logic design_pready;
  logic design_pslverr;
  logic design_irq;

  logic reset_seen;
  logic [63:0] cycle;

  // Netlist, which drives the outputs
  bzd_gls_top u_netlist (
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
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // Design, whose lookup trace feeds the reference model
  bzd_top u_design (
      .clk(clk),
      .rst_n(rst_n),
      .home_id(home_id),
      .req_in_valid(req_in_valid),
      .req_in_ready(design_req_in_ready),
      .req_in_head(req_in_head),
      .req_in_tail(req_in_tail),
      .req_in_flit(req_in_flit),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_ready(design_rsp_in_ready),
      .rsp_in_head(rsp_in_head),
      .rsp_in_tail(rsp_in_tail),
      .rsp_in_flit(rsp_in_flit),
      .snp_out_valid(design_snp_out_valid),
      .snp_out_head(design_snp_out_head),
      .snp_out_tail(design_snp_out_tail),
      .snp_out_flit(design_snp_out_flit),
      .snp_out_credit(snp_out_credit),
      .rsp_out_valid(design_rsp_out_valid),
      .rsp_out_head(design_rsp_out_head),
      .rsp_out_tail(design_rsp_out_tail),
      .rsp_out_flit(design_rsp_out_flit),
      .rsp_out_credit(rsp_out_credit),
      .llc_req_valid(design_llc_req_valid),
      .llc_req_ready(llc_req_ready),
      .llc_req_op(design_llc_req_op),
      .llc_req_addr(design_llc_req_addr),
      .llc_req_core(design_llc_req_core),
      .llc_req_txn(design_llc_req_txn),
      .llc_req_grant(design_llc_req_grant),
      .llc_req_tracker(design_llc_req_tracker),
      .llc_req_gen(design_llc_req_gen),
      .llc_req_data(design_llc_req_data),
      .llc_rsp_valid(llc_rsp_valid),
      .llc_rsp_ready(design_llc_rsp_ready),
      .llc_rsp_op(llc_rsp_op),
      .llc_rsp_addr(llc_rsp_addr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(design_prdata),
      .pready(design_pready),
      .pslverr(design_pslverr),
      .irq(design_irq)
  );

  // Payloads as compared, with the head and tail marks on the flits
  localparam int unsigned COMMAND_W = 2 + BADDR_W + CORE_W + TXN_W + 2 + TRK_W + GEN_W;

  logic [FLIT_W+1:0] snoop;
  logic [FLIT_W+1:0] design_snoop;
  logic [FLIT_W+1:0] response;
  logic [FLIT_W+1:0] design_response;
  logic [COMMAND_W-1:0] command;
  logic [COMMAND_W-1:0] design_command;

  assign snoop = {snp_out_head, snp_out_tail, snp_out_flit};
  assign design_snoop = {design_snp_out_head, design_snp_out_tail, design_snp_out_flit};
  assign response = {rsp_out_head, rsp_out_tail, rsp_out_flit};
  assign design_response = {design_rsp_out_head, design_rsp_out_tail, design_rsp_out_flit};
  assign command = {llc_req_op, llc_req_addr, llc_req_core, llc_req_txn, llc_req_grant, llc_req_tracker, llc_req_gen};
  assign design_command = {
    design_llc_req_op,
    design_llc_req_addr,
    design_llc_req_core,
    design_llc_req_txn,
    design_llc_req_grant,
    design_llc_req_tracker,
    design_llc_req_gen
  };

  // Report one output that differs from the design
  function automatic void differ(input string name, input logic [BLOCK_BITS-1:0] netlist_value,
                                 input logic [BLOCK_BITS-1:0] design_value);
    $error("netlist differs from the design %0d cycles after reset: %s is 0x%0h, design 0x%0h", cycle, name,
           netlist_value, design_value);
  endfunction

  // Compare from the first reset on, since both start from their own random state
  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    cycle <= rst_n ? cycle + 64'd1 : 64'd0;
  end

  // Compare control outputs in every cycle and payloads while they are valid
  always_ff @(posedge clk) begin
    if (rst_n && reset_seen) begin
      if (req_in_ready != design_req_in_ready) differ("req_in_ready", req_in_ready, design_req_in_ready);
      if (rsp_in_ready != design_rsp_in_ready) differ("rsp_in_ready", rsp_in_ready, design_rsp_in_ready);
      if (snp_out_valid != design_snp_out_valid) differ("snp_out_valid", snp_out_valid, design_snp_out_valid);
      if (rsp_out_valid != design_rsp_out_valid) differ("rsp_out_valid", rsp_out_valid, design_rsp_out_valid);
      if (llc_req_valid != design_llc_req_valid) differ("llc_req_valid", llc_req_valid, design_llc_req_valid);
      if (llc_rsp_ready != design_llc_rsp_ready) differ("llc_rsp_ready", llc_rsp_ready, design_llc_rsp_ready);
      if (pready != design_pready) differ("pready", pready, design_pready);
      if (pslverr != design_pslverr) differ("pslverr", pslverr, design_pslverr);
      if (irq != design_irq) differ("irq", irq, design_irq);

      if (snp_out_valid && snoop != design_snoop) differ("snoop flit", snoop, design_snoop);
      if (rsp_out_valid && response != design_response) differ("response flit", response, design_response);
      if (llc_req_valid && command != design_command) differ("LLC command", command, design_command);
      if (llc_req_valid && llc_req_op == 2'd2 && llc_req_data != design_llc_req_data) begin
        differ("LLC write data", llc_req_data, design_llc_req_data);
      end
      if (psel && penable && prdata != design_prdata) differ("prdata", prdata, design_prdata);
    end
  end

endmodule
