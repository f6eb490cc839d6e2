// Instruction cache line state and refill control

`include "af_defines.vh"

module af_icache_fill (
    input wire clk,
    input wire rst_n,

    // Restart bus
    input wire                   rs_valid,
    input wire                   rs_flush,
    input wire [`AF_FLUSH_W-1:0] rs_flush_kind,

    // Refill halves from the miss unit
    input  wire                    mq_fill_valid,
    output wire                    mq_fill_ready,
    input  wire [  `AF_MSHR_W-1:0] mq_fill_id,
    input  wire [`AF_IC_SET_W-1:0] fill_set,
    input  wire                    mq_fill_half,

    // Demand use of the RAM ports
    input  wire                    a_want,
    input  wire                    a_par,
    input  wire [`AF_IC_SET_W-1:0] a_set,
    output wire [ `AF_IC_WAYS-1:0] a_vsnap,
    input  wire                    r_hold,
    input  wire                    r_par,
    input  wire                    fill_prio,

    // Hit delivered from stage 3
    input wire                    hit_touch,
    input wire [`AF_IC_SET_W-1:0] hit_set,
    input wire [`AF_IC_WAY_W-1:0] hit_way,

    // Prefetch tag probe
    input  wire [`AF_IC_SET_W-1:0] pf_probe_set,
    output wire [ `AF_IC_WAYS-1:0] pf_probe_vsnap,

    // RAM write control
    output wire                    fill_write,
    output wire                    fill_first_write,
    output wire                    fill_line_done,
    output wire [`AF_IC_WAY_W-1:0] fill_way,
    output wire [`AF_IC_WAY_W-1:0] victim_way,

    // Line invalidation to the micro-op cache
    output wire                    ic_uc_inv_valid,
    output wire [`AF_IC_SET_W-1:0] ic_uc_inv_set,
    output wire [`AF_IC_WAY_W-1:0] ic_uc_inv_way
);

  localparam WAYS = `AF_IC_WAYS;
  localparam WAY_W = `AF_IC_WAY_W;
  localparam SETS = `AF_IC_SETS;
  localparam SET_W = `AF_IC_SET_W;
  localparam MSHRS = `AF_MSHRS;
  localparam PLRU_W = WAYS - 1;

  integer i;
  integer k;

  function [WAY_W-1:0] plru_victim;
    input [PLRU_W-1:0] state;
    reg [1:0] pair;
    begin
      // Node 0 is the root, nodes 1 and 2 the halves, nodes 3 to 6 the way
      // pairs. Each node bit points at the side of the victim.
      pair        = {state[0], state[0] ? state[2] : state[1]};
      plru_victim = {pair, state[3+pair]};
    end
  endfunction

  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] state;
    input [WAY_W-1:0] way;
    begin
      plru_touch    = state;
      plru_touch[0] = ~way[2];
      if (way[2]) begin
        plru_touch[2] = ~way[1];
      end else begin
        plru_touch[1] = ~way[1];
      end
      plru_touch[3+way[2:1]] = ~way[0];
    end
  endfunction

  function [WAY_W-1:0] lowest_way;
    input [WAYS-1:0] mask;
    begin
      lowest_way = {WAY_W{1'b0}};
      for (k = WAYS - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          lowest_way = k[WAY_W-1:0];
        end
      end
    end
  endfunction

  // Choose the victim: an invalid way, else PLRU, never a way being filled
  function [WAY_W-1:0] choose_victim;
    input [WAYS-1:0] row_valid;
    input [PLRU_W-1:0] row_plru;
    input [WAYS-1:0] reserved;
    reg [ WAYS-1:0] open;
    reg [WAY_W-1:0] plru_way;
    begin
      open     = ~row_valid & ~reserved;
      plru_way = plru_victim(row_plru);
      if (open != {WAYS{1'b0}}) begin
        choose_victim = lowest_way(open);
      end else if (reserved[plru_way]) begin
        choose_victim = lowest_way(~reserved);
      end else begin
        choose_victim = plru_way;
      end
    end
  endfunction

  // Decode the restart bus
  wire fence = rs_valid & rs_flush & (rs_flush_kind == `AF_FLUSH_FENCEI);

  // ---------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------

  // Line state
  reg [SETS*WAYS-1:0] valid_reg;
  reg [SETS*WAYS-1:0] valid_next;
  reg [SETS*PLRU_W-1:0] plru_reg;
  reg [SETS*PLRU_W-1:0] plru_next;

  // Lines with one half written, per MSHR
  reg [MSHRS-1:0] fill_act_reg;
  reg [MSHRS-1:0] fill_act_next;
  reg [MSHRS*WAY_W-1:0] fill_way_reg;
  reg [MSHRS*WAY_W-1:0] fill_way_next;
  reg [MSHRS*SET_W-1:0] fill_set_reg;
  reg [MSHRS*SET_W-1:0] fill_set_next;
  reg [MSHRS-1:0] fill_half_reg;
  reg [MSHRS-1:0] fill_half_next;

  // Victim way of the offered line, valid while the offer is held
  reg victim_valid_reg;
  reg victim_valid_next;
  reg [WAY_W-1:0] victim_way_reg;
  reg [WAY_W-1:0] victim_way_next;

  // Invalidation notice
  reg inv_valid_reg;
  reg inv_valid_next;
  reg [SET_W-1:0] inv_set_reg;
  reg [SET_W-1:0] inv_set_next;
  reg [WAY_W-1:0] inv_way_reg;
  reg [WAY_W-1:0] inv_way_next;

  // ---------------------------------------------------------------------
  // Refill writes
  // ---------------------------------------------------------------------

  wire fill_second = fill_act_reg[mq_fill_id];
  wire [WAY_W-1:0] fill_prev_way = fill_way_reg[mq_fill_id*WAY_W+:WAY_W];

  // Write a half when demand neither wants nor holds its parity. A first
  // half also needs its victim register, which is loaded in the first cycle
  // of the offer, so it is written from the second cycle on. Demand that
  // wants the parity but waits for stage R still blocks the write, because
  // the RAM address is chosen before that wait is known. A half with
  // priority ignores a held access, which the cache then issues again.
  wire fill_slot = rst_n & ~(a_want & (a_par == mq_fill_half)) &
                   ~(r_hold & ~fill_prio & (r_par == mq_fill_half)) &
                   (fill_second | victim_valid_reg);
  assign mq_fill_ready = fill_slot & ~fence;

  // The RAMs are written without regard to FENCE.I, to keep the restart bus
  // off their address. Such a half lands in a way that the clear of the same
  // cycle leaves invalid, and the line state below is not updated.
  assign fill_write = mq_fill_valid & fill_slot;
  assign fill_first_write = fill_write & ~fill_second;
  wire fill_go = fill_write & ~fence;
  wire fill_first_go = fill_go & ~fill_second;
  assign fill_line_done = fill_go & fill_second & (mq_fill_half != fill_half_reg[mq_fill_id]);
  assign fill_way = fill_second ? fill_prev_way : victim_way_reg;
  assign victim_way = victim_way_reg;

  // Ways whose valid bit the first-half write clears this cycle
  wire [WAYS-1:0] fill_clear_mask = fill_first_write ?
      ({{WAYS - 1{1'b0}}, 1'b1} << victim_way_reg) : {WAYS{1'b0}};

  // Snapshot a set's valid bits as a read of this cycle sees them
  assign a_vsnap = valid_reg[a_set*WAYS+:WAYS] &
                   ~((fill_set == a_set) ? fill_clear_mask : {WAYS{1'b0}});

  assign pf_probe_vsnap = valid_reg[pf_probe_set*WAYS+:WAYS] &
                          ~((fill_set == pf_probe_set) ? fill_clear_mask : {WAYS{1'b0}});

  // ---------------------------------------------------------------------
  // Victim choice
  // ---------------------------------------------------------------------

  // Read the offered line's set
  wire [  WAYS-1:0] fill_row_valid = valid_reg[fill_set*WAYS+:WAYS];
  wire [PLRU_W-1:0] fill_row_plru = plru_reg[fill_set*PLRU_W+:PLRU_W];

  reg  [  WAYS-1:0] fill_reserved;
  always @* begin
    fill_reserved = {WAYS{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (fill_act_reg[i] && fill_set_reg[i*SET_W+:SET_W] == fill_set) begin
        fill_reserved[fill_way_reg[i*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  // Choose the victim for the next cycle of a held offer. While the offer
  // is held, only a hit can change its set, so both outcomes of this cycle's
  // hit are computed and the hit picks one. The register then equals the
  // choice from the line state of the write cycle.
  wire [WAY_W-1:0] victim_stay = choose_victim(fill_row_valid, fill_row_plru, fill_reserved);
  wire [WAY_W-1:0] victim_touched = choose_victim(
      fill_row_valid, plru_touch(fill_row_plru, hit_way), fill_reserved
  );

  always @* begin
    victim_valid_next = mq_fill_valid & ~fill_slot & ~fence;
    victim_way_next   = (hit_touch && hit_set == fill_set) ? victim_touched : victim_stay;
  end

  // ---------------------------------------------------------------------
  // Line state and PLRU
  // ---------------------------------------------------------------------

  always @* begin
    valid_next     = valid_reg;
    plru_next      = plru_reg;
    fill_act_next  = fill_act_reg;
    fill_way_next  = fill_way_reg;
    fill_set_next  = fill_set_reg;
    fill_half_next = fill_half_reg;
    inv_valid_next = 1'b0;
    inv_set_next   = inv_set_reg;
    inv_way_next   = inv_way_reg;

    // Touch the way of a delivered hit, then the way of a new fill
    for (i = 0; i < SETS; i = i + 1) begin
      if (hit_touch && hit_set == i[SET_W-1:0]) begin
        plru_next[i*PLRU_W+:PLRU_W] = plru_touch(plru_next[i*PLRU_W+:PLRU_W], hit_way);
      end
      if (fill_first_go && fill_set == i[SET_W-1:0]) begin
        plru_next[i*PLRU_W+:PLRU_W] = plru_touch(plru_next[i*PLRU_W+:PLRU_W], victim_way_reg);
      end
    end

    // Write the first half: claim the victim and drop its old line
    if (fill_first_go) begin
      valid_next[{fill_set, victim_way_reg}] = 1'b0;
      fill_act_next[mq_fill_id]              = 1'b1;
      fill_way_next[mq_fill_id*WAY_W+:WAY_W] = victim_way_reg;
      fill_set_next[mq_fill_id*SET_W+:SET_W] = fill_set;
      fill_half_next[mq_fill_id]             = mq_fill_half;
      inv_valid_next                         = fill_row_valid[victim_way_reg];
      inv_set_next                           = fill_set;
      inv_way_next                           = victim_way_reg;
    end

    // Write the second half: the line becomes valid
    if (fill_line_done) begin
      valid_next[{fill_set, fill_prev_way}] = 1'b1;
      fill_act_next[mq_fill_id]             = 1'b0;
    end

    // Clear every line on FENCE.I, and forget half-written ones
    if (fence) begin
      valid_next    = {SETS * WAYS{1'b0}};
      fill_act_next = {MSHRS{1'b0}};
    end
  end

  assign ic_uc_inv_valid = inv_valid_reg;
  assign ic_uc_inv_set   = inv_set_reg;
  assign ic_uc_inv_way   = inv_way_reg;

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg        <= {SETS * WAYS{1'b0}};
      plru_reg         <= {SETS * PLRU_W{1'b0}};
      fill_act_reg     <= {MSHRS{1'b0}};
      fill_way_reg     <= {MSHRS * WAY_W{1'b0}};
      fill_set_reg     <= {MSHRS * SET_W{1'b0}};
      fill_half_reg    <= {MSHRS{1'b0}};
      victim_valid_reg <= 1'b0;
      victim_way_reg   <= {WAY_W{1'b0}};
      inv_valid_reg    <= 1'b0;
      inv_set_reg      <= {SET_W{1'b0}};
      inv_way_reg      <= {WAY_W{1'b0}};
    end else begin
      valid_reg        <= valid_next;
      plru_reg         <= plru_next;
      fill_act_reg     <= fill_act_next;
      fill_way_reg     <= fill_way_next;
      fill_set_reg     <= fill_set_next;
      fill_half_reg    <= fill_half_next;
      victim_valid_reg <= victim_valid_next;
      victim_way_reg   <= victim_way_next;
      inv_valid_reg    <= inv_valid_next;
      inv_set_reg      <= inv_set_next;
      inv_way_reg      <= inv_way_next;
    end
  end

endmodule
