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
  // had been made at once.
  reg [1:0] pend_en_reg;
  reg [2*SLOT_W-1:0] pend_slot_reg;
  reg [2*ADDR_W-1:0] pend_addr_reg;
  reg [2*PTR_W-1:0] pend_link_reg;
  reg [1:0] pend_keep_reg;
  reg [ADDR_W-1:0] addr_now[0:SLOTS-1];
  reg [PTR_W-1:0] link_now[0:SLOTS-1];
  reg [SLOTS-1:0] link_valid_now;

  integer v;
  always @* begin
    for (v = 0; v < SLOTS; v = v + 1) begin
      if (pend_en_reg[1] && pend_slot_reg[SLOT_W+:SLOT_W] == v[SLOT_W-1:0]) begin
        addr_now[v] = pend_addr_reg[ADDR_W+:ADDR_W];
        link_now[v] = pend_link_reg[PTR_W+:PTR_W];
        link_valid_now[v] = pend_keep_reg[1];
      end else if (pend_en_reg[0] && pend_slot_reg[0+:SLOT_W] == v[SLOT_W-1:0]) begin
        addr_now[v] = pend_addr_reg[0+:ADDR_W];
        link_now[v] = pend_link_reg[0+:PTR_W];
        link_valid_now[v] = pend_keep_reg[0];
      end else begin
        addr_now[v] = slot_addr_reg[v];
        link_now[v] = slot_link_reg[v];
        link_valid_now[v] = slot_link_valid_reg[v];
      end
    end
  end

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
  wire [PTR_W-1:0] reg_link2 = link_now[below_slot];
  wire reg_link2_live = below_live_reg && link_valid_now[below_slot];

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
  wire [ADDR_W-1:0] pair_top_addr = top_live_reg ? addr_now[top_reg[SLOT_W-1:0]] :
      stack_addr_reg[sp_reg];
  wire [ADDR_W-1:0] pair_second_addr = below_live_reg ? addr_now[below_slot] :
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
  wire [ADDR_W-1:0] second_addr = base_below_live ? addr_now[link_slot] :
      stack_addr_reg[sp_below];

  assign ras_top = {top_addr, 1'b0};
  assign ras_second = {second_addr, 1'b0};

  assign ras_pair_top = {pair_top_addr, 1'b0};
  assign ras_pair_second = {pair_second_addr, 1'b0};
  assign ras_ckpt = {base_sp, base_wptr, base_top};

  // Follow one more link for a pop after a pop
  wire top_live = base_top_live;
  wire pop_live = base_below_live;
  wire [PTR_W-1:0] pop_top = base_below;
  wire pop2_live = base_link2_live;
  wire [PTR_W-1:0] pop2_top = pop2_live ? base_link2 : base_wptr;
  wire [SLOT_W-1:0] pop2_slot = pop2_top[SLOT_W-1:0];
  wire [PTR_W-1:0] link3 = link_now[pop2_slot];
  wire pop3_live = pop2_live && link_valid_now[pop2_slot];

  // Apply entry 0's operation
  wire [1:0] op0 = ras_p1_op[1:0];
  wire [1:0] op1 = ras_p1_op[3:2];
  wire push0 = op0 == OP_PUSH;
  wire pop0 = op0 == OP_POP;
  wire push1 = op1 == OP_PUSH;
  wire pop1 = op1 == OP_POP;
  wire [PTR_W-1:0] wptr_inc = base_wptr + 1'b1;
  wire [CKPT_W-1:0] push_ckpt = {base_sp + 1'b1, wptr_inc, base_wptr};
  wire [CKPT_W-1:0] pop_ckpt = {sp_below, base_wptr, pop_top};

  assign ras_ckpt1 = push0 ? push_ckpt : pop0 ? pop_ckpt : ras_ckpt;

  wire [PTR_W-1:0] top1 = ras_ckpt1[`AF_RAS_TOP];
  wire [PTR_W-1:0] wptr1 = ras_ckpt1[`AF_RAS_WPTR];
  wire [SP_W-1:0] sp1 = ras_ckpt1[`AF_RAS_SP];
  wire top1_live = push0 || (pop0 ? pop_live : top_live);

  // Apply entry 1's operation. A pop after a push follows the link that the
  // push writes in this cycle, which is the old top.
  wire [PTR_W-1:0] pop1_top = push0 ? (top_live ? base_top : wptr_inc) : pop0 ? pop2_top : pop_top;
  wire pop1_live = push0 ? top_live : pop0 ? pop2_live : pop_live;
  wire p1_top_live = push1 || (pop1 ? pop1_live : top1_live);
  wire [PTR_W-1:0] p1_top = push1 ? wptr1 : pop1 ? pop1_top : top1;
  wire [PTR_W-1:0] p1_wptr = push1 ? wptr1 + 1'b1 : wptr1;
  wire [SP_W-1:0] p1_sp = push1 ? sp1 + 1'b1 : pop1 ? sp1 - 1'b1 : sp1;

  // Select the new state before the frees. A restore presented in this cycle
  // drops P1's operations.
  wire p1_go = ras_p1_valid && !ras_fix_valid;
  wire [PTR_W-1:0] spec_top = p1_go ? p1_top : base_top;
  wire [PTR_W-1:0] spec_wptr = p1_go ? p1_wptr : base_wptr;
  wire [SP_W-1:0] spec_sp = p1_go ? p1_sp : base_sp;
  wire spec_top_live = p1_go ? p1_top_live : top_live;

  // Pick the slot writes: port 0 for the held restore or else entry 0, port
  // 1 for entry 1 or, after a restore, entry 0
  wire p1_push0 = p1_go && push0;
  wire wr0_en = fix_valid_reg ? fix_push : p1_push0;
  wire [SLOT_W-1:0] wr0_slot = fix_valid_reg ? fix_wptr[SLOT_W-1:0] : base_wptr[SLOT_W-1:0];
  wire [ADDR_W-1:0] wr0_addr = fix_valid_reg ? fix_addr_reg : ras_p1_addr[PC_W-1:1];
  wire [PTR_W-1:0] wr0_link = fix_valid_reg ? fix_top : base_top;
  wire wr0_link_valid = fix_valid_reg ? fix_top_live : top_live;

  wire wr1_en = fix_valid_reg ? p1_push0 : p1_go && push1;
  wire [SLOT_W-1:0] wr1_slot = fix_valid_reg ? base_wptr[SLOT_W-1:0] : wptr1[SLOT_W-1:0];
  wire [ADDR_W-1:0] wr1_addr = fix_valid_reg ? ras_p1_addr[PC_W-1:1] : ras_p1_addr[2*PC_W-1:PC_W+1];
  wire [PTR_W-1:0] wr1_link = fix_valid_reg ? base_top : top1;
  wire wr1_link_valid = fix_valid_reg ? top_live : top1_live;

  // Free one slot for each committed call
  wire [PTR_W-1:0] bos_inc = bos_inc_reg;

  // Find whether the new top names a freed slot
  // Test every candidate pointer against the frees before P1's operations
  // pick one, so that the compares stay off the end of the P1 loop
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

  wire freed_top = freed(base_top, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_wptr = freed(base_wptr, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_wptr_inc = freed(wptr_inc, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_pop = freed(pop_top, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_pop2 = freed(pop2_top, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_link2 = freed(base_link2, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_link3 = freed(link3, free_first, free_second, bos_reg, bos_inc_reg);
  wire freed_top1 = push0 ? freed_wptr : pop0 ? freed_pop : freed_top;
  wire freed_pop1 = push0 ? (top_live ? freed_top : freed_wptr_inc) : pop0 ? freed_pop2 : freed_pop;
  wire freed_p1_top = push1 ? (push0 ? freed_wptr_inc : freed_wptr) : pop1 ? freed_pop1 :
      freed_top1;
  wire top_freed = p1_go ? freed_p1_top : freed_top;
  wire [PTR_W-1:0] top_next = top_freed ? spec_wptr : spec_top;
  wire top_live_next = spec_top_live && !top_freed;

  // Find the link of the new top, as the slot writes and frees leave it
  reg [PTR_W-1:0] p1_below;
  reg p1_below_live;

  always @* begin
    if (push1) begin
      p1_below = top1;
      p1_below_live = top1_live;
    end else if (pop1) begin
      p1_below = pop0 ? link3 : push0 ? pop_top : base_link2;
      p1_below_live = pop0 ? pop3_live : push0 ? pop_live : pop2_live;
    end else begin
      p1_below = pop0 ? base_link2 : push0 ? base_top : pop_top;
      p1_below_live = pop0 ? pop2_live : push0 ? top_live : pop_live;
    end
  end

  wire [PTR_W-1:0] spec_below = p1_go ? p1_below : pop_top;
  wire spec_below_live_raw = p1_go ? p1_below_live : pop_live;
  reg freed_p1_below;

  always @* begin
    if (push1) freed_p1_below = freed_top1;
    else if (pop1) freed_p1_below = pop0 ? freed_link3 : push0 ? freed_pop : freed_link2;
    else freed_p1_below = pop0 ? freed_link2 : push0 ? freed_top : freed_pop;
  end

  wire below_freed = p1_go ? freed_p1_below : freed_pop;
  wire spec_below_live = spec_below_live_raw && !below_freed;

  wire below_live_next = spec_below_live && !top_freed;
  wire [PTR_W-1:0] below_next = below_live_next ? spec_below : spec_wptr;
  wire [PTR_W-1:0] bos_inc2 = bos_inc_reg + 1'b1;
  wire [PTR_W-1:0] bos_next = free_second ? bos_inc2 : free_first ? bos_inc : bos_reg;
  wire [PTR_W-1:0] bos_inc_next = free_second ? bos_inc2 + 1'b1 : free_first ? bos_inc2 : bos_inc_reg;
  wire [PTR_W-1:0] bos_neg_dec = bos_neg_reg - 1'b1;
  wire [PTR_W-1:0] bos_neg_next = free_second ? bos_neg_dec - 1'b1 : free_first ? bos_neg_dec : bos_neg_reg;

  // Write the slots and clear every link that names a freed slot. Each
  // source of a link is tested before the slot writes pick one.
  wire freed_fix_top = freed(fix_top, free_first, free_second, bos_reg, bos_inc_reg);
  wire wr0_keep = wr0_link_valid && !(fix_valid_reg ? freed_fix_top : freed_top);
  wire wr1_keep = wr1_link_valid && !(fix_valid_reg ? freed_top : freed_top1);
  reg [SLOTS-1:0] link_valid_next;
  reg [SLOTS-1:0] slot_freed;

  integer f;
  always @* begin
    for (f = 0; f < SLOTS; f = f + 1) begin
      slot_freed[f] = freed(link_now[f], free_first, free_second, bos_reg, bos_inc_reg);
    end
  end

  integer s;
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      link_valid_next[s] = link_valid_now[s] && !slot_freed[s];
    end
  end

  integer w;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (w = 0; w < SLOTS; w = w + 1) begin
        slot_addr_reg[w] <= {ADDR_W{1'b0}};
        slot_link_reg[w] <= {PTR_W{1'b0}};
      end
      slot_link_valid_reg <= {SLOTS{1'b0}};
      pend_en_reg <= 2'b00;
    end else begin
      for (w = 0; w < SLOTS; w = w + 1) begin
        slot_addr_reg[w] <= addr_now[w];
        slot_link_reg[w] <= link_now[w];
      end
      slot_link_valid_reg <= link_valid_next;
      pend_en_reg <= {wr1_en, wr0_en};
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
      wptr_reg <= spec_wptr;
      sp_reg <= spec_sp;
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
