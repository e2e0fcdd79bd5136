// Outbound messages committed at S5

interface bzd_egress_if;
  import bzd_pkg::*;

  logic snp_valid[SNP_SLOTS_PER_LOOKUP];
  bzd_msg_t snp_msg[SNP_SLOTS_PER_LOOKUP];
  logic rsp_valid;
  bzd_msg_t rsp_msg;
  logic llc_valid;
  bzd_llc_cmd_t llc_cmd;
  logic drop_valid;
  logic [BUF_W-1:0] drop_buf;

  // Free decision-queue slots
  logic [EGQ_CNT_W-1:0] snp_free;
  logic [EGQ_CNT_W-1:0] rsp_free;
  logic [EGQ_CNT_W-1:0] llc_free;

  modport protocol(
      input snp_valid,
      input snp_msg,
      input rsp_valid,
      input rsp_msg,
      input llc_valid,
      input llc_cmd,
      input drop_valid,
      input drop_buf,
      output snp_free,
      output rsp_free,
      output llc_free
  );

  modport lookup(
      output snp_valid,
      output snp_msg,
      output rsp_valid,
      output rsp_msg,
      output llc_valid,
      output llc_cmd,
      output drop_valid,
      output drop_buf,
      input snp_free,
      input rsp_free,
      input llc_free
  );
endinterface
