// Recovery hold from the trackers to the pacer

interface bzd_recover_if;
  import bzd_pkg::*;

  logic [NUM_TRACKERS-1:0] hold;

  modport tracker(output hold);
  modport evict(input hold);
endinterface
