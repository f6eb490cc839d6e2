// Anoa-IFU return stack

`include "af_defines.vh"

module af_ras (
    input wire clk,
    input wire rst_n,

    // Current state, read by P1
    output wire [`AF_PC_W-1:0] ras_top,
    output wire [`AF_PC_W-1:0] ras_second,
    output wire [`AF_RAS_CKPT_W-1:0] ras_ckpt,
    output wire [`AF_PC_W-1:0] ras_pair_top,
    output wire [`AF_PC_W-1:0] ras_pair_second,

    // P1 operations of entries 0 and 1
    input wire ras_p1_valid,
    input wire [3:0] ras_p1_op,
    input wire [2*`AF_PC_W-1:0] ras_p1_addr,
    output wire [`AF_RAS_CKPT_W-1:0] ras_ckpt1,

    // Restore on a redirect, flush or override
    input wire ras_fix_valid,
    input wire [`AF_RAS_CKPT_W-1:0] ras_fix_ckpt,
    input wire [1:0] ras_fix_op,
    input wire [`AF_PC_W-1:0] ras_fix_addr,

    // Committed operations, record 0 first
    input wire [3:0] ras_cmt_op,
    input wire [2*`AF_PC_W-1:0] ras_cmt_addr
);

  localparam PC_W = `AF_PC_W;
  localparam ADDR_W = PC_W - 1;
  localparam CKPT_W = `AF_RAS_CKPT_W;
  localparam SLOTS = `AF_RAS_SLOTS;
  localparam PTR_W = `AF_RAS_PTR_W;
  localparam SLOT_W = PTR_W - 1;
  localparam DEPTH = `AF_RAS_DEPTH;
  localparam SP_W = `AF_RAS_SP_W;
  localparam [1:0] OP_PUSH = `AF_RAS_PUSH;
  localparam [1:0] OP_POP = `AF_RAS_POP;
  localparam [PTR_W-1:0] PTR_TWO = 2;
  localparam [SP_W-1:0] SP_TWO = 2;
  localparam STATE_W = 2 * PTR_W + 2;

  // Speculative state
  reg [PTR_W-1:0] top_reg;
  reg [PTR_W-1:0] wptr_reg;
  reg [SP_W-1:0] sp_reg;
  reg [PTR_W-1:0] bos_reg;
  reg [PTR_W-1:0] bos_inc_reg;
  reg [PTR_W-1:0] bos_neg_reg;
  reg top_live_reg;
  reg [PTR_W-1:0] below_reg;
  reg below_live_reg;

  // Speculative pool. Bit 0 of an address is always zero and is not stored.
  reg [ADDR_W-1:0] slot_addr_reg[0:SLOTS-1];
  reg [PTR_W-1:0] slot_link_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_link_valid_reg;

  // Hold the slot writes of a cycle and make them in the next one, so that
  // P1's late operations reach only these registers. Every read goes through
  // the pool as the held writes leave it, so the stack behaves as if they
  // had been made at once. The held writes are also kept decoded, one bit a
  // slot for each port with the enable applied, to keep the decode and the
  // enable's fan-out off the links of the per-slot view. The addresses take
  // the held slots by compare, so that each decoded bit steers only a link.
  reg [1:0] pend_en_reg;
  reg [2*SLOT_W-1:0] pend_slot_reg;
  reg [2*SLOTS-1:0] pend_hit_reg;
  reg [2*ADDR_W-1:0] pend_addr_reg;
  reg [2*PTR_W-1:0] pend_link_reg;
  reg [1:0] pend_keep_reg;
  reg [ADDR_W-1:0] addr_now[0:SLOTS-1];
  reg [PTR_W-1:0] link_now[0:SLOTS-1];
  reg [SLOTS-1:0] link_valid_now;

  integer v;
  always @* begin
    for (v = 0; v < SLOTS; v = v + 1) begin
      if (pend_hit_reg[SLOTS+v]) begin
        link_now[v] = pend_link_reg[PTR_W+:PTR_W];
        link_valid_now[v] = pend_keep_reg[1];
      end else if (pend_hit_reg[v]) begin
        link_now[v] = pend_link_reg[0+:PTR_W];
        link_valid_now[v] = pend_keep_reg[0];
      end else begin
        link_now[v] = slot_link_reg[v];
        link_valid_now[v] = slot_link_valid_reg[v];
      end

      if (pend_en_reg[1] && pend_slot_reg[SLOT_W+:SLOT_W] == v[SLOT_W-1:0]) begin
        addr_now[v] = pend_addr_reg[ADDR_W+:ADDR_W];
      end else if (pend_en_reg[0] && pend_slot_reg[0+:SLOT_W] == v[SLOT_W-1:0]) begin
        addr_now[v] = pend_addr_reg[0+:ADDR_W];
      end else begin
        addr_now[v] = slot_addr_reg[v];
      end
    end
  end

  // Find which held write, if any, lands in a slot
  // P1's reads take the stored slot and the held writes side by side and
  // pick at the end, which keeps the per-slot view off the chained link reads.
  function [1:0] held_hit;
    input [SLOT_W-1:0] slot;
    input [1:0] enable;
    input [2*SLOT_W-1:0] slots;
    begin
      held_hit[1] = enable[1] && slots[SLOT_W+:SLOT_W] == slot;
      held_hit[0] = enable[0] && slots[0+:SLOT_W] == slot;
    end
  endfunction

  // Find whether a pointer names a slot freed in this cycle
  function freed;
    input [PTR_W-1:0] ptr;
    input first;
    input second;
    input [PTR_W-1:0] bos;
    input [PTR_W-1:0] bos_after;
    begin
      freed = (first && ptr == bos) || (second && ptr == bos_after);
    end
  endfunction

  // Committed stack
  reg [ADDR_W-1:0] stack_addr_reg[0:DEPTH-1];
  reg [SP_W-1:0] csp_reg;

  // Drop bit 0 of every address
  wire addr_unused = ^{ras_p1_addr[PC_W], ras_p1_addr[0], ras_fix_addr[0], ras_cmt_addr[PC_W],
                       ras_cmt_addr[0]};

  // Hold a restore for the next cycle. It is applied there ahead of P1's
  // operation, because the checkpoint of a restart comes too late in its own
  // cycle for the link reads that a restore needs. The slots freed in the
  // restore's cycle are kept with it, as a top that names one of them is
  // moved to wptr as if the restore had come first.
  reg fix_valid_reg;
  reg [CKPT_W-1:0] fix_ckpt_reg;
  reg [1:0] fix_op_reg;
  reg [ADDR_W-1:0] fix_addr_reg;
  reg fix_free_first_reg;
  reg fix_free_second_reg;
  reg [PTR_W-1:0] fix_bos_reg;
  reg [PTR_W-1:0] fix_link_reg;

  wire [1:0] cmt_op0 = ras_cmt_op[1:0];
  wire [1:0] cmt_op1 = ras_cmt_op[3:2];
  wire cmt_push0 = cmt_op0 == OP_PUSH;
  wire cmt_pop0 = cmt_op0 == OP_POP;
  wire cmt_push1 = cmt_op1 == OP_PUSH;
  wire cmt_pop1 = cmt_op1 == OP_POP;
  wire free_first = cmt_push0 || cmt_push1;
  wire free_second = cmt_push0 && cmt_push1;

  // Read the link of the restore's top when it is presented, which takes the
  // first of three chained link reads off the cycle that applies it. The only
  // slot written at the end of that cycle is the push of a held restore, as a
  // presented restore drops P1's operations, so that write is forwarded.
  wire [SLOT_W-1:0] new_fix_slot = ras_fix_ckpt[SLOT_W-1:0];
  wire [SLOT_W-1:0] held_wptr_slot = fix_ckpt_reg[PTR_W+SLOT_W-1:PTR_W];
  wire [PTR_W-1:0] held_top = fix_ckpt_reg[`AF_RAS_TOP];
  wire held_push = fix_valid_reg && fix_op_reg == OP_PUSH;

  // Forward the held push into every slot's link ahead of the read, and
  // decode the late slot in two halves, so that the checkpoint passes only
  // the select of one link
  localparam FIX_LOW_W = SLOT_W / 2;
  localparam FIX_HIGH_W = SLOT_W - FIX_LOW_W;
  (* keep *) wire [(1<<FIX_LOW_W)-1:0] fix_slot_low = 1 << new_fix_slot[FIX_LOW_W-1:0];
  (* keep *) wire [(1<<FIX_HIGH_W)-1:0] fix_slot_high = 1 << new_fix_slot[SLOT_W-1:FIX_LOW_W];
  reg [PTR_W-1:0] new_fix_link;
  reg [PTR_W-1:0] fix_link_fwd;
  integer l;

  always @* begin
    new_fix_link = {PTR_W{1'b0}};
    for (l = 0; l < SLOTS; l = l + 1) begin
      fix_link_fwd = held_push && held_wptr_slot == l[SLOT_W-1:0] ? held_top : link_now[l];
      new_fix_link = new_fix_link | ({PTR_W{fix_slot_high[l>>FIX_LOW_W] &&
          fix_slot_low[l%(1<<FIX_LOW_W)]}} & fix_link_fwd);
    end
  end

  always @(posedge clk) begin
    fix_ckpt_reg <= ras_fix_ckpt;
    fix_op_reg <= ras_fix_op;
    fix_addr_reg <= ras_fix_addr[PC_W-1:1];
    fix_free_first_reg <= free_first;
    fix_free_second_reg <= free_second;
    fix_bos_reg <= bos_reg;
    fix_link_reg <= new_fix_link;
    if (!rst_n) fix_valid_reg <= 1'b0;
    else fix_valid_reg <= ras_fix_valid;
  end

  // Restore the held checkpoint and apply its operation. The live tests use
  // bos as it is now, after the frees of the restore's cycle.
  wire [PTR_W-1:0] fix_top = fix_ckpt_reg[`AF_RAS_TOP];
  wire [PTR_W-1:0] fix_wptr = fix_ckpt_reg[`AF_RAS_WPTR];
  wire [SP_W-1:0] fix_sp = fix_ckpt_reg[`AF_RAS_SP];
  // Take bos from a negated copy of its own, because bos_reg fans out to
  // every link compare and the live test is early on the held restore's path
  wire [PTR_W-1:0] fix_dist = fix_top + bos_neg_reg;
  wire [PTR_W-1:0] fix_count = fix_wptr + bos_neg_reg;
  wire fix_top_live = fix_dist < fix_count;
  wire [SLOT_W-1:0] fix_slot = fix_top[SLOT_W-1:0];
  wire fix_push = fix_op_reg == OP_PUSH;
  wire fix_pop = fix_op_reg == OP_POP;
  wire [PTR_W-1:0] fix_link = fix_link_reg;
  wire fix_link_live = fix_top_live && link_valid_now[fix_slot];
  wire [SLOT_W-1:0] fix_link_slot = fix_link[SLOT_W-1:0];
  wire [PTR_W-1:0] fix_link2 = link_now[fix_link_slot];
  wire fix_link2_live = fix_link_live && link_valid_now[fix_link_slot];
  wire [SLOT_W-1:0] fix_link2_slot = fix_link2[SLOT_W-1:0];
  wire [PTR_W-1:0] fix_link3 = link_now[fix_link2_slot];
  wire fix_link3_live = fix_link2_live && link_valid_now[fix_link2_slot];
  wire fix_top_freed = (fix_free_first_reg && fix_top == fix_bos_reg) ||
      (fix_free_second_reg && fix_top == fix_bos_reg + 1'b1);
  wire [PTR_W-1:0] fix_wptr_inc = fix_wptr + 1'b1;

  // Form the state that P1 works on this cycle: the registers, or the
  // restored state with the top and the two links below it
  reg [PTR_W-1:0] base_top;
  reg base_top_live;
  reg [PTR_W-1:0] base_wptr;
  reg [SP_W-1:0] base_sp;
  reg [PTR_W-1:0] base_below;
  reg base_below_live;
  reg [PTR_W-1:0] base_link2;
  reg base_link2_live;

  // Follow the links below the registered top. The top's live test and the
  // top that a pop leaves (below_reg) are kept in registers, so that ras_top
  // and ras_second each take one slot read.
  wire [SLOT_W-1:0] below_slot = below_reg[SLOT_W-1:0];
  wire [1:0] below_hit = held_hit(below_slot, pend_en_reg, pend_slot_reg);
  wire [PTR_W-1:0] reg_link2 = below_hit[1] ? pend_link_reg[PTR_W+:PTR_W] :
      below_hit[0] ? pend_link_reg[0+:PTR_W] : slot_link_reg[below_slot];
  wire reg_link2_live = below_live_reg && (below_hit[1] ? pend_keep_reg[1] :
      below_hit[0] ? pend_keep_reg[0] : slot_link_valid_reg[below_slot]);

  always @* begin
    if (!fix_valid_reg) begin
      base_top = top_reg;
      base_top_live = top_live_reg;
      base_wptr = wptr_reg;
      base_sp = sp_reg;
      base_below = below_reg;
      base_below_live = below_live_reg;
      base_link2 = reg_link2;
      base_link2_live = reg_link2_live;
    end else if (fix_push) begin
      base_top = fix_wptr;
      base_top_live = 1'b1;
      base_wptr = fix_wptr_inc;
      base_sp = fix_sp + 1'b1;
      base_below = fix_top_live ? fix_top : fix_wptr_inc;
      base_below_live = fix_top_live;
      base_link2 = fix_link;
      base_link2_live = fix_link_live;
    end else if (fix_pop) begin
      base_top = fix_link_live ? fix_link : fix_wptr;
      base_top_live = fix_link_live;
      base_wptr = fix_wptr;
      base_sp = fix_sp - 1'b1;
      base_below = fix_link2_live ? fix_link2 : fix_wptr;
      base_below_live = fix_link2_live;
      base_link2 = fix_link3;
      base_link2_live = fix_link3_live;
    end else begin
      base_top = fix_top_freed ? fix_wptr : fix_top;
      base_top_live = fix_top_live;
      base_wptr = fix_wptr;
      base_sp = fix_sp;
      base_below = fix_link_live ? fix_link : fix_wptr;
      base_below_live = fix_link_live;
      base_link2 = fix_link2;
      base_link2_live = fix_link2_live;
    end
  end

  // Read the top and the address below it from the registers alone. A pair
  // never follows a restore, so these serve it and keep the restore's link
  // reads off the pair decision.
  wire [SLOT_W-1:0] top_slot = top_reg[SLOT_W-1:0];
  wire [1:0] top_hit = held_hit(top_slot, pend_en_reg, pend_slot_reg);
  wire [ADDR_W-1:0] top_slot_addr = top_hit[1] ? pend_addr_reg[ADDR_W+:ADDR_W] :
      top_hit[0] ? pend_addr_reg[0+:ADDR_W] : slot_addr_reg[top_slot];
  wire [ADDR_W-1:0] below_slot_addr = below_hit[1] ? pend_addr_reg[ADDR_W+:ADDR_W] :
      below_hit[0] ? pend_addr_reg[0+:ADDR_W] : slot_addr_reg[below_slot];
  wire [ADDR_W-1:0] pair_top_addr = top_live_reg ? top_slot_addr : stack_addr_reg[sp_reg];
  wire [ADDR_W-1:0] pair_second_addr = below_live_reg ? below_slot_addr :
      stack_addr_reg[sp_reg-1'b1];

  // Read a held restore's top. Both candidates are read before the live test,
  // which waits for bos, and the slot of a restore's push is written only at
  // the end of this cycle, so its address is taken from the held restore.
  wire [SLOT_W-1:0] fix_read_slot = fix_pop ? fix_link_slot : fix_slot;
  wire [SP_W-1:0] fix_read_sp = fix_pop ? fix_sp - 1'b1 : fix_sp;
  wire fix_read_live = fix_pop ? fix_link_live : fix_top_live;
  wire [ADDR_W-1:0] fix_slot_addr = addr_now[fix_read_slot];
  wire [ADDR_W-1:0] fix_stack_addr = stack_addr_reg[fix_read_sp];
  wire [ADDR_W-1:0] fix_top_addr = fix_push ? fix_addr_reg :
      fix_read_live ? fix_slot_addr : fix_stack_addr;

  // Read the top and the address below it as P1 sees them
  wire [SLOT_W-1:0] link_slot = base_below[SLOT_W-1:0];
  wire [SP_W-1:0] sp_below = base_sp - 1'b1;
  wire [ADDR_W-1:0] top_addr = fix_valid_reg ? fix_top_addr : pair_top_addr;
  wire [1:0] link_hit = held_hit(link_slot, pend_en_reg, pend_slot_reg);
  wire [ADDR_W-1:0] link_slot_addr = link_hit[1] ? pend_addr_reg[ADDR_W+:ADDR_W] :
      link_hit[0] ? pend_addr_reg[0+:ADDR_W] : slot_addr_reg[link_slot];
  wire [ADDR_W-1:0] second_addr = base_below_live ? link_slot_addr : stack_addr_reg[sp_below];

  assign ras_top = {top_addr, 1'b0};
  assign ras_second = {second_addr, 1'b0};

  assign ras_pair_top = {pair_top_addr, 1'b0};
  assign ras_pair_second = {pair_second_addr, 1'b0};
  assign ras_ckpt = {base_sp, base_wptr, base_top};

  // Name the state that one operation starts from
  wire top_live = base_top_live;
  wire pop_live = base_below_live;
  wire [PTR_W-1:0] pop_top = base_below;
  wire pop2_live = base_link2_live;

  // Apply entry 0's operation
  wire [1:0] op0 = ras_p1_op[1:0];
  wire [1:0] op1 = ras_p1_op[3:2];
  wire push0 = op0 == OP_PUSH;
  wire pop0 = op0 == OP_POP;
  wire push1 = op1 == OP_PUSH;
  wire pop1 = op1 == OP_POP;
  wire [PTR_W-1:0] wptr_inc = base_wptr + 1'b1;
  wire [SP_W-1:0] sp_inc = base_sp + 1'b1;
  wire [CKPT_W-1:0] push_ckpt = {sp_inc, wptr_inc, base_wptr};
  wire [CKPT_W-1:0] pop_ckpt = {sp_below, base_wptr, pop_top};

  assign ras_ckpt1 = push0 ? push_ckpt : pop0 ? pop_ckpt : ras_ckpt;

  wire [PTR_W-1:0] top1 = ras_ckpt1[`AF_RAS_TOP];
  wire [SLOT_W-1:0] wptr1_slot = ras_ckpt1[PTR_W+SLOT_W-1:PTR_W];
  wire top1_live = push0 || (pop0 ? pop_live : top_live);

  // A restore presented in this cycle drops P1's operations
  wire p1_go = ras_p1_valid && !ras_fix_valid;

  // Pick the slot writes: port 0 for the held restore or else entry 0, port
  // 1 for entry 1 or, after a restore, entry 0
  wire p1_push0 = p1_go && push0;
  wire wr0_en = fix_valid_reg ? fix_push : p1_push0;
  wire [SLOT_W-1:0] wr0_slot = fix_valid_reg ? fix_wptr[SLOT_W-1:0] : base_wptr[SLOT_W-1:0];
  wire [ADDR_W-1:0] wr0_addr = fix_valid_reg ? fix_addr_reg : ras_p1_addr[PC_W-1:1];
  wire [PTR_W-1:0] wr0_link = fix_valid_reg ? fix_top : base_top;
  wire wr0_link_valid = fix_valid_reg ? fix_top_live : top_live;

  wire wr1_en = fix_valid_reg ? p1_push0 : p1_go && push1;
  wire [SLOT_W-1:0] wr1_slot = fix_valid_reg ? base_wptr[SLOT_W-1:0] : wptr1_slot;
  wire [ADDR_W-1:0] wr1_addr = fix_valid_reg ? ras_p1_addr[PC_W-1:1] : ras_p1_addr[2*PC_W-1:PC_W+1];
  wire [PTR_W-1:0] wr1_link = fix_valid_reg ? base_top : top1;
  wire wr1_link_valid = fix_valid_reg ? top_live : top1_live;

  // Free one slot for each committed call
  wire [PTR_W-1:0] bos_inc = bos_inc_reg;

  // Test every candidate pointer against the frees before P1's operations
  // pick one, so that the compares stay off the end of the P1 loop
  wire freed_top = freed(base_top, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_wptr = freed(base_wptr, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_pop = freed(pop_top, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_link2 = freed(base_link2, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_top1 = push0 ? freed_wptr : pop0 ? freed_pop : freed_top;

  // Compare the stored and the held links with the two slots that commit
  // can free. Reads pick these flags like the links, and the free flags of
  // the commit records, which fan out widely, are applied after the pick.
  // The stored links are compared a cycle early, as they are written, with
  // bos + 0 to bos + 3, and the frees of that cycle pick two of the four.
  // That keeps 256 compares off bos, whose bits also start the restore's
  // live test, and the late free flags off the compares.
  reg [4*SLOTS-1:0] link_near_bos_reg;
  reg [1:0] frees_reg;
  reg [SLOTS-1:0] link_at_bos;
  reg [SLOTS-1:0] link_at_bos_inc;
  wire [1:0] pend_at_bos;
  wire [1:0] pend_at_bos_inc;

  integer n;
  always @* begin
    for (n = 0; n < SLOTS; n = n + 1) begin
      if (frees_reg[1]) begin
        link_at_bos[n] = link_near_bos_reg[2*SLOTS+n];
        link_at_bos_inc[n] = link_near_bos_reg[3*SLOTS+n];
      end else if (frees_reg[0]) begin
        link_at_bos[n] = link_near_bos_reg[SLOTS+n];
        link_at_bos_inc[n] = link_near_bos_reg[2*SLOTS+n];
      end else begin
        link_at_bos[n] = link_near_bos_reg[n];
        link_at_bos_inc[n] = link_near_bos_reg[SLOTS+n];
      end
    end
  end

  assign pend_at_bos[1] = pend_link_reg[PTR_W+:PTR_W] == bos_reg;
  assign pend_at_bos[0] = pend_link_reg[0+:PTR_W] == bos_reg;
  assign pend_at_bos_inc[1] = pend_link_reg[PTR_W+:PTR_W] == bos_inc_reg;
  assign pend_at_bos_inc[0] = pend_link_reg[0+:PTR_W] == bos_inc_reg;

  wire link2_at_bos = below_hit[1] ? pend_at_bos[1] : below_hit[0] ? pend_at_bos[0] :
      link_at_bos[below_slot];
  wire link2_at_bos_inc = below_hit[1] ? pend_at_bos_inc[1] :
      below_hit[0] ? pend_at_bos_inc[0] : link_at_bos_inc[below_slot];
  wire reg_link2_freed = free_first && link2_at_bos || free_second && link2_at_bos_inc;

  // Form the two-operation outcomes from the registers. A held restore
  // meets one operation at most, so these never see the restored state, and
  // the third link of a pop after a pop is read by reg_link2 directly.
  wire [PTR_W-1:0] reg_wptr_inc = wptr_reg + 1'b1;
  wire [PTR_W-1:0] reg_wptr_inc2 = wptr_reg + PTR_TWO;
  wire [PTR_W-1:0] reg_pop2_top = reg_link2_live ? reg_link2 : wptr_reg;
  wire reg_freed_top = freed(top_reg, free_first, free_second, bos_reg, bos_inc_reg);
  wire reg_freed_wptr = freed(wptr_reg, free_first, free_second, bos_reg, bos_inc_reg);
  wire reg_freed_wptr_inc = freed(reg_wptr_inc, free_first, free_second, bos_reg, bos_inc_reg);
  wire reg_freed_below = freed(below_reg, free_first, free_second, bos_reg, bos_inc_reg);
  wire reg_freed_pop2 = reg_link2_live ? reg_link2_freed : reg_freed_wptr;

  wire [SLOT_W-1:0] link2_slot = reg_link2[SLOT_W-1:0];
  wire [1:0] link2_hit = held_hit(link2_slot, pend_en_reg, pend_slot_reg);
  wire [PTR_W-1:0] link3 = link2_hit[1] ? pend_link_reg[PTR_W+:PTR_W] :
      link2_hit[0] ? pend_link_reg[0+:PTR_W] : slot_link_reg[link2_slot];
  wire link3_live = reg_link2_live && (link2_hit[1] ? pend_keep_reg[1] :
      link2_hit[0] ? pend_keep_reg[0] : slot_link_valid_reg[link2_slot]);
  wire link3_at_bos = link2_hit[1] ? pend_at_bos[1] : link2_hit[0] ? pend_at_bos[0] :
      link_at_bos[link2_slot];
  wire link3_at_bos_inc = link2_hit[1] ? pend_at_bos_inc[1] :
      link2_hit[0] ? pend_at_bos_inc[0] : link_at_bos_inc[link2_slot];
  wire link3_freed = free_first && link3_at_bos || free_second && link3_at_bos_inc;

  // Settle each outcome against the frees. A top that names a freed slot
  // moves to wptr and takes the link below it along.
  function [STATE_W-1:0] settle;
    input [PTR_W-1:0] new_top;
    input new_top_live;
    input [PTR_W-1:0] new_wptr;
    input [PTR_W-1:0] new_below;
    input new_below_live;
    input top_freed;
    input below_freed;
    reg below_kept;
    begin
      below_kept = new_below_live && !below_freed && !top_freed;
      settle = {
        top_freed ? new_wptr : new_top,
        new_top_live && !top_freed,
        below_kept ? new_below : new_wptr,
        below_kept
      };
    end
  endfunction

  wire [STATE_W-1:0] stay_state = settle(
      base_top, top_live, base_wptr, pop_top, pop_live, freed_top, freed_pop
  );
  wire [STATE_W-1:0] push_state = settle(
      base_wptr, 1'b1, wptr_inc, base_top, top_live, freed_wptr, freed_top
  );
  wire [STATE_W-1:0] pop_state = settle(
      pop_top, pop_live, base_wptr, base_link2, pop2_live, freed_pop, freed_link2
  );
  wire [STATE_W-1:0] push_push_state = settle(
      reg_wptr_inc, 1'b1, reg_wptr_inc2, wptr_reg, 1'b1, reg_freed_wptr_inc, reg_freed_wptr
  );
  // A pop after a push follows the link that the push writes, the old top
  wire [STATE_W-1:0] push_pop_state = settle(
      top_live_reg ? top_reg : reg_wptr_inc,
      top_live_reg,
      reg_wptr_inc,
      below_reg,
      below_live_reg,
      top_live_reg ? reg_freed_top : reg_freed_wptr_inc,
      reg_freed_below
  );
  wire [STATE_W-1:0] pop_push_state = settle(
      wptr_reg, 1'b1, reg_wptr_inc, below_reg, below_live_reg, reg_freed_wptr, reg_freed_below
  );
  wire [STATE_W-1:0] pop_pop_state = settle(
      reg_pop2_top, reg_link2_live, wptr_reg, link3, link3_live, reg_freed_pop2, link3_freed
  );

  // Pick the outcome of P1's operations. Every outcome is settled before
  // the operation codes arrive. Entry 0's operation picks among the outcomes
  // of each operation of entry 1, whose code comes last from the L0's second
  // port, and the restore's valid picks last of all.
  wire [STATE_W-1:0] push1_state = push0 ? push_push_state : pop0 ? pop_push_state : push_state;
  wire [STATE_W-1:0] pop1_state = push0 ? push_pop_state : pop0 ? pop_pop_state : pop_state;
  wire [STATE_W-1:0] none1_state = push0 ? push_state : pop0 ? pop_state : stay_state;
  wire [STATE_W-1:0] op_state = push1 ? push1_state : pop1 ? pop1_state : none1_state;
  wire [STATE_W-1:0] next_state = p1_go ? op_state : stay_state;

  wire [PTR_W-1:0] top_next;
  wire top_live_next;
  wire [PTR_W-1:0] below_next;
  wire below_live_next;

  assign {top_next, top_live_next, below_next, below_live_next} = next_state;

  // Move wptr and sp on the same order of picks. Two operations never meet
  // a held restore, so their results start from the registers.
  wire [PTR_W-1:0] push1_wptr = push0 ? reg_wptr_inc2 : wptr_inc;
  wire [PTR_W-1:0] none1_wptr = push0 ? wptr_inc : base_wptr;
  wire [SP_W-1:0] push1_sp = push0 ? sp_reg + SP_TWO : pop0 ? sp_reg : sp_inc;
  wire [SP_W-1:0] pop1_sp = push0 ? sp_reg : pop0 ? sp_reg - SP_TWO : sp_below;
  wire [SP_W-1:0] none1_sp = push0 ? sp_inc : pop0 ? sp_below : base_sp;
  wire [PTR_W-1:0] op_wptr = push1 ? push1_wptr : none1_wptr;
  wire [SP_W-1:0] op_sp = push1 ? push1_sp : pop1 ? pop1_sp : none1_sp;
  wire [PTR_W-1:0] wptr_next = p1_go ? op_wptr : base_wptr;
  wire [SP_W-1:0] sp_next = p1_go ? op_sp : base_sp;

  wire [PTR_W-1:0] bos_inc2 = bos_inc_reg + 1'b1;
  wire [PTR_W-1:0] bos_next = free_second ? bos_inc2 : free_first ? bos_inc : bos_reg;
  wire [PTR_W-1:0] bos_inc_next = free_second ? bos_inc2 + 1'b1 : free_first ? bos_inc2 : bos_inc_reg;
  wire [PTR_W-1:0] bos_neg_dec = bos_neg_reg - 1'b1;
  wire [PTR_W-1:0] bos_neg_next = free_second ? bos_neg_dec - 1'b1 : free_first ? bos_neg_dec : bos_neg_reg;

  // Compare the links of the next cycle with the four slots above bos
  wire [PTR_W-1:0] bos_inc3 = bos_inc2 + 1'b1;
  reg [4*SLOTS-1:0] link_near_bos_next;

  integer f;
  always @* begin
    for (f = 0; f < SLOTS; f = f + 1) begin
      link_near_bos_next[f] = link_now[f] == bos_reg;
      link_near_bos_next[SLOTS+f] = link_now[f] == bos_inc_reg;
      link_near_bos_next[2*SLOTS+f] = link_now[f] == bos_inc2;
      link_near_bos_next[3*SLOTS+f] = link_now[f] == bos_inc3;
    end
  end

  // Write the slots and clear every link that names a freed slot. Each
  // source of a link is tested before the slot writes pick one.
  wire freed_fix_top = freed(fix_top, free_first, free_second, bos_reg, bos_inc_reg);
  wire wr0_keep = wr0_link_valid && !(fix_valid_reg ? freed_fix_top : freed_top);
  wire wr1_keep = wr1_link_valid && !(fix_valid_reg ? freed_top : freed_top1);
  reg [SLOTS-1:0] link_valid_next;
  reg [SLOTS-1:0] slot_freed;

  integer e;
  always @* begin
    for (e = 0; e < SLOTS; e = e + 1) begin
      if (pend_hit_reg[SLOTS+e]) begin
        slot_freed[e] = free_first && pend_at_bos[1] || free_second && pend_at_bos_inc[1];
      end else if (pend_hit_reg[e]) begin
        slot_freed[e] = free_first && pend_at_bos[0] || free_second && pend_at_bos_inc[0];
      end else begin
        slot_freed[e] = free_first && link_at_bos[e] || free_second && link_at_bos_inc[e];
      end
    end
  end

  integer s;
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      link_valid_next[s] = link_valid_now[s] && !slot_freed[s];
    end
  end

  // Decode the slots of the held writes and apply their enables. Port 1
  // writes wptr, or the slot above it after a push of entry 0, so its decode
  // is wptr's rotated by one slot, which keeps entry 0's late operation code
  // off the compares.
  reg [SLOTS-1:0] wr0_dec;
  reg [SLOTS-1:0] wptr_dec;

  integer k;
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      wr0_dec[k]  = wr0_slot == k[SLOT_W-1:0];
      wptr_dec[k] = base_wptr[SLOT_W-1:0] == k[SLOT_W-1:0];
    end
  end

  wire wr1_above = !fix_valid_reg && push0;
  wire [SLOTS-1:0] wr1_dec = wr1_above ? {wptr_dec[SLOTS-2:0], wptr_dec[SLOTS-1]} : wptr_dec;
  wire [2*SLOTS-1:0] pend_hit_next = {wr1_dec & {SLOTS{wr1_en}}, wr0_dec & {SLOTS{wr0_en}}};

  integer w;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (w = 0; w < SLOTS; w = w + 1) begin
        slot_addr_reg[w] <= {ADDR_W{1'b0}};
        slot_link_reg[w] <= {PTR_W{1'b0}};
      end
      slot_link_valid_reg <= {SLOTS{1'b0}};
      link_near_bos_reg <= {{(3 * SLOTS) {1'b0}}, {SLOTS{1'b1}}};
      frees_reg <= 2'b00;
      pend_en_reg <= 2'b00;
      pend_hit_reg <= {2 * SLOTS{1'b0}};
    end else begin
      for (w = 0; w < SLOTS; w = w + 1) begin
        slot_addr_reg[w] <= addr_now[w];
        slot_link_reg[w] <= link_now[w];
      end
      slot_link_valid_reg <= link_valid_next;
      link_near_bos_reg <= link_near_bos_next;
      frees_reg <= {free_second, free_first};
      pend_en_reg <= {wr1_en, wr0_en};
      pend_hit_reg <= pend_hit_next;
    end
  end

  always @(posedge clk) begin
    pend_slot_reg <= {wr1_slot, wr0_slot};
    pend_addr_reg <= {wr1_addr, wr0_addr};
    pend_link_reg <= {wr1_link, wr0_link};
    pend_keep_reg <= {wr1_keep, wr0_keep};
  end

  // Apply the committed operations in order
  wire [SP_W-1:0] csp_inc = csp_reg + 1'b1;
  wire [SP_W-1:0] csp0 = cmt_push0 ? csp_inc : cmt_pop0 ? csp_reg - 1'b1 : csp_reg;
  wire [SP_W-1:0] csp0_inc = csp0 + 1'b1;
  wire [SP_W-1:0] csp_next = cmt_push1 ? csp0_inc : cmt_pop1 ? csp0 - 1'b1 : csp0;

  integer d;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (d = 0; d < DEPTH; d = d + 1) stack_addr_reg[d] <= {ADDR_W{1'b0}};
    end else begin
      for (d = 0; d < DEPTH; d = d + 1) begin
        if (cmt_push1 && csp0_inc == d[SP_W-1:0]) begin
          stack_addr_reg[d] <= ras_cmt_addr[2*PC_W-1:PC_W+1];
        end else if (cmt_push0 && csp_inc == d[SP_W-1:0]) begin
          stack_addr_reg[d] <= ras_cmt_addr[PC_W-1:1];
        end
      end
    end
  end

  // Update the pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      top_reg <= {PTR_W{1'b0}};
      wptr_reg <= {PTR_W{1'b0}};
      sp_reg <= {SP_W{1'b0}};
      bos_reg <= {PTR_W{1'b0}};
      bos_inc_reg <= {{(PTR_W - 1) {1'b0}}, 1'b1};
      bos_neg_reg <= {PTR_W{1'b0}};
      top_live_reg <= 1'b0;
      below_reg <= {PTR_W{1'b0}};
      below_live_reg <= 1'b0;
      csp_reg <= {SP_W{1'b0}};
    end else begin
      top_reg <= top_next;
      wptr_reg <= wptr_next;
      sp_reg <= sp_next;
      bos_reg <= bos_next;
      bos_inc_reg <= bos_inc_next;
      bos_neg_reg <= bos_neg_next;
      top_live_reg <= top_live_next;
      below_reg <= below_next;
      below_live_reg <= below_live_next;
      csp_reg <= csp_next;
    end
  end

endmodule
