// Protocol decision table, looked up at S4

interface bzd_decide_if;
  import bzd_pkg::*;

  bzd_classify_t cls;
  bzd_decision_t dec;

  modport protocol(input cls, output dec);
  modport lookup(output cls, input dec);
endinterface
