// Acknowledgements and data messages from response in to the trackers

interface bzd_ack_if;
  import bzd_pkg::*;

  logic valid;
  logic ready;
  bzd_ack_t ack;
  logic early;
  logic accept;

  modport ingress(output valid, output ack, output early, input ready, input accept);
  modport tracker(input valid, input ack, input early, output ready, output accept);
endinterface
