// Register block

module bzd_csr
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bzd_apb_if.completer apb,
    bzd_ctl_if.csr ctl,
    bzd_drain_if.csr drain,
    bzd_event_if.csr ev_ingress,
    bzd_event_if.csr ev_array,
    bzd_event_if.csr ev_lookup,
    bzd_event_if.csr ev_tracker,
    bzd_event_if.csr ev_protocol,
    bzd_event_if.csr ev_evict,
    output logic irq
);

  localparam int unsigned NUM_UNITS = 6;
  localparam int unsigned NUM_LOGGERS = NUM_UNITS + 2;
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_COUNTERS);
  localparam logic [IRQ_W-1:0] IRQ_EN_RESET = 5'h1D;
  localparam logic [11:0] COUNTER_SPAN = 12'(4 * NUM_COUNTERS);

  localparam logic [31:0] PARAMS_VALUE = {
    8'(RETRY_DEPTH - 1), 8'(NUM_TRACKERS - 1), 4'(SET_W), 4'(NUM_WAYS - 1), 8'(NUM_CORES - 1)
  };

  // ERR_ADDR_LO holds the low word of the block address
  localparam int unsigned ADDR_LO_W = 32;

  // ERR_INFO fields
  localparam int unsigned INFO_VALID = 0;
  localparam int unsigned INFO_OVERFLOW = 1;
  localparam int unsigned INFO_TYPE_LSB = 4;
  localparam int unsigned INFO_SOURCE_LSB = 8;
  localparam int unsigned INFO_WAY_LSB = 16;
  localparam int unsigned INFO_REGION = 20;

  // MODE fields
  localparam int unsigned MODE_HASH = 4;
  localparam int unsigned MODE_LAZY = 5;

  // CONTROL fields
  localparam int unsigned CONTROL_COMMIT = 0;

  // STATUS fields
  localparam int unsigned STATUS_INIT = 0;
  localparam int unsigned STATUS_DRAIN = 1;
  localparam int unsigned STATUS_FLUSHED = 2;
  localparam int unsigned STATUS_IDLE = 3;

  logic access;
  logic write;
  logic [11:0] counter_offset;
  logic counter_hit;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic mapped;
  logic refuse;
  logic [31:0] read_value;
  logic [31:0] reset_read_value;
  logic [31:0] rdata_q;
  logic error_q;
  logic refuse_q;

  logic [PACE_W-1:0] pace_q;
  logic [IRQ_W-1:0] irq_en_q;
  logic [IRQ_W-1:0] irq_clear;
  logic log_clear;
  logic refused;
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic [CNT_W-1:0] counter_value[NUM_COUNTERS];

  bzd_events_t unit_events[NUM_UNITS];
  logic log_valid[NUM_LOGGERS];
  bzd_elog_t log_record[NUM_LOGGERS];
  logic err_valid;
  logic err_overflow;
  bzd_elog_t err_first;
  logic [CNT_W-1:0] err_count;
  logic [IRQ_W-1:0] irq_status;

  // Mode sequence
  logic mode_write;
  logic commit_write;
  logic mode_running;
  logic mode_draining;
  logic mode_flushed;
  logic [RLOG_W-1:0] pending_rlog;
  logic pending_hash;
  logic pending_lazy;

  // Decode the APB phase
  assign access = apb.psel && apb.penable;
  assign write = access && apb.pwrite;

  // Decode the offset
  assign counter_offset = apb.paddr - REG_CNT_BASE;
  assign counter_hit = apb.paddr >= REG_CNT_BASE && counter_offset < COUNTER_SPAN &&
      apb.paddr[1:0] == 2'b00;
  assign counter_index = COUNTER_INDEX_W'(counter_offset >> 2);

  // Select the read data
  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    case (apb.paddr)
      REG_ID: read_value = BZD_ID_VALUE;
      REG_PARAMS: read_value = PARAMS_VALUE;
      REG_STATUS: begin
        read_value[STATUS_INIT] = ctl.init_busy;
        read_value[STATUS_DRAIN] = mode_draining;
        read_value[STATUS_FLUSHED] = mode_flushed;
        read_value[STATUS_IDLE] = ctl.idle;
      end
      REG_MODE: begin
        read_value[RLOG_W-1:0] = pending_rlog;
        read_value[MODE_HASH]  = pending_hash;
        read_value[MODE_LAZY]  = pending_lazy;
      end
      REG_CONTROL: read_value = '0;
      REG_PACE: read_value[PACE_W-1:0] = pace_q;
      REG_IRQ_EN: read_value[IRQ_W-1:0] = irq_en_q;
      REG_IRQ_STATUS: read_value[IRQ_W-1:0] = irq_status;
      REG_ERR_INFO: begin
        read_value[INFO_VALID] = err_valid;
        read_value[INFO_OVERFLOW] = err_overflow;
        read_value[INFO_TYPE_LSB+:4] = err_first.etype;
        read_value[INFO_SOURCE_LSB+:NODE_W] = err_first.source;
        read_value[INFO_WAY_LSB+:WAY_W] = err_first.way;
        read_value[INFO_REGION] = err_first.region;
      end
      REG_ERR_ADDR_LO: read_value = err_first.addr[ADDR_LO_W-1:0];
      REG_ERR_ADDR_HI: read_value[BADDR_W-ADDR_LO_W-1:0] = err_first.addr[BADDR_W-1:ADDR_LO_W];
      REG_ERR_COUNT: read_value = err_count;
      default: begin
        mapped = counter_hit;
        for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
          if (counter_hit && 32'(counter_index) == i) read_value = counter_value[i];
        end
      end
    endcase
  end

  // Select what each register reads in the first cycle after reset. A transfer whose setup
  // phase falls in reset answers with it, because after a one-cycle reset the registers still
  // hold their old values in that cycle.
  always_comb begin
    reset_read_value = '0;
    case (apb.paddr)
      REG_ID: reset_read_value = BZD_ID_VALUE;
      REG_PARAMS: reset_read_value = PARAMS_VALUE;
      REG_STATUS: begin
        reset_read_value[STATUS_INIT] = 1'b1;
        reset_read_value[STATUS_IDLE] = 1'b1;
      end
      REG_MODE: begin
        reset_read_value[RLOG_W-1:0] = MODE_RLOG_RESET;
        reset_read_value[MODE_HASH]  = MODE_HASH_RESET;
        reset_read_value[MODE_LAZY]  = MODE_LAZY_RESET;
      end
      REG_PACE: reset_read_value[PACE_W-1:0] = PACE_W'(PACE_RESET);
      REG_IRQ_EN: reset_read_value[IRQ_W-1:0] = IRQ_EN_RESET;
      default: reset_read_value = '0;
    endcase
  end

  // A mode write is refused during the reset walk, once a mode change has started, or for a
  // region above 16 blocks
  assign refuse = apb.pwrite && apb.paddr == REG_MODE &&
      (ctl.init_busy || !mode_running || apb.pwdata[RLOG_W-1:0] > RLOG_W'(MAX_RLOG));

  // Sample read data and the response in every cycle in which no access completes, so
  // there are no wait states. A transfer whose setup phase falls in reset, or whose access
  // phase waits through it, answers from the last cycle of reset, so these registers take
  // no reset.
  always_ff @(posedge clk) begin
    if (!access || !rst_n) begin
      rdata_q  <= rst_n ? read_value : reset_read_value;
      error_q  <= !mapped || refuse;
      refuse_q <= refuse;
    end
  end

  // Respond in the access phase
  assign apb.prdata  = rdata_q;
  assign apb.pready  = rst_n;
  assign apb.pslverr = access && error_q;

  // Apply writes in the access phase
  always_comb begin
    irq_clear = '0;
    log_clear = 1'b0;
    counter_clear = '0;
    if (write && !error_q) begin
      if (apb.paddr == REG_IRQ_STATUS) irq_clear = apb.pwdata[IRQ_W-1:0];
      if (apb.paddr == REG_ERR_INFO) log_clear = apb.pwdata[INFO_VALID];
      if (counter_hit) counter_clear[counter_index] = 1'b1;
    end
  end

  assign refused = write && refuse_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pace_q   <= PACE_W'(PACE_RESET);
      irq_en_q <= IRQ_EN_RESET;
    end else if (write && !error_q) begin
      if (apb.paddr == REG_PACE) pace_q <= apb.pwdata[PACE_W-1:0];
      if (apb.paddr == REG_IRQ_EN) irq_en_q <= apb.pwdata[IRQ_W-1:0];
    end
  end

  // Apply a new mode through drain, flush and commit
  assign mode_write = write && !error_q && apb.paddr == REG_MODE;
  assign commit_write = write && !error_q && apb.paddr == REG_CONTROL && apb.pwdata[CONTROL_COMMIT];

  bzd_csr_mode u_mode (
      .clk(clk),
      .rst_n(rst_n),
      .mode_write(mode_write),
      .write_rlog(apb.pwdata[RLOG_W-1:0]),
      .write_hash(apb.pwdata[MODE_HASH]),
      .write_lazy(apb.pwdata[MODE_LAZY]),
      .commit_write(commit_write),
      .idle(ctl.idle),
      .pipe_empty(ctl.pipe_empty),
      .walk_done(ctl.walk_done),
      .req_empty(drain.req_empty),
      .bufs_empty(drain.bufs_empty),
      .writes_idle(drain.writes_idle),
      .flush_sent(drain.flush_sent),
      .flush_done(drain.flush_done),
      .running(mode_running),
      .draining(mode_draining),
      .flushed(mode_flushed),
      .req_stop(ctl.req_stop),
      .walk_start(ctl.walk_start),
      .flush_req(drain.flush_req),
      .pending_rlog(pending_rlog),
      .pending_hash(pending_hash),
      .pending_lazy(pending_lazy),
      .rlog(ctl.rlog),
      .hash(ctl.hash),
      .lazy(ctl.lazy)
  );

  // A pace of 0 acts as 1
  assign ctl.pace = (pace_q == '0) ? PACE_W'(1) : pace_q;

  // Gather events and log records
  assign unit_events[0] = ev_ingress.ev;
  assign unit_events[1] = ev_array.ev;
  assign unit_events[2] = ev_lookup.ev;
  assign unit_events[3] = ev_tracker.ev;
  assign unit_events[4] = ev_protocol.ev;
  assign unit_events[5] = ev_evict.ev;

  assign log_valid[0] = ev_ingress.log_valid;
  assign log_valid[1] = ev_array.log_valid;
  assign log_valid[2] = ev_lookup.log_valid;
  assign log_valid[3] = ev_tracker.log_valid;
  assign log_valid[4] = ev_protocol.log_valid;
  assign log_valid[5] = ev_evict.log_valid;
  assign log_valid[6] = refused;
  assign log_valid[7] = ev_array.log_second;

  assign log_record[0] = ev_ingress.log;
  assign log_record[1] = ev_array.log;
  assign log_record[2] = ev_lookup.log;
  assign log_record[3] = ev_tracker.log;
  assign log_record[4] = ev_protocol.log;
  assign log_record[5] = ev_evict.log;
  assign log_record[6] = '{etype: ELOG_REFUSED, default: '0};

  // Place the array's second error last. It arrives only with the array's own record, which is
  // therefore kept ahead of it, so its record needs no more than the type for the class bits.
  assign log_record[7] = '{etype: ELOG_UE_BODY, default: '0};

  bzd_csr_count #(
      .NUM_SOURCES(NUM_UNITS)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .events(unit_events),
      .refused(refused),
      .clear(counter_clear),
      .count(counter_value)
  );

  bzd_csr_errlog #(
      .NUM_SOURCES(NUM_LOGGERS),
      .IRQ_W(IRQ_W)
  ) u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .log_valid(log_valid),
      .log_record(log_record),
      .clear(log_clear),
      .irq_clear(irq_clear),
      .irq_enable(irq_en_q),
      .err_valid(err_valid),
      .err_overflow(err_overflow),
      .err_first(err_first),
      .err_count(err_count),
      .irq_status(irq_status),
      .irq(irq)
  );

endmodule
