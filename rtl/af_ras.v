// Anoa-IFU return stack

`include "af_defines.vh"

module af_ras (
    input wire clk,
    input wire rst_n,

    // Current state, read by P1
    output wire [`AF_PC_W-1:0] ras_top,
    output wire [`AF_PC_W-1:0] ras_second,
    output wire [`AF_RAS_CKPT_W-1:0] ras_ckpt,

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
  reg top_live_reg;
  reg [PTR_W-1:0] below_reg;
  reg below_live_reg;

  // Speculative pool. Bit 0 of an address is always zero and is not stored.
  reg [ADDR_W-1:0] slot_addr_reg[0:SLOTS-1];
  reg [PTR_W-1:0] slot_link_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_link_valid_reg;

  // Committed stack
  reg [ADDR_W-1:0] stack_addr_reg[0:DEPTH-1];
  reg [SP_W-1:0] csp_reg;

  // Drop bit 0 of every address
  wire addr_unused = ^{ras_p1_addr[PC_W], ras_p1_addr[0], ras_fix_addr[0], ras_cmt_addr[PC_W],
                       ras_cmt_addr[0]};

  // Follow the links below the top. The top's live test and the top that a
  // pop leaves (below_reg) are kept in registers, so that ras_top and
  // ras_second each take one slot read.
  wire top_live = top_live_reg;
  wire [SLOT_W-1:0] top_slot = top_reg[SLOT_W-1:0];
  wire pop_live = below_live_reg;
  wire [PTR_W-1:0] pop_top = below_reg;
  wire [SLOT_W-1:0] link_slot = below_reg[SLOT_W-1:0];
  wire [PTR_W-1:0] link2 = slot_link_reg[link_slot];
  wire pop2_live = pop_live && slot_link_valid_reg[link_slot];
  wire [PTR_W-1:0] pop2_top = pop2_live ? link2 : wptr_reg;
  wire [SLOT_W-1:0] pop2_slot = pop2_top[SLOT_W-1:0];
  wire [PTR_W-1:0] link3 = slot_link_reg[pop2_slot];
  wire pop3_live = pop2_live && slot_link_valid_reg[pop2_slot];

  // Read the top and the address below it
  wire [SP_W-1:0] sp_below = sp_reg - 1'b1;
  wire [ADDR_W-1:0] top_addr = top_live ? slot_addr_reg[top_slot] : stack_addr_reg[sp_reg];
  wire [ADDR_W-1:0] second_addr = pop_live ? slot_addr_reg[link_slot] : stack_addr_reg[sp_below];

  assign ras_top = {top_addr, 1'b0};
  assign ras_second = {second_addr, 1'b0};
  assign ras_ckpt = {sp_reg, wptr_reg, top_reg};

  // Apply entry 0's operation
  wire [1:0] op0 = ras_p1_op[1:0];
  wire [1:0] op1 = ras_p1_op[3:2];
  wire push0 = op0 == OP_PUSH;
  wire pop0 = op0 == OP_POP;
  wire push1 = op1 == OP_PUSH;
  wire pop1 = op1 == OP_POP;
  wire [PTR_W-1:0] wptr_inc = wptr_reg + 1'b1;
  wire [CKPT_W-1:0] push_ckpt = {sp_reg + 1'b1, wptr_inc, wptr_reg};
  wire [CKPT_W-1:0] pop_ckpt = {sp_below, wptr_reg, pop_top};

  assign ras_ckpt1 = push0 ? push_ckpt : pop0 ? pop_ckpt : ras_ckpt;

  wire [PTR_W-1:0] top1 = ras_ckpt1[`AF_RAS_TOP];
  wire [PTR_W-1:0] wptr1 = ras_ckpt1[`AF_RAS_WPTR];
  wire [SP_W-1:0] sp1 = ras_ckpt1[`AF_RAS_SP];
  wire top1_live = push0 || (pop0 ? pop_live : top_live);

  // Apply entry 1's operation. A pop after a push follows the link that the
  // push writes in this cycle, which is the old top.
  wire [PTR_W-1:0] pop1_top = push0 ? (top_live ? top_reg : wptr_inc) : pop0 ? pop2_top : pop_top;
  wire pop1_live = push0 ? top_live : pop0 ? pop2_live : pop_live;
  wire p1_top_live = push1 || (pop1 ? pop1_live : top1_live);
  wire [PTR_W-1:0] p1_top = push1 ? wptr1 : pop1 ? pop1_top : top1;
  wire [PTR_W-1:0] p1_wptr = push1 ? wptr1 + 1'b1 : wptr1;
  wire [SP_W-1:0] p1_sp = push1 ? sp1 + 1'b1 : pop1 ? sp1 - 1'b1 : sp1;

  // Restore a checkpoint and apply the fix operation
  wire [PTR_W-1:0] fix_top = ras_fix_ckpt[`AF_RAS_TOP];
  wire [PTR_W-1:0] fix_wptr = ras_fix_ckpt[`AF_RAS_WPTR];
  wire [SP_W-1:0] fix_sp = ras_fix_ckpt[`AF_RAS_SP];
  wire [PTR_W-1:0] fix_dist = fix_top - bos_reg;
  wire [PTR_W-1:0] fix_count = fix_wptr - bos_reg;
  wire fix_top_live = fix_dist < fix_count;
  wire [SLOT_W-1:0] fix_slot = fix_top[SLOT_W-1:0];
  wire fix_pop_live = fix_top_live && slot_link_valid_reg[fix_slot];
  wire fix_push = ras_fix_op == OP_PUSH;
  wire fix_pop = ras_fix_op == OP_POP;
  wire [PTR_W-1:0] fix_link = slot_link_reg[fix_slot];
  wire [SLOT_W-1:0] fix_link_slot = fix_link[SLOT_W-1:0];
  wire [PTR_W-1:0] fix_link2 = slot_link_reg[fix_link_slot];
  wire fix_pop2_live = fix_pop_live && slot_link_valid_reg[fix_link_slot];
  wire [PTR_W-1:0] fix_pop_top = fix_pop_live ? fix_link : fix_wptr;
  wire [PTR_W-1:0] fixed_top = fix_push ? fix_wptr : fix_pop ? fix_pop_top : fix_top;
  wire [PTR_W-1:0] fixed_wptr = fix_push ? fix_wptr + 1'b1 : fix_wptr;
  wire [SP_W-1:0] fixed_sp = fix_push ? fix_sp + 1'b1 : fix_pop ? fix_sp - 1'b1 : fix_sp;
  wire fixed_top_live = fix_push || (fix_pop ? fix_pop_live : fix_top_live);

  // Select the new state before the frees
  reg [PTR_W-1:0] spec_top;
  reg [PTR_W-1:0] spec_wptr;
  reg [SP_W-1:0] spec_sp;
  reg spec_top_live;

  always @* begin
    if (ras_fix_valid) begin
      spec_top = fixed_top;
      spec_wptr = fixed_wptr;
      spec_sp = fixed_sp;
      spec_top_live = fixed_top_live;
    end else if (ras_p1_valid) begin
      spec_top = p1_top;
      spec_wptr = p1_wptr;
      spec_sp = p1_sp;
      spec_top_live = p1_top_live;
    end else begin
      spec_top = top_reg;
      spec_wptr = wptr_reg;
      spec_sp = sp_reg;
      spec_top_live = top_live;
    end
  end

  // Pick the slot writes: port 0 for entry 0 or the restore, port 1 for
  // entry 1
  wire wr0_en = ras_fix_valid ? fix_push : ras_p1_valid && push0;
  wire [SLOT_W-1:0] wr0_slot = ras_fix_valid ? fix_wptr[SLOT_W-1:0] : wptr_reg[SLOT_W-1:0];
  wire [ADDR_W-1:0] wr0_addr = ras_fix_valid ? ras_fix_addr[PC_W-1:1] : ras_p1_addr[PC_W-1:1];
  wire [PTR_W-1:0] wr0_link = ras_fix_valid ? fix_top : top_reg;
  wire wr0_link_valid = ras_fix_valid ? fix_top_live : top_live;

  wire wr1_en = !ras_fix_valid && ras_p1_valid && push1;
  wire [SLOT_W-1:0] wr1_slot = wptr1[SLOT_W-1:0];
  wire [ADDR_W-1:0] wr1_addr = ras_p1_addr[2*PC_W-1:PC_W+1];

  // Free one slot for each committed call
  wire [1:0] cmt_op0 = ras_cmt_op[1:0];
  wire [1:0] cmt_op1 = ras_cmt_op[3:2];
  wire cmt_push0 = cmt_op0 == OP_PUSH;
  wire cmt_pop0 = cmt_op0 == OP_POP;
  wire cmt_push1 = cmt_op1 == OP_PUSH;
  wire cmt_pop1 = cmt_op1 == OP_POP;
  wire free_first = cmt_push0 || cmt_push1;
  wire free_second = cmt_push0 && cmt_push1;
  wire [PTR_W-1:0] bos_inc = bos_reg + 1'b1;

  // Find whether the new top names a freed slot. The restore's candidates are
  // compared before its late checkpoint selects one, to keep the slot read
  // off the compare.
  reg [SLOTS-1:0] link_first;
  reg [SLOTS-1:0] link_second;

  integer f;
  always @* begin
    for (f = 0; f < SLOTS; f = f + 1) begin
      link_first[f]  = slot_link_reg[f] == bos_reg;
      link_second[f] = slot_link_reg[f] == bos_inc;
    end
  end

  wire fix_link_freed = (free_first && link_first[fix_slot]) ||
      (free_second && link_second[fix_slot]);
  wire fix_wptr_freed = (free_first && fix_wptr == bos_reg) || (free_second && fix_wptr == bos_inc);
  wire fix_top_freed = (free_first && fix_top == bos_reg) || (free_second && fix_top == bos_inc);
  wire fixed_top_freed = fix_push ? fix_wptr_freed :
      fix_pop ? (fix_pop_live ? fix_link_freed : fix_wptr_freed) : fix_top_freed;
  wire spec_top_freed = (free_first && spec_top == bos_reg) || (free_second && spec_top == bos_inc);
  wire top_freed = ras_fix_valid ? fixed_top_freed : spec_top_freed;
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
      p1_below = pop0 ? link3 : push0 ? below_reg : link2;
      p1_below_live = pop0 ? pop3_live : push0 ? below_live_reg : pop2_live;
    end else begin
      p1_below = pop0 ? link2 : push0 ? top_reg : below_reg;
      p1_below_live = pop0 ? pop2_live : push0 ? top_live : below_live_reg;
    end
  end

  wire p1_below_freed = (free_first && p1_below == bos_reg) || (free_second && p1_below == bos_inc);
  wire fix_link2_freed = (free_first && link_first[fix_link_slot]) ||
      (free_second && link_second[fix_link_slot]);
  wire [PTR_W-1:0] fixed_below = fix_push ? fix_top : fix_pop ? fix_link2 : fix_link;
  wire fixed_below_live = fix_push ? fix_top_live && !fix_top_freed :
      fix_pop ? fix_pop2_live && !fix_link2_freed : fix_pop_live && !fix_link_freed;
  wire idle_below_freed = (free_first && below_reg == bos_reg) ||
      (free_second && below_reg == bos_inc);

  reg [PTR_W-1:0] spec_below;
  reg spec_below_live;

  always @* begin
    if (ras_fix_valid) begin
      spec_below = fixed_below;
      spec_below_live = fixed_below_live;
    end else if (ras_p1_valid) begin
      spec_below = p1_below;
      spec_below_live = p1_below_live && !p1_below_freed;
    end else begin
      spec_below = below_reg;
      spec_below_live = below_live_reg && !idle_below_freed;
    end
  end

  wire below_live_next = spec_below_live && !top_freed;
  wire [PTR_W-1:0] below_next = below_live_next ? spec_below : spec_wptr;
  wire [PTR_W-1:0] bos_next = free_second ? bos_inc + 1'b1 : free_first ? bos_inc : bos_reg;

  // Write the slots and clear every link that names a freed slot
  reg [SLOTS-1:0] link_valid_next;
  reg [PTR_W-1:0] link_new;
  reg link_valid_new;

  integer s;
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (wr1_en && wr1_slot == s[SLOT_W-1:0]) begin
        link_new = top1;
        link_valid_new = top1_live;
      end else if (wr0_en && wr0_slot == s[SLOT_W-1:0]) begin
        link_new = wr0_link;
        link_valid_new = wr0_link_valid;
      end else begin
        link_new = slot_link_reg[s];
        link_valid_new = slot_link_valid_reg[s];
      end
      link_valid_next[s] = link_valid_new && !(free_first && link_new == bos_reg) &&
          !(free_second && link_new == bos_inc);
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
    end else begin
      for (w = 0; w < SLOTS; w = w + 1) begin
        if (wr1_en && wr1_slot == w[SLOT_W-1:0]) begin
          slot_addr_reg[w] <= wr1_addr;
          slot_link_reg[w] <= top1;
        end else if (wr0_en && wr0_slot == w[SLOT_W-1:0]) begin
          slot_addr_reg[w] <= wr0_addr;
          slot_link_reg[w] <= wr0_link;
        end
      end
      slot_link_valid_reg <= link_valid_next;
    end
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
      top_live_reg <= 1'b0;
      below_reg <= {PTR_W{1'b0}};
      below_live_reg <= 1'b0;
      csp_reg <= {SP_W{1'b0}};
    end else begin
      top_reg <= top_next;
      wptr_reg <= spec_wptr;
      sp_reg <= spec_sp;
      bos_reg <= bos_next;
      top_live_reg <= top_live_next;
      below_reg <= below_next;
      below_live_reg <= below_live_next;
      csp_reg <= csp_next;
    end
  end

endmodule
