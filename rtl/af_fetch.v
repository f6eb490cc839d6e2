// Anoa-IFU fetch control

`include "af_defines.vh"

module af_fetch #(
    parameter UOP_CACHE_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // Restart bus
    input wire rs_valid,
    input wire rs_flush,
    input wire [`AF_PC_W-1:0] rs_target,
    input wire [`AF_PRIV_W-1:0] rs_priv,
    input wire ctrl_uc_dis,

    // FTQ read
    input wire [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input wire ftq_restart_ok,
    input wire [1:0] ftq_fetch_valid,
    input wire [`AF_FTQ_PTR_W-1:0] ftq_fetch_idx,
    input wire [2*`AF_PC_W-1:0] ftq_fetch_start_pc,
    input wire [2*`AF_OFF_W-1:0] ftq_fetch_end_off,
    output wire [1:0] fetch_ftq_take,

    // End offset that P1 writes for the first entry of a restart
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*`AF_OFF_W-1:0] bpu_wr_end_off,
    /* verilator lint_on UNUSEDSIGNAL */

    // Override
    input wire bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire [`AF_OFF_W-1:0] bpu_ovr_end_off,

    // Micro-op cache lookups
    output wire [1:0] fetch_uc_valid,
    input wire uc_fetch_ready,
    output wire [2*`AF_PC_W-1:0] fetch_uc_pc,
    output wire [2*`AF_OFF_W-1:0] fetch_uc_end_off,
    output wire [2*`AF_FTQ_PTR_W-1:0] fetch_uc_ftq_idx,
    output wire fetch_uc_first,
    input wire [1:0] uc_fetch_hit,
    input wire [1:0] uc_fetch_spill,
    output wire fetch_ic_kill,
    output wire [`AF_OFF_W-1:0] fetch_first_end_off,

    // Instruction cache access
    output wire fetch_ic_valid,
    input wire ic_fetch_ready,
    output wire [`AF_PC_W-1:0] fetch_ic_pc,
    output wire [`AF_OFF_W-1:0] fetch_ic_start_off,
    output wire [`AF_OFF_W-1:0] fetch_ic_end_off,
    output wire [`AF_FTQ_PTR_W-1:0] fetch_ic_ftq_idx,
    output wire fetch_ic_tail,
    output wire fetch_ic_first,
    output wire [`AF_PRIV_W-1:0] cur_priv
);

  localparam PC_W = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam BLOCK_LSB = 5;
  localparam BLOCK_W = PC_W - BLOCK_LSB;
  localparam [OFF_W-1:0] LAST_OFF = {OFF_W{1'b1}};
  localparam [OFF_W-1:0] FIRST_OFF = {OFF_W{1'b0}};
  localparam [OFF_W-1:0] SECOND_OFF = {{(OFF_W - 1) {1'b0}}, 1'b1};

  // Entries waiting for their lookup, and decode-path entries waiting for
  // their access, are held in two rings of four
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam COUNT_W = 3;

  // Hold the privilege level and the restart target
  reg [`AF_PRIV_W-1:0] priv_reg;
  reg [`AF_PRIV_W-1:0] priv_next;
  reg restart_reg;
  reg restart_next;
  reg [PC_W-1:0] target_reg;
  reg [PC_W-1:0] target_next;

  // Hold the access register, with succ the block after the access's block
  reg out_valid_reg;
  reg out_valid_next;
  reg [PC_W-1:0] out_pc_reg;
  reg [PC_W-1:0] out_pc_next;
  reg [OFF_W-1:0] out_start_reg;
  reg [OFF_W-1:0] out_start_next;
  reg [OFF_W-1:0] out_end_reg;
  reg [OFF_W-1:0] out_end_next;
  reg [PTR_W-1:0] out_idx_reg;
  reg [PTR_W-1:0] out_idx_next;
  reg out_tail_reg;
  reg out_tail_next;
  reg out_first_reg;
  reg out_first_next;
  reg [BLOCK_W-1:0] out_succ_reg;
  reg [BLOCK_W-1:0] out_succ_next;
  reg [OFF_W-1:0] first_end_reg;
  reg [PTR_W-1:0] first_idx_reg;

  // Present the first access of a restart straight from the target register
  wire direct = restart_reg && ftq_restart_ok;
  wire uc_on = (UOP_CACHE_EN != 0) && !ctrl_uc_dis;

  // Step the target block to its successor. This is done after the restart
  // cycle, because the flush input arrives late. Each chunk is incremented on
  // its own and the carries are selected, so the chain stays short.
  localparam CHUNK_W = 8;
  localparam CHUNKS = (BLOCK_W + CHUNK_W - 1) / CHUNK_W;

  wire [BLOCK_W-1:0] target_block = target_reg[PC_W-1:BLOCK_LSB];
  wire [BLOCK_W-1:0] target_succ;
  // The top chunk's carry out wraps the block address and is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ CHUNKS-1:0] chunk_ones;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_succ
      localparam LSB = chunk * CHUNK_W;
      localparam WIDTH = (BLOCK_W - LSB < CHUNK_W) ? BLOCK_W - LSB : CHUNK_W;

      wire [WIDTH-1:0] part = target_block[LSB+:WIDTH];
      wire             carry_in;

      assign chunk_ones[chunk] = &part;
      if (chunk == 0) begin : g_first
        assign carry_in = 1'b1;
      end else begin : g_next
        assign carry_in = &chunk_ones[chunk-1:0];
      end
      assign target_succ[LSB+:WIDTH] = carry_in ? part + 1'b1 : part;
    end
  endgenerate

  // Candidate ring: verified entries read from the FTQ, with their successor
  // blocks stepped on the way in
  reg [PC_W-1:0] cand_pc_reg[0:SLOTS-1];
  reg [OFF_W-1:0] cand_end_reg[0:SLOTS-1];
  reg [PTR_W-1:0] cand_idx_reg[0:SLOTS-1];
  reg [BLOCK_W-1:0] cand_succ_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] cand_head_reg;
  reg [SLOT_W-1:0] cand_head_next;
  reg [COUNT_W-1:0] cand_count_reg;
  reg [COUNT_W-1:0] cand_count_next;

  // Take up to two entries while the ring has room for them. The room is
  // counted before this cycle's lookups, so the take depends on registers and
  // the FTQ alone, and the late restart only gates it at the end.
  wire load0 = ftq_fetch_valid[0] && (cand_count_reg <= 3'd3);
  wire load1 = ftq_fetch_valid[1] && (cand_count_reg <= 3'd2);
  wire [1:0] load_count = {load0 && load1, load0 && !load1};
  wire load_ok = !rs_valid && !bpu_ovr_valid;
  wire [SLOT_W-1:0] cand_tail = cand_head_reg + cand_count_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] cand_tail1 = cand_tail + 1'b1;

  wire [PC_W-1:0] ftq_pc0 = ftq_fetch_start_pc[PC_W-1:0];
  wire [PC_W-1:0] ftq_pc1 = ftq_fetch_start_pc[2*PC_W-1:PC_W];

  always @(posedge clk) begin
    if (load0) begin
      cand_pc_reg[cand_tail]   <= ftq_pc0;
      cand_end_reg[cand_tail]  <= ftq_fetch_end_off[OFF_W-1:0];
      cand_idx_reg[cand_tail]  <= ftq_fetch_idx;
      cand_succ_reg[cand_tail] <= ftq_pc0[PC_W-1:BLOCK_LSB] + 1'b1;
    end
    if (load1) begin
      cand_pc_reg[cand_tail1]   <= ftq_pc1;
      cand_end_reg[cand_tail1]  <= ftq_fetch_end_off[2*OFF_W-1:OFF_W];
      cand_idx_reg[cand_tail1]  <= ftq_fetch_idx + 1'b1;
      cand_succ_reg[cand_tail1] <= ftq_pc1[PC_W-1:BLOCK_LSB] + 1'b1;
    end
  end

  // Read the two oldest candidates
  wire [SLOT_W-1:0] cand_second = cand_head_reg + 1'b1;
  wire c0_valid = (cand_count_reg != 3'd0);
  wire c1_valid = (cand_count_reg >= 3'd2);
  wire [PC_W-1:0] c0_pc = cand_pc_reg[cand_head_reg];
  wire [OFF_W-1:0] c0_end = cand_end_reg[cand_head_reg];
  wire [PTR_W-1:0] c0_idx = cand_idx_reg[cand_head_reg];
  wire [BLOCK_W-1:0] c0_succ = cand_succ_reg[cand_head_reg];
  wire [PC_W-1:0] c1_pc = cand_pc_reg[cand_second];
  wire [OFF_W-1:0] c1_end = cand_end_reg[cand_second];
  wire [PTR_W-1:0] c1_idx = cand_idx_reg[cand_second];
  wire [BLOCK_W-1:0] c1_succ = cand_succ_reg[cand_second];
  wire [BLOCK_W-1:0] c0_block = c0_pc[PC_W-1:BLOCK_LSB];
  wire [BLOCK_W-1:0] c1_block = c1_pc[PC_W-1:BLOCK_LSB];

  // Lookups in their result cycle
  reg [1:0] res_valid_reg;
  reg [1:0] res_valid_next;
  reg res_first_reg;
  reg res_first_next;
  reg [PC_W-1:0] res_pc_reg[0:1];
  reg [OFF_W-1:0] res_end_reg[0:1];
  reg [PTR_W-1:0] res_idx_reg[0:1];
  reg [BLOCK_W-1:0] res_succ_reg[0:1];

  // The newest entry handed on, which the next candidate follows. While it
  // is in its result cycle, its path and spill come from this cycle's result.
  reg last_valid_reg;
  reg last_valid_next;
  reg last_end15_reg;
  reg last_end15_next;
  reg last_pending_reg;
  reg last_pending_next;
  reg last_hit_reg;
  reg last_hit_next;
  reg last_spill_reg;
  reg last_spill_next;
  reg [BLOCK_W-1:0] last_succ_reg;
  reg [BLOCK_W-1:0] last_succ_next;
  reg [PTR_W-1:0] last_idx_reg;
  reg [PTR_W-1:0] last_idx_next;

  wire res_newest = res_valid_reg[1];
  wire new_hit = uc_fetch_hit[res_newest];
  wire new_spill = uc_fetch_spill[res_newest];

  // Apply the rules for an entry in the block after its predecessor. After a
  // decode-path entry that ends at offset 15 it takes the decode path, because
  // only predecode knows whether the first straddles. After a spilling hit it
  // is looked up, and accessed, from halfword 1. While the predecessor is in
  // its result cycle, only a hit can let the entry go on, so the late result
  // never reaches the decode-path ring.
  wire c0_seq = last_valid_reg && (c0_block == last_succ_reg) && last_end15_reg;
  wire c0_forced = c0_seq && !last_pending_reg && !last_hit_reg;
  wire c0_from_second = c0_seq && (c0_pc[BLOCK_LSB-1:1] == FIRST_OFF) &&
                        (last_pending_reg ? new_hit && new_spill : last_hit_reg && last_spill_reg);
  wire [PC_W-1:0] c0_key = {c0_block, c0_from_second ? {SECOND_OFF, 1'b0} : c0_pc[BLOCK_LSB-1:0]};

  // Look two entries up together only in different banks or the same block,
  // and never an entry whose predecessor's result decides its key
  wire c0_end15 = (c0_end == LAST_OFF);
  wire pair_ok = c1_valid && ((c1_block == c0_block) ||
                              ((c1_block[0] != c0_block[0]) && !(c0_end15 && (c1_block == c0_succ))));

  // Decode-path ring and result-cycle counts
  reg [COUNT_W-1:0] dq_count_reg;
  reg [COUNT_W-1:0] dq_count_next;
  wire [1:0] res_count = {1'b0, res_valid_reg[0]} + {1'b0, res_valid_reg[1]};

  // Stop while the decode path holds two entries that wait for their access,
  // or while its ring might not hold every entry that could still miss
  wire room = (dq_count_reg <= 3'd1) && (dq_count_reg + {1'b0, res_count} <= 3'd2);
  wire hand_on = !restart_reg && c0_valid && room;
  // Gate the lookup with the late result last
  wire look_early = uc_on && hand_on && !c0_forced;
  wire look_wait = c0_seq && last_pending_reg;
  wire look = look_early && (!look_wait || new_hit);
  wire send_decode = hand_on && (res_valid_reg == 2'b00) && (!uc_on || c0_forced);

  wire [1:0] look_valid = direct ? {1'b0, uc_on} : {look && pair_ok, look};
  wire look_taken = uc_fetch_ready || direct;
  wire [1:0] use_count = send_decode ? 2'd1 :
                         !uc_fetch_ready ? 2'd0 : {look && pair_ok, look && !pair_ok};

  // Resolve the result cycle. A miss goes to the decode path, except the
  // first entry of a restart, whose access was issued with its lookup.
  wire [1:0] res_miss = res_valid_reg & ~uc_fetch_hit & {1'b1, !res_first_reg};

  // Send the kill of a first hit one cycle after the result. The first access
  // reaches stage 3 of the instruction cache no earlier than that cycle, so
  // the kill still drops all of it, and the hit compare stays off the ITLB
  // request and the RAM reads.
  reg ic_kill_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ic_kill_reg <= 1'b0;
    end else begin
      ic_kill_reg <= res_valid_reg[0] && res_first_reg && uc_fetch_hit[0] && !rs_valid;
    end
  end

  assign fetch_ic_kill = ic_kill_reg;
  assign fetch_first_end_off = first_end_reg;

  // Decode-path ring. Pushes in FTQ order: the result cycle's misses, then a
  // candidate sent straight to the decode path.
  reg [PC_W-1:0] dq_pc_reg[0:SLOTS-1];
  reg [OFF_W-1:0] dq_end_reg[0:SLOTS-1];
  reg [PTR_W-1:0] dq_idx_reg[0:SLOTS-1];
  reg [BLOCK_W-1:0] dq_succ_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] dq_head_reg;
  reg [SLOT_W-1:0] dq_head_next;

  wire [SLOT_W-1:0] dq_tail = dq_head_reg + dq_count_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] dq_tail1 = dq_tail + 1'b1;
  wire dq_any = (dq_count_reg != 3'd0);

  // An empty ring hands the first miss of the result cycle straight to the
  // access register, so a miss costs no cycle in steady state. Only the miss
  // after it, if any, is pushed.
  wire bypass_take;
  wire push_first = send_decode || (bypass_take ? (res_miss[0] && res_miss[1]) : (res_miss[0] || res_miss[1]));
  wire push_second = !bypass_take && res_miss[0] && res_miss[1];
  wire push_one = !bypass_take && res_miss[0];

  // A candidate is sent only while no lookup is in its result cycle, so the
  // ring takes at most two entries in a cycle, at its tail. It keeps the key
  // start of a lookup, because the entry before it may have been a spilling
  // hit just before CTRL bit 0 was set.
  always @(posedge clk) begin
    if (push_first) begin
      dq_pc_reg[dq_tail]   <= send_decode ? c0_key : push_one ? res_pc_reg[0] : res_pc_reg[1];
      dq_end_reg[dq_tail]  <= send_decode ? c0_end : push_one ? res_end_reg[0] : res_end_reg[1];
      dq_idx_reg[dq_tail]  <= send_decode ? c0_idx : push_one ? res_idx_reg[0] : res_idx_reg[1];
      dq_succ_reg[dq_tail] <= send_decode ? c0_succ : push_one ? res_succ_reg[0] : res_succ_reg[1];
    end
    if (push_second) begin
      dq_pc_reg[dq_tail1]   <= res_pc_reg[1];
      dq_end_reg[dq_tail1]  <= res_end_reg[1];
      dq_idx_reg[dq_tail1]  <= res_idx_reg[1];
      dq_succ_reg[dq_tail1] <= res_succ_reg[1];
    end
  end

  // Pick the next decode-path entry: the ring's oldest, else a miss. A miss
  // that ends at offset 15 waits in the ring, so that its successor in the
  // next block can be there when it is accepted and no tail is needed.
  wire res_pick = !res_miss[0];
  wire src_valid = dq_any || ((res_miss != 2'b00) && (res_end_reg[res_pick] != LAST_OFF));
  wire [PC_W-1:0] src_pc = dq_any ? dq_pc_reg[dq_head_reg] : res_pc_reg[res_pick];
  wire [OFF_W-1:0] src_end = dq_any ? dq_end_reg[dq_head_reg] : res_end_reg[res_pick];
  wire [PTR_W-1:0] src_idx = dq_any ? dq_idx_reg[dq_head_reg] : res_idx_reg[res_pick];
  wire [BLOCK_W-1:0] src_succ = dq_any ? dq_succ_reg[dq_head_reg] : res_succ_reg[res_pick];

  // Present the access
  wire cur_valid = direct || out_valid_reg;
  wire [PC_W-1:0] cur_pc = direct ? target_reg : out_pc_reg;
  wire [OFF_W-1:0] cur_start = direct ? target_reg[BLOCK_LSB-1:1] : out_start_reg;
  wire [OFF_W-1:0] cur_end = direct ? LAST_OFF : out_end_reg;
  wire [PTR_W-1:0] cur_idx = direct ? ftq_tail : out_idx_reg;
  wire cur_tail = direct ? 1'b0 : out_tail_reg;
  wire cur_first = direct ? 1'b1 : out_first_reg;
  wire [BLOCK_W-1:0] cur_succ = direct ? target_succ : out_succ_reg;

  wire accept = cur_valid && ic_fetch_ready;
  wire slot_free = cur_valid ? ic_fetch_ready : !restart_reg;

  // An override that moves an entry's end below 15 leaves it without a
  // straddler, so the entry needs no tail access and its spill state goes.
  // Only the first entry after a restart can be here when its override comes.
  wire ovr_cut = bpu_ovr_valid && !rs_valid && (bpu_ovr_end_off != LAST_OFF);
  wire cur_cut = ovr_cut && (cur_idx == bpu_ovr_idx);

  // Drop the access of an entry younger than an overridden one, and a tail
  // access that the override made needless
  wire [PTR_W-1:0] ovr_dist = cur_idx - bpu_ovr_idx;
  wire ovr_younger = (ovr_dist != {PTR_W{1'b0}}) && !ovr_dist[PTR_W-1];
  wire ovr_drop = bpu_ovr_valid && (ovr_younger || (cur_tail && cur_cut));

  // Apply the tail rule. An access that ends at offset 15 is followed by a tail
  // access unless the next entry is here now and starts in the next block. The
  // ring is empty in the cycle of a first access, so the compare reads the
  // access register alone.
  wire [PTR_W-1:0] dq_head_idx = dq_idx_reg[dq_head_reg];
  wire [BLOCK_W-1:0] dq_head_block = dq_pc_reg[dq_head_reg][PC_W-1:BLOCK_LSB];
  wire src_seq = (dq_head_idx == out_idx_reg + 1'b1) && (dq_head_block == out_succ_reg);
  wire need_tail = accept && !cur_tail && (cur_end == LAST_OFF) && !cur_cut;

  // A miss is handed on straight only when no tail is due, which keeps the
  // late result off the successor compare
  assign bypass_take = !dq_any && src_valid && slot_free && !restart_reg && !need_tail;
  wire take_entry = (dq_any && slot_free && !restart_reg && (!need_tail || src_seq)) || bypass_take;
  wire take_tail = need_tail && !take_entry && !ovr_drop;

  // Compute the next state
  always @* begin
    priv_next = priv_reg;
    restart_next = restart_reg;
    target_next = target_reg;
    out_valid_next = out_valid_reg;
    out_pc_next = out_pc_reg;
    out_start_next = out_start_reg;
    out_end_next = out_end_reg;
    out_idx_next = out_idx_reg;
    out_tail_next = out_tail_reg;
    out_first_next = out_first_reg;
    out_succ_next = out_succ_reg;

    if (rs_valid) begin
      // Drop everything and hold the target for cycle 1
      if (rs_flush) begin
        priv_next = rs_priv;
      end
      restart_next = 1'b1;
      target_next  = rs_target;
    end else if (direct) begin
      restart_next = 1'b0;
    end

    // The restart clears the valid bit below, so it stays off the data
    if (take_entry) begin
      // Load the next entry
      out_valid_next = 1'b1;
      out_pc_next = src_pc;
      out_start_next = src_pc[BLOCK_LSB-1:1];
      out_end_next = src_end;
      out_idx_next = src_idx;
      out_tail_next = 1'b0;
      out_first_next = 1'b0;
      out_succ_next = src_succ;
    end else if (take_tail) begin
      // Load the tail access of the same entry. Its successor block is never
      // read, because a tail access never needs a tail of its own.
      out_valid_next = 1'b1;
      out_pc_next = {cur_succ, {BLOCK_LSB{1'b0}}};
      out_start_next = FIRST_OFF;
      out_end_next = FIRST_OFF;
      out_idx_next = cur_idx;
      out_tail_next = 1'b1;
      out_first_next = cur_first;
      out_succ_next = cur_succ;
    end else if (direct && !accept) begin
      // Hold an unaccepted first access, because ftq_tail moves on
      out_valid_next = 1'b1;
      out_pc_next = cur_pc;
      out_start_next = cur_start;
      out_end_next = cur_end;
      out_idx_next = cur_idx;
      out_tail_next = cur_tail;
      out_first_next = cur_first;
      out_succ_next = cur_succ;
    end else if (accept || ovr_drop) begin
      out_valid_next = 1'b0;
    end else if (cur_cut) begin
      // Give a held access of the overridden entry its new end
      out_end_next = bpu_ovr_end_off;
    end

    // A first hit takes the entry to the micro-op cache path, and the
    // instruction cache drops its accesses
    if (rs_valid || (fetch_ic_kill && out_first_next)) begin
      out_valid_next = 1'b0;
    end
  end

  // Step the rings and the result stage
  always @* begin
    cand_head_next = cand_head_reg + use_count;
    cand_count_next = cand_count_reg + (load_ok ? {1'b0, load_count} : 3'd0) - {1'b0, use_count};
    dq_head_next = (take_entry && dq_any) ? dq_head_reg + 1'b1 : dq_head_reg;
    dq_count_next = dq_count_reg + {2'd0, push_first} + {2'd0, push_second} - {2'd0, take_entry && dq_any};
    res_valid_next = look_taken ? look_valid : 2'b00;
    res_first_next = direct;

    last_valid_next = last_valid_reg;
    last_end15_next = last_end15_reg;
    last_pending_next = last_pending_reg;
    last_hit_next = last_hit_reg;
    last_spill_next = last_spill_reg;
    last_succ_next = last_succ_reg;
    last_idx_next = last_idx_reg;
    if (direct) begin
      // Predecode ends the first access where P1 ends the entry
      last_valid_next = 1'b1;
      last_end15_next = (bpu_wr_end_off[OFF_W-1:0] == LAST_OFF);
      last_pending_next = uc_on;
      last_hit_next = 1'b0;
      last_spill_next = 1'b0;
      last_succ_next = target_succ;
      last_idx_next = ftq_tail;
    end else if (use_count != 2'd0) begin
      last_valid_next = 1'b1;
      last_end15_next = use_count[1] ? (c1_end == LAST_OFF) : c0_end15;
      last_pending_next = !send_decode;
      last_hit_next = 1'b0;
      last_spill_next = 1'b0;
      last_succ_next = use_count[1] ? c1_succ : c0_succ;
      last_idx_next = use_count[1] ? c1_idx : c0_idx;
    end else if (last_pending_reg) begin
      last_pending_next = 1'b0;
      last_hit_next = new_hit;
      last_spill_next = new_spill;
    end

    // The entry after an overridden one that ends below 15 starts at its own
    // start offset, on either path
    if (ovr_cut && !direct && (use_count == 2'd0) && (last_idx_reg == bpu_ovr_idx)) begin
      last_end15_next = 1'b0;
      last_spill_next = 1'b0;
    end

    if (rs_valid) begin
      cand_count_next = 3'd0;
      dq_count_next = 3'd0;
      res_valid_next = 2'b00;
      last_valid_next = 1'b0;
      last_pending_next = 1'b0;
    end
  end

  // Update the registers
  always @(posedge clk) begin
    if (!rst_n) begin
      priv_reg <= `AF_PRIV_M;
      restart_reg <= 1'b0;
      target_reg <= {PC_W{1'b0}};
      out_valid_reg <= 1'b0;
      out_pc_reg <= {PC_W{1'b0}};
      out_start_reg <= FIRST_OFF;
      out_end_reg <= FIRST_OFF;
      out_idx_reg <= {PTR_W{1'b0}};
      out_tail_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_succ_reg <= {BLOCK_W{1'b0}};
      cand_head_reg <= {SLOT_W{1'b0}};
      cand_count_reg <= 3'd0;
      dq_head_reg <= {SLOT_W{1'b0}};
      dq_count_reg <= 3'd0;
      res_valid_reg <= 2'b00;
      res_first_reg <= 1'b0;
      last_valid_reg <= 1'b0;
      last_end15_reg <= 1'b0;
      last_pending_reg <= 1'b0;
      last_hit_reg <= 1'b0;
      last_spill_reg <= 1'b0;
      last_succ_reg <= {BLOCK_W{1'b0}};
      last_idx_reg <= {PTR_W{1'b0}};
    end else begin
      priv_reg <= priv_next;
      restart_reg <= restart_next;
      target_reg <= target_next;
      out_valid_reg <= out_valid_next;
      out_pc_reg <= out_pc_next;
      out_start_reg <= out_start_next;
      out_end_reg <= out_end_next;
      out_idx_reg <= out_idx_next;
      out_tail_reg <= out_tail_next;
      out_first_reg <= out_first_next;
      out_succ_reg <= out_succ_next;
      cand_head_reg <= cand_head_next;
      cand_count_reg <= cand_count_next;
      dq_head_reg <= dq_head_next;
      dq_count_reg <= dq_count_next;
      res_valid_reg <= res_valid_next;
      res_first_reg <= res_first_next;
      last_valid_reg <= last_valid_next;
      last_end15_reg <= last_end15_next;
      last_pending_reg <= last_pending_next;
      last_hit_reg <= last_hit_next;
      last_spill_reg <= last_spill_next;
      last_succ_reg <= last_succ_next;
      last_idx_reg <= last_idx_next;
    end
  end

  // Hold the end of the first entry for predecode, and follow its override
  always @(posedge clk) begin
    if (!rst_n) begin
      first_end_reg <= LAST_OFF;
      first_idx_reg <= {PTR_W{1'b0}};
    end else if (direct && !rs_valid) begin
      first_end_reg <= bpu_wr_end_off[OFF_W-1:0];
      first_idx_reg <= ftq_tail;
    end else if (bpu_ovr_valid && !rs_valid && (bpu_ovr_idx == first_idx_reg)) begin
      first_end_reg <= bpu_ovr_end_off;
    end
  end

  // Hold the lookups for their result cycle
  wire [PC_W-1:0] look_pc0 = direct ? target_reg : c0_key;
  wire [OFF_W-1:0] look_end0 = direct ? bpu_wr_end_off[OFF_W-1:0] : c0_end;
  wire [PTR_W-1:0] look_idx0 = direct ? ftq_tail : c0_idx;
  wire [BLOCK_W-1:0] look_succ0 = direct ? target_succ : c0_succ;

  always @(posedge clk) begin
    res_pc_reg[0]   <= look_pc0;
    res_end_reg[0]  <= look_end0;
    res_idx_reg[0]  <= look_idx0;
    res_succ_reg[0] <= look_succ0;
    res_pc_reg[1]   <= c1_pc;
    res_end_reg[1]  <= c1_end;
    res_idx_reg[1]  <= c1_idx;
    res_succ_reg[1] <= c1_succ;
  end

  // Drive the outputs
  assign fetch_ftq_take = load_ok ? load_count : 2'd0;
  assign fetch_uc_valid = look_valid & {2{rst_n && !rs_valid}};
  assign fetch_uc_pc = {c1_pc, look_pc0};
  assign fetch_uc_end_off = {c1_end, look_end0};
  assign fetch_uc_ftq_idx = {c1_idx, look_idx0};
  assign fetch_uc_first = direct && uc_on && !rs_valid;
  assign fetch_ic_valid = cur_valid;
  assign fetch_ic_pc = cur_pc;
  assign fetch_ic_start_off = cur_start;
  assign fetch_ic_end_off = cur_end;
  assign fetch_ic_ftq_idx = cur_idx;
  assign fetch_ic_tail = cur_tail;
  assign fetch_ic_first = cur_first;
  assign cur_priv = priv_reg;

endmodule
