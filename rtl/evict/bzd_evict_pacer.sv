// Region victim and recovery BackInv pacer

module bzd_evict_pacer
  import bzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [PACE_W-1:0] interval,

    // Region victim or recovery committed at S5
    input logic capture_valid,
    input logic capture_recover,
    input logic [TRK_W-1:0] capture_tid,
    input logic [GEN_W-1:0] capture_gen,
    input logic [CORE_W-1:0] capture_owner,
    input logic [BADDR_W-1:0] capture_addr,
    input logic [GROUP_BLOCKS-1:0] capture_blocks,

    // Recoveries still behind older locks
    input logic [NUM_TRACKERS-1:0] hold,

    bzd_msg_if.source pace
);

  // Epochs of 512 cycles for the recovery delay
  localparam int unsigned EPOCH_W = 9;
  localparam int unsigned RECOVER_WAIT_W = 2;

  // Victim table, one entry per tracker. A region victim keeps the blocks it has still to
  // send. A recovery keeps its mask, which every core receives whole, and its next core.
  logic [GROUP_BLOCKS-1:0] blocks[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] recover;
  logic [RECOVER_WAIT_W-1:0] recover_wait[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] busy;
  logic [PACE_W-1:0] wait_cycles[NUM_TRACKERS];
  logic [GEN_W-1:0] entry_gen[NUM_TRACKERS];
  logic [CORE_W-1:0] entry_core[NUM_TRACKERS];
  logic [BADDR_W-1:0] entry_addr[NUM_TRACKERS];

  // BackInv on offer
  logic offer_valid;
  logic [TRK_W-1:0] offer_tid;
  logic [GEN_W-1:0] offer_gen;
  logic [CORE_W-1:0] offer_core;
  logic [BADDR_W-1:0] offer_addr;
  logic [GROUP_BLOCKS-1:0] offer_mask;

  logic transfer;
  logic back_to_back;
  logic [PACE_W-1:0] reload;
  logic [NUM_TRACKERS-1:0] eligible;
  logic [NUM_TRACKERS-1:0] grant;
  logic load;
  logic [TRK_W-1:0] pick_tid;
  logic pick_recover;
  logic [GEN_W-1:0] pick_gen;
  logic [CORE_W-1:0] pick_core;
  logic [BADDR_W-1:0] pick_addr;
  logic [GROUP_BLOCKS-1:0] pick_blocks;
  logic [GROUP_BLOCKS-1:0] pick_bit;
  logic last_core;

  // Recovery delay epochs
  logic [EPOCH_W-1:0] epoch;
  logic epoch_end;

  assign transfer = offer_valid && pace.ready;

  // Reload two short because the offer register adds a cycle. At an interval of 1 an
  // entry stays eligible while its block is on offer, so its next block can load in the
  // cycle the offer leaves.
  assign back_to_back = (interval <= PACE_W'(1));
  assign reload = back_to_back ? '0 : interval - PACE_W'(2);

  // Count epochs for the recovery delay. A recovery starts two epoch ends short, so its
  // first BackInv leaves at least one whole epoch of 512 cycles after its decision, which
  // lets every PutAck decided before it reach its core first.
  always_ff @(posedge clk) begin
    if (!rst_n) epoch <= '0;
    else epoch <= epoch + 1'b1;
  end

  assign epoch_end = (epoch == '1);

  // Entries that may offer their next BackInv. A recovery is not paced and stays eligible
  // while its previous BackInv is on offer, so it can send one per cycle.
  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (recover[t]) eligible[t] = !hold[t] && (recover_wait[t] == '0);
      else eligible[t] = (blocks[t] != '0) && (wait_cycles[t] == '0) && (!busy[t] || back_to_back);
    end
  end

  assign load = (!offer_valid || transfer) && (eligible != '0);

  bzd_arb_rr #(
      .N(NUM_TRACKERS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(eligible),
      .advance(load),
      .gnt(grant)
  );

  // Select the granted entry
  always_comb begin
    pick_tid = '0;
    pick_recover = 1'b0;
    pick_gen = '0;
    pick_core = '0;
    pick_addr = '0;
    pick_blocks = '0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      pick_tid = pick_tid | ({TRK_W{grant[t]}} & TRK_W'(t));
      pick_recover = pick_recover | (grant[t] && recover[t]);
      pick_gen = pick_gen | ({GEN_W{grant[t]}} & entry_gen[t]);
      pick_core = pick_core | ({CORE_W{grant[t]}} & entry_core[t]);
      pick_addr = pick_addr | ({BADDR_W{grant[t]}} & entry_addr[t]);
      pick_blocks = pick_blocks | ({GROUP_BLOCKS{grant[t]}} & blocks[t]);
    end
  end

  // Send the lowest remaining block of a region victim first
  assign pick_bit = pick_blocks & (~pick_blocks + 1'b1);
  assign last_core = (pick_core == CORE_W'(NUM_CORES - 1));

  // Update the victim table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        blocks[t] <= '0;
        wait_cycles[t] <= '0;
        entry_core[t] <= '0;
        recover_wait[t] <= '0;
      end
      recover <= '0;
      busy <= '0;
    end else begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (wait_cycles[t] != '0) wait_cycles[t] <= wait_cycles[t] - 1'b1;
        if (epoch_end && recover_wait[t] != '0) recover_wait[t] <= recover_wait[t] - 1'b1;
      end
      if (transfer) begin
        busy[offer_tid] <= 1'b0;
        wait_cycles[offer_tid] <= reload;
      end
      if (load && pick_recover) begin
        entry_core[pick_tid] <= pick_core + 1'b1;
        if (last_core) begin
          recover[pick_tid] <= 1'b0;
          blocks[pick_tid]  <= '0;
        end
      end else if (load) begin
        busy[pick_tid]   <= 1'b1;
        blocks[pick_tid] <= pick_blocks & ~pick_bit;
      end
      if (capture_valid) begin
        blocks[capture_tid] <= capture_blocks;
        recover[capture_tid] <= capture_recover;
        recover_wait[capture_tid] <= RECOVER_WAIT_W'(2);
        entry_core[capture_tid] <= capture_recover ? '0 : capture_owner;
        wait_cycles[capture_tid] <= '0;
        busy[capture_tid] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      entry_gen[capture_tid]  <= capture_gen;
      entry_addr[capture_tid] <= capture_addr;
    end
  end

  // Hold one BackInv until the snoop port takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
    end else if (load) begin
      offer_valid <= 1'b1;
    end else if (transfer) begin
      offer_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      offer_tid  <= pick_tid;
      offer_gen  <= pick_gen;
      offer_core <= pick_core;
      offer_addr <= pick_addr;
      offer_mask <= pick_recover ? pick_blocks : pick_bit;
    end
  end

  assign pace.valid = offer_valid;

  always_comb begin
    pace.msg = '0;
    pace.msg.opcode = OP_BACKINV;
    pace.msg.targets = NUM_CORES'(1) << offer_core;
    pace.msg.tracker = offer_tid;
    pace.msg.gen = offer_gen;
    pace.msg.addr = offer_addr;
    pace.msg.mask = offer_mask;
    pace.msg.dir_inv = 1'b1;
  end

endmodule
