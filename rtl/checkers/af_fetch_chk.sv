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
