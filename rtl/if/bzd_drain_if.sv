// Drain and LLC flush state

interface bzd_drain_if;

  // Ingress
  logic req_empty;
  logic bufs_empty;
  // Only the checker reads the accepted head flits, to show that request in stays stopped
  /* verilator lint_off UNUSEDSIGNAL */
  logic req_head;
  /* verilator lint_on UNUSEDSIGNAL */

  // LLC port
  logic flush_req;
  logic flush_sent;
  logic flush_done;
  logic writes_idle;

  modport csr(
      input req_empty,
      input bufs_empty,
      input req_head,
      output flush_req,
      input flush_sent,
      input flush_done,
      input writes_idle
  );
  modport ingress(output req_empty, output bufs_empty, output req_head);
  modport llc(input flush_req, output flush_sent, output flush_done, output writes_idle);
endinterface
