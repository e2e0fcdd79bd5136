// Decoded requests from ingress to the pipeline

interface bzd_req_if;
  import bzd_pkg::*;

  logic valid;
  logic ready;
  bzd_req_t req;

  modport ingress(output valid, output req, input ready);
  modport lookup(input valid, input req, output ready);
endinterface
