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

  // Flush walk
  logic walk_start;
  logic walk_done;
  logic pipe_empty;

  modport csr(
      output rlog,
      output hash,
      output lazy,
      output pace,
      output req_stop,
      output walk_start,
      input init_busy,
      input idle,
      input walk_done,
      input pipe_empty
  );
  modport array(output init_busy, input rlog, input hash);
  modport tracker(output idle, input rlog, input hash);
  modport lookup(
      input rlog,
      input hash,
      input lazy,
      input pace,
      input req_stop,
      input init_busy,
      output pipe_empty
  );
  modport evict(
      input rlog,
      input hash,
      input lazy,
      input pace,
      input req_stop,
      input init_busy,
      input walk_start,
      output walk_done
  );
  modport user(input rlog, input hash, input lazy, input pace, input req_stop, input init_busy);
endinterface
