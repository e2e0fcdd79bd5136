// Tracker follow-up messages (ReadSend or GrantM after the last acknowledgement)

interface bzd_follow_if;
  import bzd_pkg::*;

  logic rsp_valid;
  logic rsp_ready;
  bzd_msg_t rsp_msg;
  logic llc_valid;
  logic llc_ready;
  bzd_llc_cmd_t llc_cmd;

  modport tracker(output rsp_valid, input rsp_ready, output rsp_msg, output llc_valid, input llc_ready, output llc_cmd);
  modport protocol(input rsp_valid, output rsp_ready, input rsp_msg, input llc_valid, output llc_ready, input llc_cmd);
endinterface
