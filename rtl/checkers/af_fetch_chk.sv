// Fetch control checker

`include "af_defines.vh"

module af_fetch_chk #(
    parameter UOP_CACHE_EN = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rs_valid,
    input logic                     rs_flush,
    input logic [     `AF_PC_W-1:0] rs_target,
    input logic [   `AF_PRIV_W-1:0] rs_priv,
    input logic [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input logic                     ftq_restart_ok,
    input logic [              1:0] ftq_fetch_valid,
    input logic [`AF_FTQ_PTR_W-1:0] ftq_fetch_idx,
    input logic [              1:0] fetch_ftq_take,
    input logic                     bpu_ovr_valid,
    input logic [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input logic [    `AF_OFF_W-1:0] bpu_ovr_end_off,
    input logic                     ctrl_uc_dis,
    input logic [              1:0] fetch_uc_valid,
    input logic                     uc_fetch_ready,
    input logic [   2*`AF_PC_W-1:0] fetch_uc_pc,
    input logic [2*`AF_FTQ_PTR_W-1:0] fetch_uc_ftq_idx,
    input logic                     fetch_uc_first,
    input logic [              1:0] uc_fetch_hit,
    input logic                     fetch_ic_kill,
    input logic                     fetch_ic_valid,
    input logic                     ic_fetch_ready,
    input logic [     `AF_PC_W-1:0] fetch_ic_pc,
    input logic [    `AF_OFF_W-1:0] fetch_ic_start_off,
    input logic [    `AF_OFF_W-1:0] fetch_ic_end_off,
    input logic [`AF_FTQ_PTR_W-1:0] fetch_ic_ftq_idx,
    input logic                     fetch_ic_tail,
    input logic                     fetch_ic_first,
    input logic [   `AF_PRIV_W-1:0] cur_priv,
    input logic [              2:0] dq_count_reg,
    input logic [              1:0] res_valid_reg,
    input logic                     push_first,
    input logic                     push_second
);

  localparam int PC_W = `AF_PC_W;
  localparam int PTR_W = `AF_FTQ_PTR_W;
  localparam int BLOCK_LSB = 5;
  localparam int BLOCK_W = PC_W - BLOCK_LSB;
  localparam logic [`AF_OFF_W-1:0] LAST_OFF = '1;

  wire accept = fetch_ic_valid && ic_fetch_ready;

  // Lookups in their result cycle
  logic [PTR_W-1:0] pending_idx[2];
  logic [1:0] pending_valid;
  wire [BLOCK_W-1:0] ic_block = fetch_ic_pc[PC_W-1:BLOCK_LSB];

  // Track the pending first access of a restart
  logic first_due;
  logic [PC_W-1:0] first_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_due <= 1'b0;
      first_target <= '0;
    end else if (rs_valid) begin
      first_due <= 1'b1;
      first_target <= rs_target;
    end else if (fetch_ic_valid && fetch_ic_first) begin
      first_due <= 1'b0;
    end
  end

  // Track the last accepted access since the restart
  logic last_valid;
  logic last_tail;
  logic [`AF_OFF_W-1:0] last_end;
  logic [PTR_W-1:0] last_idx;
  logic [BLOCK_W-1:0] last_block;

  // An override discards an access only when its entry is younger, the
  // access of the override's cycle included
  wire [PTR_W-1:0] last_ovr_dist = last_idx - bpu_ovr_idx;
  wire [PTR_W-1:0] accept_ovr_dist = fetch_ic_ftq_idx - bpu_ovr_idx;
  wire last_discarded = bpu_ovr_valid && last_ovr_dist != '0 && !last_ovr_dist[PTR_W-1];
  wire accept_discarded = bpu_ovr_valid && accept_ovr_dist != '0 && !accept_ovr_dist[PTR_W-1];

  // An override that ends an entry below 15 takes its need for a tail away
  wire ovr_cut = bpu_ovr_valid && bpu_ovr_end_off != LAST_OFF;

  always_ff @(posedge clk) begin
    if (!rst_n || rs_valid || fetch_ic_kill || (last_discarded && !(accept && !accept_discarded))) begin
      last_valid <= 1'b0;
      last_tail  <= 1'b0;
      last_end   <= '0;
      last_idx   <= '0;
      last_block <= '0;
    end else if (accept && !accept_discarded) begin
      last_valid <= 1'b1;
      last_tail  <= fetch_ic_tail;
      last_end   <= (ovr_cut && fetch_ic_ftq_idx == bpu_ovr_idx) ? bpu_ovr_end_off : fetch_ic_end_off;
      last_idx   <= fetch_ic_ftq_idx;
      last_block <= ic_block;
    end else if (ovr_cut && last_idx == bpu_ovr_idx) begin
      last_end <= bpu_ovr_end_off;
    end
  end

  wire last_needs_tail = last_valid && !last_tail && (last_end == LAST_OFF);

  // Every antecedent also samples rst_n. disable iff sees the current value of
  // rst_n, so it misses a one-cycle reset that ends at the sampling edge.

  // Handshake stability
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_ic_valid && !ic_fetch_ready && !rs_valid && !bpu_ovr_valid && !fetch_ic_kill |=>
      fetch_ic_valid && $stable(
      fetch_ic_pc
  ) && $stable(
      fetch_ic_start_off
  ) && $stable(
      fetch_ic_end_off
  ) && $stable(
      fetch_ic_ftq_idx
  ) && $stable(
      fetch_ic_tail
  ) && $stable(
      fetch_ic_first
  ))
  else $error("af_fetch_chk: access payload changed before it was accepted");

  // Entries taken only when offered, and never in a restart cycle
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_ftq_take != 2'd0 |->
      fetch_ftq_take != 2'd3 && ftq_fetch_valid[fetch_ftq_take-1] && !rs_valid)
  else $error("af_fetch_chk: FTQ entry taken that was not offered");

  // First access of a restart, in cycle 1 or the first cycle with room
  a_first_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && first_due && ftq_restart_ok && !rs_valid |->
      fetch_ic_valid && fetch_ic_first && !fetch_ic_tail && fetch_ic_pc == first_target &&
      fetch_ic_start_off == first_target[BLOCK_LSB-1:1] && fetch_ic_end_off == LAST_OFF &&
      fetch_ic_ftq_idx == ftq_tail)
  else $error("af_fetch_chk: first access of a restart missing or wrong");

  a_first_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && first_due && !ftq_restart_ok |-> !fetch_ic_valid)
  else $error("af_fetch_chk: access before the FTQ has room for the restart");

  // Tail access only right after a range ending at offset 15, in the next block
  a_tail_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept && fetch_ic_tail |->
      last_needs_tail && fetch_ic_ftq_idx == last_idx && ic_block == last_block + 1'b1)
  else $error("af_fetch_chk: tail access not after a range ending at offset 15");

  a_tail_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_ic_valid && fetch_ic_tail |->
      fetch_ic_start_off == '0 && fetch_ic_pc[BLOCK_LSB-1:0] == '0)
  else $error("af_fetch_chk: tail access does not start at halfword 0");

  // Without a tail, the next access is the next entry in the sequential block
  a_tail_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept && last_needs_tail && !fetch_ic_tail |->
      fetch_ic_ftq_idx == last_idx + 1'b1 && ic_block == last_block + 1'b1)
  else $error("af_fetch_chk: tail skipped before a non-sequential access");

  // P2 decides nothing that survives a restart before the first entry, so
  // the first override after a restart can only name that entry or a later
  // one
  a_no_override_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rs_valid |=> !bpu_ovr_valid [* 2])
  else $error("af_fetch_chk: override in cycle 1 or 2 of a restart");

  // No tail access of the first entry after a restart once an override
  // moved its end below 15. Later entries are read from the FTQ after their
  // override, so their range is the FTQ's.
  logic first_seen;
  logic [PTR_W-1:0] first_idx;
  logic cut_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      first_seen <= 1'b0;
      cut_valid  <= 1'b0;
    end else begin
      if (fetch_ic_valid && fetch_ic_first && !fetch_ic_tail) begin
        first_seen <= 1'b1;
        first_idx  <= fetch_ic_ftq_idx;
      end
      if (first_seen && ovr_cut && bpu_ovr_idx == first_idx) cut_valid <= 1'b1;
    end
  end

  c_first_cut : cover property (@(posedge clk) disable iff (!rst_n) first_seen && ovr_cut && bpu_ovr_idx == first_idx);

  a_no_tail_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cut_valid && fetch_ic_valid && fetch_ic_tail && fetch_ic_first |-> fetch_ic_ftq_idx != first_idx)
  else $error("af_fetch_chk: tail access of a first entry whose override ends it below 15");

  // Range of an entry access. After a spilling hit an entry that ends at
  // halfword 0 is accessed from halfword 1, and holds no instruction.
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_ic_valid && !fetch_ic_tail |->
      fetch_ic_start_off == fetch_ic_pc[BLOCK_LSB-1:1] &&
      (fetch_ic_end_off >= fetch_ic_start_off || fetch_ic_start_off == 4'd1))
  else $error("af_fetch_chk: access range does not match its PC");

  // FTQ indexes never decrease between restarts on either path. A run of
  // hits may skip more entries than the pointer can tell apart, so an access
  // after a hit is not compared with the access before it.
  logic look_valid_q;
  logic [PTR_W-1:0] look_last_q;
  logic access_valid_q;
  logic [PTR_W-1:0] access_last_q;
  wire look_moves = fetch_uc_valid[0] && uc_fetch_ready && !fetch_uc_first;
  wire [PTR_W-1:0] look_step = fetch_uc_ftq_idx[PTR_W-1:0] - look_last_q;
  wire [PTR_W-1:0] access_step = fetch_ic_ftq_idx - access_last_q;
  wire [PTR_W-1:0] access_look_step = fetch_ic_ftq_idx - look_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      look_valid_q <= 1'b0;
      look_last_q <= '0;
      access_valid_q <= 1'b0;
      access_last_q <= '0;
    end else begin
      // An entry is looked up only after every access of an older entry
      if (look_moves) begin
        look_valid_q <= 1'b1;
        look_last_q <= fetch_uc_valid[1] ? fetch_uc_ftq_idx[2*PTR_W-1:PTR_W] : fetch_uc_ftq_idx[PTR_W-1:0];
      end else if (accept && !fetch_ic_tail && (!look_valid_q || !access_look_step[PTR_W-1])) begin
        look_valid_q <= 1'b1;
        look_last_q <= fetch_ic_ftq_idx;
      end
      if (accept) begin
        access_valid_q <= 1'b1;
        access_last_q <= fetch_ic_ftq_idx;
      end else if ((uc_fetch_hit & pending_valid) != 2'b00) begin
        access_valid_q <= 1'b0;
      end
    end
  end

  a_idx_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !rs_valid |->
      !(accept && access_valid_q && access_step[PTR_W-1]) &&
      !(look_moves && look_valid_q && (look_step == '0 || look_step[PTR_W-1])))
  else $error("af_fetch_chk: FTQ index went backwards");

  // Privilege level
  a_priv_reset :
  assert property (@(posedge clk) !rst_n |=> cur_priv == `AF_PRIV_M)
  else $error("af_fetch_chk: privilege level not machine mode after reset");

  a_priv_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rs_valid && rs_flush |=> cur_priv == $past(
      rs_priv
  ))
  else $error("af_fetch_chk: privilege level not taken from the flush");

  a_priv_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !(rs_valid && rs_flush) |=> $stable(
      cur_priv
  ))
  else $error("af_fetch_chk: privilege level changed without a flush");

  // Micro-op cache lookups
  wire [PTR_W-1:0] look_idx0 = fetch_uc_ftq_idx[PTR_W-1:0];
  wire [PTR_W-1:0] look_idx1 = fetch_uc_ftq_idx[2*PTR_W-1:PTR_W];
  wire [BLOCK_W-1:0] look_block0 = fetch_uc_pc[PC_W-1:BLOCK_LSB];
  wire [BLOCK_W-1:0] look_block1 = fetch_uc_pc[2*PC_W-1:PC_W+BLOCK_LSB];
  wire [1:0] look_taken = fetch_uc_valid & {2{uc_fetch_ready}};

  a_look_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_uc_valid[1] |-> fetch_uc_valid[0] && look_idx1 == look_idx0 + 1'b1)
  else $error("af_fetch_chk: lookup 1 without lookup 0, or not the next entry");

  a_look_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_uc_valid[1] |-> look_block1 == look_block0 || look_block1[0] != look_block0[0])
  else $error("af_fetch_chk: two lookups in one bank of different blocks");

  a_look_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (UOP_CACHE_EN == 0 || ctrl_uc_dis) |-> fetch_uc_valid == 2'b00)
  else $error("af_fetch_chk: lookup with the micro-op cache off");

  a_first_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_uc_first |->
      fetch_uc_valid == 2'b01 && uc_fetch_ready && fetch_ic_valid && fetch_ic_first && !fetch_ic_tail &&
      look_idx0 == fetch_ic_ftq_idx && fetch_uc_pc[PC_W-1:0] == fetch_ic_pc)
  else $error("af_fetch_chk: first lookup not alone, not taken or not the first access");

  // Kill only in the cycle after a hit of the first lookup of a restart
  logic first_result;
  always_ff @(posedge clk) begin
    if (!rst_n) first_result <= 1'b0;
    else first_result <= fetch_uc_first && look_taken[0] && !rs_valid;
  end

  a_kill_first_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) |-> fetch_ic_kill == $past(first_result && uc_fetch_hit[0] && !rs_valid))
  else $error("af_fetch_chk: kill without a hit of the first lookup, or a first hit without kill");

  // One path per entry: each entry is looked up at most once, and an entry
  // that hit is never accessed. The first entry of a restart is both.
  logic [`AF_FTQ_DEPTH-1:0] looked;
  logic [`AF_FTQ_DEPTH-1:0] pending;
  logic [`AF_FTQ_DEPTH-1:0] hit;
  logic [`AF_FTQ_DEPTH-1:0] accessed;

  always_ff @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      looked <= '0;
      hit <= '0;
      accessed <= '0;
      pending_valid <= 2'b00;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (pending_valid[e] && uc_fetch_hit[e]) hit[pending_idx[e][4:0]] <= 1'b1;
      end
      for (int e = 0; e < 2; e++) begin
        if (fetch_ftq_take > e) begin
          looked[5'(ftq_fetch_idx+e)] <= 1'b0;
          hit[5'(ftq_fetch_idx+e)] <= 1'b0;
          accessed[5'(ftq_fetch_idx+e)] <= 1'b0;
        end
      end
      if (look_taken[0]) looked[look_idx0[4:0]] <= 1'b1;
      if (look_taken[1]) looked[look_idx1[4:0]] <= 1'b1;
      if (accept && !fetch_ic_tail && !fetch_ic_first) accessed[fetch_ic_ftq_idx[4:0]] <= 1'b1;
      pending_valid <= look_taken;
      pending_idx[0] <= look_idx0;
      pending_idx[1] <= look_idx1;
    end
  end

  wire look_again = (look_taken[0] && !fetch_uc_first && looked[look_idx0[4:0]]) ||
                    (look_taken[1] && looked[look_idx1[4:0]]);
  wire hit_now = pending_valid[0] && uc_fetch_hit[0] && pending_idx[0] == fetch_ic_ftq_idx ||
                 pending_valid[1] && uc_fetch_hit[1] && pending_idx[1] == fetch_ic_ftq_idx;
  wire access_hit = accept && !fetch_ic_tail && !fetch_ic_first &&
                    (hit[fetch_ic_ftq_idx[4:0]] || hit_now || accessed[fetch_ic_ftq_idx[4:0]]);

  a_look_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !rs_valid |-> !look_again)
  else $error("af_fetch_chk: entry looked up twice");

  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !rs_valid |-> !access_hit)
  else $error("af_fetch_chk: entry accessed after a hit, or accessed twice");

  // Bound the decode-path ring. Every entry that waits in the ring or is in
  // its result cycle may still need a place, so together they never exceed
  // the four places, and no entry is pushed without a free one.
  wire [3:0] dq_held = {1'b0, dq_count_reg} + {3'd0, res_valid_reg[0]} + {3'd0, res_valid_reg[1]};
  wire [3:0] dq_after_push = {1'b0, dq_count_reg} + {3'd0, push_first} + {3'd0, push_second};

  a_dq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> dq_held <= 4'd4)
  else $error("af_fetch_chk: decode-path ring and result cycle hold more than four entries");

  a_dq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !rs_valid && (push_first || push_second) |-> dq_after_push <= 4'd4 && (push_first || !push_second))
  else $error("af_fetch_chk: entry pushed into a full decode-path ring");

  // Exercise
  c_dq_full : cover property (@(posedge clk) disable iff (!rst_n) dq_count_reg == 3'd4);
  c_pair : cover property (@(posedge clk) disable iff (!rst_n) look_taken == 2'b11);
  c_kill : cover property (@(posedge clk) disable iff (!rst_n) fetch_ic_kill);
  c_second_key :
  cover property (@(posedge clk) disable iff (!rst_n)
      look_taken[0] && !fetch_uc_first && fetch_uc_pc[BLOCK_LSB-1:1] == 4'd1);

endmodule

bind af_fetch af_fetch_chk #(
    .UOP_CACHE_EN(UOP_CACHE_EN)
) u_fetch_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rs_valid            (rs_valid),
    .rs_flush            (rs_flush),
    .rs_target           (rs_target),
    .rs_priv             (rs_priv),
    .ftq_tail            (ftq_tail),
    .ftq_restart_ok      (ftq_restart_ok),
    .ftq_fetch_valid     (ftq_fetch_valid),
    .ftq_fetch_idx       (ftq_fetch_idx),
    .fetch_ftq_take      (fetch_ftq_take),
    .bpu_ovr_valid       (bpu_ovr_valid),
    .bpu_ovr_idx         (bpu_ovr_idx),
    .bpu_ovr_end_off     (bpu_ovr_end_off),
    .ctrl_uc_dis         (ctrl_uc_dis),
    .fetch_uc_valid      (fetch_uc_valid),
    .uc_fetch_ready      (uc_fetch_ready),
    .fetch_uc_pc         (fetch_uc_pc),
    .fetch_uc_ftq_idx    (fetch_uc_ftq_idx),
    .fetch_uc_first      (fetch_uc_first),
    .uc_fetch_hit        (uc_fetch_hit),
    .fetch_ic_kill       (fetch_ic_kill),
    .fetch_ic_valid      (fetch_ic_valid),
    .ic_fetch_ready      (ic_fetch_ready),
    .fetch_ic_pc         (fetch_ic_pc),
    .fetch_ic_start_off  (fetch_ic_start_off),
    .fetch_ic_end_off    (fetch_ic_end_off),
    .fetch_ic_ftq_idx    (fetch_ic_ftq_idx),
    .fetch_ic_tail       (fetch_ic_tail),
    .fetch_ic_first      (fetch_ic_first),
    .cur_priv            (cur_priv),
    .dq_count_reg        (dq_count_reg),
    .res_valid_reg       (res_valid_reg),
    .push_first          (push_first),
    .push_second         (push_second)
);

// ---------------------------------------------------------------------------
// Path switch properties, as proved by the formal wrapper of af_fetch
// ---------------------------------------------------------------------------

module af_fetch_path_sva #(
    parameter int LEAVE_BOUND = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rs_valid,
    input logic                       direct,
    input logic [`AF_FTQ_PTR_W-1:0]   ftq_tail,
    input logic [`AF_FTQ_PTR_W-1:0]   ftq_fetch_idx,
    input logic [              1:0]   fetch_ftq_take,
    input logic                       bpu_ovr_valid,
    input logic [`AF_FTQ_PTR_W-1:0]   bpu_ovr_idx,
    input logic [              1:0]   fetch_uc_valid,
    input logic                       uc_fetch_ready,
    input logic [2*`AF_FTQ_PTR_W-1:0] fetch_uc_ftq_idx,
    input logic                       fetch_uc_first,
    input logic [              1:0]   uc_fetch_hit,
    input logic                       fetch_ic_kill,
    input logic                       fetch_ic_valid,
    input logic                       ic_fetch_ready,
    input logic [`AF_FTQ_PTR_W-1:0]   fetch_ic_ftq_idx,
    input logic                       fetch_ic_tail,
    input logic                       fetch_ic_first
);

  localparam int I = `AF_FTQ_PTR_W;
  localparam int N = 1 << `AF_FTQ_PTR_W;

  logic [1:0] look_reg;
  logic look_first_reg;
  logic [2*I-1:0] look_idx_reg;
  logic first_hit_reg;
  logic [N-1:0] ic_seen;
  logic [N-1:0] ic_first_seen;
  logic [N-1:0] uc_seen;
  logic [N-1:0] waiting;
  int unsigned wait_cycles[N];
  logic ic_last_valid;
  logic [I-1:0] ic_last;
  logic uc_last_valid;
  logic [I-1:0] uc_last;

  // Deliveries of this cycle
  wire ic_take = fetch_ic_valid && ic_fetch_ready && !fetch_ic_tail && !rs_valid;
  wire ic_tail_take = fetch_ic_valid && ic_fetch_ready && fetch_ic_tail && !rs_valid;
  wire [1:0] uc_take = {2{!rs_valid}} & look_reg & uc_fetch_hit;
  wire first_hit = look_first_reg && uc_take[0];
  wire [I-1:0] uc_idx0 = look_idx_reg[0+:I];
  wire [I-1:0] uc_idx1 = look_idx_reg[I+:I];
  wire live = ic_fetch_ready && uc_fetch_ready && !rs_valid && !bpu_ovr_valid;

  function automatic logic forward(input logic [I-1:0] from, input logic [I-1:0] to);
    logic [I-1:0] step;
    step = to - from;
    return step != '0 && !step[I-1];
  endfunction

  // Order entries by their age behind the FTQ read pointer, which moves only
  // forward between restarts. An entry that reaches a path was read, and the
  // FTQ holds FTQ_SPAN entries, so its age lies in 1 to FTQ_SPAN. A half-range
  // compare of indexes is not enough, because one path can lag the other by
  // most of the FTQ in the unit testbench. Fetch reads only entries that P2
  // has passed, and an override names no older entry than the first one, so
  // no path steps back at an override.
  localparam int FTQ_SPAN = N / 2;
  wire [I-1:0] ic_age = ftq_fetch_idx - fetch_ic_ftq_idx;
  wire [I-1:0] ic_age_last = ftq_fetch_idx - ic_last;
  wire [I-1:0] uc_age0 = ftq_fetch_idx - uc_idx0;
  wire [I-1:0] uc_age_last = ftq_fetch_idx - uc_last;

  // Count each entry's deliveries since it left the FTQ. A first-entry
  // access stays pending until the kill drops it, so the entry may hold both
  // paths only in the cycle of its first hit, and only through such accesses.
  // A tail access must follow its entry's own access on the decode path,
  // unless the kill drops it.
  logic [N-1:0] ic_now;
  logic [N-1:0] ic_first_now;
  logic [N-1:0] uc_now;
  logic [N-1:0] both_now;
  logic once_ok;
  always_comb begin
    ic_now = ic_seen;
    ic_first_now = ic_first_seen;
    uc_now = uc_seen;
    once_ok = 1'b1;
    if (ic_take) begin
      if (ic_now[fetch_ic_ftq_idx]) once_ok = 1'b0;
      ic_now[fetch_ic_ftq_idx] = 1'b1;
      if (fetch_ic_first) ic_first_now[fetch_ic_ftq_idx] = 1'b1;
    end
    if (fetch_ic_kill) begin
      ic_now = ic_now & ~ic_first_now;
      ic_first_now = '0;
    end
    if (ic_tail_take && !ic_now[fetch_ic_ftq_idx] && !(fetch_ic_kill && fetch_ic_first)) once_ok = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (uc_take[k]) begin
        if (uc_now[look_idx_reg[k*I+:I]]) once_ok = 1'b0;
        uc_now[look_idx_reg[k*I+:I]] = 1'b1;
      end
    end
    both_now = ic_now & uc_now;
    if (first_hit) both_now = both_now & ~(ic_first_now & (N'(1) << uc_idx0));
    if (both_now != '0) once_ok = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_reg       <= 2'b00;
      look_first_reg <= 1'b0;
      first_hit_reg  <= 1'b0;
    end else begin
      look_reg       <= (uc_fetch_ready || fetch_uc_first) ? fetch_uc_valid : 2'b00;
      look_first_reg <= fetch_uc_first;
      first_hit_reg  <= first_hit;
    end
    look_idx_reg <= fetch_uc_ftq_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      ic_seen       <= '0;
      ic_first_seen <= '0;
      uc_seen       <= '0;
      waiting       <= '0;
      ic_last_valid <= 1'b0;
      uc_last_valid <= 1'b0;
    end else begin
      ic_seen       <= ic_now;
      ic_first_seen <= ic_first_now;
      uc_seen       <= uc_now;
      for (int x = 0; x < N; x++) begin
        if (ic_now[x] || uc_now[x]) waiting[x] <= 1'b0;
        if (waiting[x] && !live) waiting[x] <= 1'b0;
        if (waiting[x]) wait_cycles[x] <= wait_cycles[x] + 1;
      end
      // A new life of an index starts when it leaves the FTQ
      if (direct) begin
        ic_seen[ftq_tail] <= ic_now[ftq_tail] && ic_take && fetch_ic_ftq_idx == ftq_tail;
        uc_seen[ftq_tail] <= 1'b0;
        waiting[ftq_tail] <= live && !(ic_take && fetch_ic_ftq_idx == ftq_tail);
        wait_cycles[ftq_tail] <= 1;
      end
      for (int k = 0; k < 2; k++) begin
        if (fetch_ftq_take > k) begin
          ic_seen[I'(ftq_fetch_idx + k)] <= 1'b0;
          ic_first_seen[I'(ftq_fetch_idx + k)] <= 1'b0;
          uc_seen[I'(ftq_fetch_idx + k)] <= 1'b0;
          waiting[I'(ftq_fetch_idx + k)] <= live;
          wait_cycles[I'(ftq_fetch_idx + k)] <= 1;
        end
      end
      // Age each path's last entry no further than one past the FTQ, so its
      // age never wraps
      if (ic_age_last > FTQ_SPAN) ic_last <= I'(ftq_fetch_idx - (FTQ_SPAN + 1));
      if (ic_take) begin
        ic_last_valid <= 1'b1;
        ic_last       <= fetch_ic_ftq_idx;
      end
      if (uc_age_last > FTQ_SPAN) uc_last <= I'(ftq_fetch_idx - (FTQ_SPAN + 1));
      if (uc_take != 2'b00) begin
        uc_last_valid <= 1'b1;
        uc_last       <= uc_take[1] ? uc_idx1 : uc_idx0;
      end
    end
  end

  // Every entry goes to one path at most once
  a_path_once :
  assert property (@(posedge clk) disable iff (!rst_n) once_ok)
  else $error("af_fetch_path_sva: an FTQ entry reached a path twice, or both paths, or a tail came without its access");

  // Kill in the cycle after a first hit, and only then. A restart in the hit
  // cycle hides the hit, so it cancels the kill.
  a_path_kill :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ic_kill == first_hit_reg)
  else $error("af_fetch_path_sva: a first hit without the kill in the next cycle, or a kill without a first hit");

  // Each path sees its entries in FTQ order
  a_path_ic_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_take && ic_last_valid |-> ic_age < ic_age_last)
  else $error("af_fetch_path_sva: decode-path access out of FTQ order");

  a_path_uc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_take[0] && uc_last_valid |-> uc_age0 < uc_age_last)
  else $error("af_fetch_path_sva: micro-op cache hit out of FTQ order");

  a_path_uc_pair :
  assert property (@(posedge clk) disable iff (!rst_n) uc_take[1] |-> forward(uc_idx0, uc_idx1))
  else $error("af_fetch_path_sva: micro-op cache pair out of FTQ order");

  // An entry reaches a path within the bound when both paths stay ready and
  // no restart or override comes from the cycle it leaves the FTQ on. An
  // entry that sees any other cycle is no longer followed. The bound allows
  // two accesses, its own and a tail, for each of the eight entries that
  // fetch can hold. The formal proof reaches only the first entries after a
  // restart, where it shows six cycles, and the simulator has seen eight.
  logic within_bound;
  always_comb begin
    within_bound = 1'b1;
    for (int x = 0; x < N; x++) begin
      if (live && waiting[x] && !ic_now[x] && !uc_now[x] && wait_cycles[x] >= LEAVE_BOUND) within_bound = 1'b0;
    end
  end

  a_path_bound :
  assert property (@(posedge clk) disable iff (!rst_n) within_bound)
  else $error("af_fetch_path_sva: an FTQ entry waited past the bound with both paths ready");

endmodule

bind af_fetch af_fetch_path_sva u_fetch_path_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rs_valid        (rs_valid),
    .direct          (direct && !rs_valid),
    .ftq_tail        (ftq_tail),
    .ftq_fetch_idx   (ftq_fetch_idx),
    .fetch_ftq_take  (fetch_ftq_take),
    .bpu_ovr_valid   (bpu_ovr_valid),
    .bpu_ovr_idx     (bpu_ovr_idx),
    .fetch_uc_valid  (fetch_uc_valid),
    .uc_fetch_ready  (uc_fetch_ready),
    .fetch_uc_ftq_idx(fetch_uc_ftq_idx),
    .fetch_uc_first  (fetch_uc_first),
    .uc_fetch_hit    (uc_fetch_hit),
    .fetch_ic_kill   (fetch_ic_kill),
    .fetch_ic_valid  (fetch_ic_valid),
    .ic_fetch_ready  (ic_fetch_ready),
    .fetch_ic_ftq_idx(fetch_ic_ftq_idx),
    .fetch_ic_tail   (fetch_ic_tail),
    .fetch_ic_first  (fetch_ic_first)
);
