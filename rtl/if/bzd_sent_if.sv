// Snoops sent on snoop out, reported to the trackers

interface bzd_sent_if;
  import bzd_pkg::*;

  logic valid;
  logic [TRK_W-1:0] tid;
  logic [GEN_W-1:0] gen;
  logic [CORE_W-1:0] core;
  logic [GROUP_BLOCKS-1:0] mask;

  modport protocol(output valid, output tid, output gen, output core, output mask);
  modport tracker(input valid, input tid, input gen, input core, input mask);
  modport ingress(input valid, input tid, input gen, input core, input mask);
endinterface
