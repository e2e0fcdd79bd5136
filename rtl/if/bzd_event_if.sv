// Event counts and error-log records from one unit

interface bzd_event_if;
  import bzd_pkg::*;

  bzd_events_t ev;
  logic log_valid;
  bzd_elog_t log;

  // Set with a record that stands for two errors, so the log counts one more
  logic log_second;

  modport source(output ev, output log_valid, output log, output log_second);
  modport csr(input ev, input log_valid, input log, input log_second);
endinterface
