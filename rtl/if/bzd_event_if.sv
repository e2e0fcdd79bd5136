// Event counts and error-log records from one unit

interface bzd_event_if;
  import bzd_pkg::*;

  bzd_events_t ev;
  logic log_valid;
  bzd_elog_t log;

  modport source(output ev, output log_valid, output log);
  modport csr(input ev, input log_valid, input log);
endinterface
