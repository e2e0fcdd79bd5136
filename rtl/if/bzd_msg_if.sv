// One outbound message stream with valid/ready

interface bzd_msg_if;
  import bzd_pkg::*;

  logic valid;
  logic ready;
  bzd_msg_t msg;

  modport source(output valid, output msg, input ready);
  modport sink(input valid, input msg, output ready);
endinterface
