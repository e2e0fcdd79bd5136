// Mode and global control

interface bzd_ctl_if;
  import bzd_pkg::*;

  logic [RLOG_W-1:0] rlog;
  logic hash;
  logic lazy;
  logic [PACE_W-1:0] pace;
  logic req_stop;
  logic init_busy;
  logic idle;

  modport csr(output rlog, output hash, output lazy, output pace, output req_stop, input init_busy, input idle);
  modport array(output init_busy, input rlog, input hash);
  modport tracker(output idle, input rlog, input hash);
  modport user(input rlog, input hash, input lazy, input pace, input req_stop, input init_busy);
endinterface
