// Return stack checker

`include "af_defines.vh"

module af_ras_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic [      `AF_PC_W-1:0] ras_top,
    input logic [      `AF_PC_W-1:0] ras_second,
    input logic [`AF_RAS_CKPT_W-1:0] ras_ckpt,
    input logic                      ras_p1_valid,
    input logic [               3:0] ras_p1_op,
    input logic [    2*`AF_PC_W-1:0] ras_p1_addr,
    input logic [`AF_RAS_CKPT_W-1:0] ras_ckpt1,
    input logic                      ras_fix_valid,
    input logic [`AF_RAS_CKPT_W-1:0] ras_fix_ckpt,
    input logic [               1:0] ras_fix_op,
    input logic [      `AF_PC_W-1:0] ras_fix_addr,
    input logic                      fix_held,
    input logic [               3:0] ras_cmt_op,
    input logic [    2*`AF_PC_W-1:0] ras_cmt_addr,
    input logic [ `AF_RAS_PTR_W-1:0] top,
    input logic [ `AF_RAS_PTR_W-1:0] wptr,
    input logic [  `AF_RAS_SP_W-1:0] sp,
    input logic [ `AF_RAS_PTR_W-1:0] bos,
    input logic                      top_live_flag,
    input logic [ `AF_RAS_PTR_W-1:0] below,
    input logic                      below_live,
    input logic [ `AF_RAS_PTR_W-1:0] link         [`AF_RAS_SLOTS],
    input logic [ `AF_RAS_SLOTS-1:0] link_valid,
    input logic [ `AF_RAS_PTR_W-1:0] stored_link  [`AF_RAS_SLOTS],
    input logic [ `AF_RAS_PTR_W-1:0] bos_inc,
    input logic [               1:0] held_en,
    input logic [ `AF_RAS_PTR_W-2:0] held_slot1,
    input logic [ `AF_RAS_PTR_W-2:0] held_slot0,
    input logic [ `AF_RAS_SLOTS-1:0] held_hit1,
    input logic [ `AF_RAS_SLOTS-1:0] held_hit0,
    input logic [ `AF_RAS_SLOTS-1:0] at_bos,
    input logic [ `AF_RAS_SLOTS-1:0] at_bos_inc,
    input logic [      `AF_PC_W-2:0] stack_addr   [`AF_RAS_DEPTH],
    input logic [  `AF_RAS_SP_W-1:0] csp
);

  localparam int PC_W = `AF_PC_W;
  localparam int PTR_W = `AF_RAS_PTR_W;
  localparam int SLOT_W = PTR_W - 1;
  localparam int SLOTS = `AF_RAS_SLOTS;
  localparam int SP_W = `AF_RAS_SP_W;
  localparam logic [1:0] OP_NONE = `AF_RAS_NONE;
  localparam logic [1:0] OP_PUSH = `AF_RAS_PUSH;
  localparam logic [1:0] OP_POP = `AF_RAS_POP;

  // At most 40 entries are live in the FTQ and the update queue, each with
  // one push at most, plus P1's pair. The live test of a checkpoint held that
  // long is exact while no pointer strays more than 64 slots from bos.
  localparam logic [PTR_W-1:0] LIVE_MAX = PTR_W'(42);

  wire [1:0] op0 = ras_p1_op[1:0];
  wire [1:0] op1 = ras_p1_op[3:2];
  wire [1:0] cmt_op0 = ras_cmt_op[1:0];
  wire [1:0] cmt_op1 = ras_cmt_op[3:2];
  wire [1:0] calls = 2'(cmt_op0 == OP_PUSH) + 2'(cmt_op1 == OP_PUSH);
  wire cmt_idle = ras_cmt_op == {OP_NONE, OP_NONE};

  wire [PTR_W-1:0] ckpt_top = ras_ckpt[`AF_RAS_TOP];
  wire [PTR_W-1:0] ckpt_wptr = ras_ckpt[`AF_RAS_WPTR];
  wire [SP_W-1:0] ckpt_sp = ras_ckpt[`AF_RAS_SP];
  wire [PTR_W-1:0] ckpt1_top = ras_ckpt1[`AF_RAS_TOP];
  wire [PTR_W-1:0] ckpt1_wptr = ras_ckpt1[`AF_RAS_WPTR];
  wire [SP_W-1:0] ckpt1_sp = ras_ckpt1[`AF_RAS_SP];
  wire [PTR_W-1:0] fix_top = ras_fix_ckpt[`AF_RAS_TOP];
  wire [PTR_W-1:0] fix_wptr = ras_fix_ckpt[`AF_RAS_WPTR];
  wire [SP_W-1:0] fix_sp = ras_fix_ckpt[`AF_RAS_SP];

  // Ignore bit 0 of the addresses
  wire addr_unused = ^{ras_p1_addr[PC_W], ras_p1_addr[0], ras_fix_addr[0], ras_cmt_addr[PC_W],
                       ras_cmt_addr[0]};

  // Pool distances from bos
  wire [PTR_W-1:0] live_count = wptr - bos;
  wire [PTR_W-1:0] behind = wptr - top;
  wire [PTR_W-1:0] fix_count = fix_wptr - bos;
  wire [PTR_W-1:0] fix_behind = fix_wptr - fix_top;
  wire top_live = PTR_W'(top - bos) < live_count;
  wire pop_live = top_live && link_valid[top[SLOT_W-1:0]];
  wire [PTR_W-1:0] pop_top = pop_live ? link[top[SLOT_W-1:0]] : wptr;

  // Previous cycle
  logic live;
  logic [PTR_W-1:0] prev_bos;
  logic [1:0] prev_calls;

  always_ff @(posedge clk) begin
    live <= rst_n;
    prev_bos <= bos;
    prev_calls <= calls;
  end

  // Every antecedent also samples rst_n. disable iff sees the current value of
  // rst_n, so it misses a one-cycle reset that ends at the sampling edge.

  // Operation codes
  a_p1_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_p1_valid |-> op0 != 2'd3 && op1 != 2'd3)
  else $error("af_ras_chk: P1 operation code 3");

  a_fix_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_fix_valid |-> ras_fix_op != 2'd3)
  else $error("af_ras_chk: restore operation code 3");

  a_cmt_op :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> cmt_op0 != 2'd3 && cmt_op1 != 2'd3)
  else $error("af_ras_chk: committed operation code 3");

  // The registered live flag of the top follows the pointers
  a_top_live :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> top_live_flag == top_live)
  else $error("af_ras_chk: top live flag %0d, pointers say %0d", top_live_flag, top_live);

  // The registered pop target is the top's link, or wptr
  a_below :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> below_live == pop_live && below == pop_top)
  else
    $error(
        "af_ras_chk: pop target %0d (live %0d), pointers say %0d (live %0d)",
        below,
        below_live,
        pop_top,
        pop_live
    );

  // Pool bounds
  a_live_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> live_count <= LIVE_MAX)
  else $error("af_ras_chk: %0d live slots, bos %0d wptr %0d", live_count, bos, wptr);

  a_top_window :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> behind <= LIVE_MAX)
  else $error("af_ras_chk: top %0d lies outside the window of wptr %0d", top, wptr);

  a_fix_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_fix_valid |-> fix_count <= LIVE_MAX && fix_behind <= LIVE_MAX)
  else
    $error(
        "af_ras_chk: restored checkpoint top %0d wptr %0d is outside the pool at bos %0d",
        fix_top,
        fix_wptr,
        bos
    );

  // A held restore frees from the restored state, which ras_ckpt shows
  a_call_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && calls != 2'd0 |->
      (fix_held || PTR_W'(calls) <= live_count) && PTR_W'(calls) <= PTR_W'(ckpt_wptr - bos) &&
      (!ras_fix_valid || PTR_W'(calls) <= fix_count))
  else $error("af_ras_chk: committed call with no live slot to free");

  // Links name older slots that are not freed
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    wire [PTR_W-1:0] slot_dist = PTR_W'(SLOT_W'(s) - bos[SLOT_W-1:0]);
    wire slot_live = slot_dist < live_count;
    wire [PTR_W-1:0] link_dist = link[s] - bos;

    a_link_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && link_valid[s] |-> link_dist < LIVE_MAX && link[s][SLOT_W-1:0] != SLOT_W'(s))
    else $error("af_ras_chk: slot %0d links to %0d, outside the pool at bos %0d", s, link[s], bos);

    a_link_older :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && slot_live && link_valid[s] |-> link_dist < slot_dist)
    else $error("af_ras_chk: live slot %0d links to %0d, which is not older", s, link[s]);

    // The decoded held writes and the early bos compares follow the
    // registers that they stand for
    a_held_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> held_hit1[s] == (held_en[1] && held_slot1 == SLOT_W'(s)) &&
        held_hit0[s] == (held_en[0] && held_slot0 == SLOT_W'(s)))
    else $error("af_ras_chk: decoded held write of slot %0d differs from the held slots", s);

    a_at_bos :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> at_bos[s] == (stored_link[s] == bos) && at_bos_inc[s] == (stored_link[s] == bos_inc))
    else $error("af_ras_chk: early bos compare of slot %0d differs from its link", s);
  end

  // A freed slot is named by no top
  a_free_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live && prev_calls != 2'd0 |->
      top != prev_bos && (prev_calls == 2'd1 || top != prev_bos + 1'b1))
  else $error("af_ras_chk: top %0d names a slot freed in the last cycle", top);

  // Checkpoint ports
  a_ckpt :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !fix_held |-> ckpt_top == top && ckpt_wptr == wptr && ckpt_sp == sp)
  else $error("af_ras_chk: ras_ckpt differs from the state");

  a_ckpt1_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && op0 == OP_NONE |-> ras_ckpt1 == ras_ckpt)
  else $error("af_ras_chk: ras_ckpt1 moved without an operation");

  a_ckpt1_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && op0 == OP_PUSH |->
      ckpt1_top == ckpt_wptr && ckpt1_wptr == ckpt_wptr + 1'b1 && ckpt1_sp == ckpt_sp + 1'b1)
  else $error("af_ras_chk: ras_ckpt1 is not the state after a push");

  a_ckpt1_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && op0 == OP_POP |->
      (fix_held || ckpt1_top == pop_top) && ckpt1_wptr == ckpt_wptr && ckpt1_sp == ckpt_sp - 1'b1)
  else $error("af_ras_chk: ras_ckpt1 is not the state after a pop");

  // Entry 1 continues from ras_ckpt1
  a_p1_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_p1_valid && !ras_fix_valid && op1 == OP_NONE |=>
      wptr == $past(
      ckpt1_wptr
  ) && sp == $past(
      ckpt1_sp
  ) && (top == $past(
      ckpt1_top
  ) || top == wptr))
  else $error("af_ras_chk: the state after P1 differs from ras_ckpt1");

  // A held restore meets one P1 operation at most, as its cycle compares all
  // L0 blocks and writes one entry
  a_fix_one_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fix_held && ras_p1_valid && !ras_fix_valid |-> op1 == OP_NONE)
  else $error("af_ras_chk: two P1 operations in the cycle of a held restore");

  // A restore is held for one cycle, in which P1 sees its checkpoint loaded
  // and its operation applied
  a_fix_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_fix_valid |=> fix_held && ckpt_wptr == $past(
      fix_wptr + PTR_W'(ras_fix_op == OP_PUSH)
  ) && ckpt_sp == $past(
      fix_sp + SP_W'(ras_fix_op == OP_PUSH) - SP_W'(ras_fix_op == OP_POP)
  ))
  else $error("af_ras_chk: restore did not load its checkpoint");

  a_fix_push_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_fix_valid && ras_fix_op == OP_PUSH && cmt_idle |=>
      ras_top == {$past(
      ras_fix_addr[PC_W-1:1]
  ), 1'b0})
  else $error("af_ras_chk: top after a restore with a push is not its address");

  // A push puts its address on top of the old top
  a_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_p1_valid && !ras_fix_valid && cmt_idle &&
      (op0 == OP_PUSH && op1 == OP_NONE || op0 == OP_NONE && op1 == OP_PUSH) |=>
      ras_top == {$past(
      op0 == OP_PUSH ? ras_p1_addr[PC_W-1:1] : ras_p1_addr[2*PC_W-1:PC_W+1]
  ), 1'b0} && ras_second == $past(
      ras_top
  ))
  else $error("af_ras_chk: a push did not put its address over the old top");

  // A pop exposes the address below the top
  a_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_p1_valid && !ras_fix_valid && cmt_idle &&
      (op0 == OP_POP && op1 == OP_NONE || op0 == OP_NONE && op1 == OP_POP) |=>
      ras_top == $past(
      ras_second
  ))
  else $error("af_ras_chk: a pop did not expose the second address");

  // A call and its return in one pair leave the top as it was
  a_call_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ras_p1_valid && !ras_fix_valid && cmt_idle && op0 == OP_PUSH && op1 == OP_POP |=>
      ras_top == $past(
      ras_top
  ) && sp == $past(
      sp
  ))
  else $error("af_ras_chk: a call and its return in one pair moved the top");

  // Nothing moves without an operation
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !ras_p1_valid && !ras_fix_valid && cmt_idle |=>
      $stable(
      ras_ckpt
  ) && $stable(
      ras_top
  ) && $stable(
      ras_second
  ))
  else $error("af_ras_chk: state changed without an operation");

  // A committed call lands at the committed position
  a_cmt_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (cmt_op1 == OP_PUSH || cmt_op0 == OP_PUSH && cmt_op1 == OP_NONE) |=>
      stack_addr[csp] == $past(
      cmt_op1 == OP_PUSH ? ras_cmt_addr[2*PC_W-1:PC_W+1] : ras_cmt_addr[PC_W-1:1]
  ))
  else $error("af_ras_chk: committed call not at the committed position");

  a_cmt_move :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> csp == $past(
      csp + SP_W'(cmt_op0 == OP_PUSH) + SP_W'(cmt_op1 == OP_PUSH) -
                             SP_W'(cmt_op0 == OP_POP) - SP_W'(cmt_op1 == OP_POP)
  ))
  else $error("af_ras_chk: committed position moved by a wrong amount");

endmodule

bind af_ras af_ras_chk u_ras_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ras_top      (ras_top),
    .ras_second   (ras_second),
    .ras_ckpt     (ras_ckpt),
    .ras_p1_valid (ras_p1_valid),
    .ras_p1_op    (ras_p1_op),
    .ras_p1_addr  (ras_p1_addr),
    .ras_ckpt1    (ras_ckpt1),
    .ras_fix_valid(ras_fix_valid),
    .ras_fix_ckpt (ras_fix_ckpt),
    .ras_fix_op   (ras_fix_op),
    .ras_fix_addr (ras_fix_addr),
    .fix_held     (fix_valid_reg),
    .ras_cmt_op   (ras_cmt_op),
    .ras_cmt_addr (ras_cmt_addr),
    .top          (top_reg),
    .wptr         (wptr_reg),
    .sp           (sp_reg),
    .bos          (bos_reg),
    .top_live_flag(top_live_reg),
    .below        (below_reg),
    .below_live   (below_live_reg),
    .link         (link_now),
    .link_valid   (link_valid_now),
    .stored_link  (slot_link_reg),
    .bos_inc      (bos_inc_reg),
    .held_en      (pend_en_reg),
    .held_slot1   (pend_slot_reg[2*`AF_RAS_PTR_W-3:`AF_RAS_PTR_W-1]),
    .held_slot0   (pend_slot_reg[`AF_RAS_PTR_W-2:0]),
    .held_hit1    (pend_hit_reg[2*`AF_RAS_SLOTS-1:`AF_RAS_SLOTS]),
    .held_hit0    (pend_hit_reg[`AF_RAS_SLOTS-1:0]),
    .at_bos       (link_at_bos),
    .at_bos_inc   (link_at_bos_inc),
    .stack_addr   (stack_addr_reg),
    .csp          (csp_reg)
);
