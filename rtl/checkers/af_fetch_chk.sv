// Fetch control checker

`include "af_defines.vh"

module af_fetch_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rs_valid,
    input logic                     rs_flush,
    input logic [     `AF_PC_W-1:0] rs_target,
    input logic [   `AF_PRIV_W-1:0] rs_priv,
    input logic [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input logic                     ftq_restart_ok,
    input logic                     ftq_fetch_head_valid,
    input logic [`AF_FTQ_PTR_W-1:0] ftq_fetch_idx,
    input logic [              1:0] fetch_ftq_take,
    input logic                     bpu_ovr_valid,
    input logic                     fetch_ic_valid,
    input logic                     ic_fetch_ready,
    input logic [     `AF_PC_W-1:0] fetch_ic_pc,
    input logic [    `AF_OFF_W-1:0] fetch_ic_start_off,
    input logic [    `AF_OFF_W-1:0] fetch_ic_end_off,
    input logic [`AF_FTQ_PTR_W-1:0] fetch_ic_ftq_idx,
    input logic                     fetch_ic_tail,
    input logic                     fetch_ic_first,
    input logic [   `AF_PRIV_W-1:0] cur_priv
);

  localparam int P = `AF_PC_W;
  localparam int PTR_W = `AF_FTQ_PTR_W;
  localparam int BLOCK_LSB = 5;
  localparam int BLOCK_W = P - BLOCK_LSB;
  localparam logic [`AF_OFF_W-1:0] LAST_OFF = '1;

  wire accept = fetch_ic_valid && ic_fetch_ready;
  wire [BLOCK_W-1:0] ic_block = fetch_ic_pc[P-1:BLOCK_LSB];

  // Track the pending first access of a restart
  logic first_due;
  logic [P-1:0] first_target;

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

  always_ff @(posedge clk) begin
    if (!rst_n || rs_valid || bpu_ovr_valid) begin
      last_valid <= 1'b0;
      last_tail  <= 1'b0;
      last_end   <= '0;
      last_idx   <= '0;
      last_block <= '0;
    end else if (accept) begin
      last_valid <= 1'b1;
      last_tail  <= fetch_ic_tail;
      last_end   <= fetch_ic_end_off;
      last_idx   <= fetch_ic_ftq_idx;
      last_block <= ic_block;
    end
  end

  wire last_needs_tail = last_valid && !last_tail && (last_end == LAST_OFF);
  wire [PTR_W-1:0] idx_step = fetch_ic_ftq_idx - last_idx;

  // Every antecedent also samples rst_n. disable iff sees the current value of
  // rst_n, so it misses a one-cycle reset that ends at the sampling edge.

  // Handshake stability
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_ic_valid && !ic_fetch_ready && !rs_valid && !bpu_ovr_valid |=>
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

  // One entry per cycle, taken only when offered and never in a restart cycle
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> fetch_ftq_take <= 2'd1)
  else $error("af_fetch_chk: more than one FTQ entry taken in a cycle");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_ftq_take != 2'd0 |-> ftq_fetch_head_valid && !rs_valid)
  else $error("af_fetch_chk: FTQ entry taken that was not offered");

  // A taken entry is the next access presented
  a_take_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_ftq_take == 2'd1 |=> fetch_ic_valid && !fetch_ic_tail && !fetch_ic_first &&
      fetch_ic_ftq_idx == $past(
      ftq_fetch_idx
  ))
  else $error("af_fetch_chk: taken FTQ entry not presented in the next cycle");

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

  // Range of an entry access
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fetch_ic_valid && !fetch_ic_tail |->
      fetch_ic_start_off == fetch_ic_pc[BLOCK_LSB-1:1] &&
      fetch_ic_end_off >= fetch_ic_start_off)
  else $error("af_fetch_chk: access range does not match its PC");

  // FTQ indexes never decrease between restarts
  a_idx_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept && last_valid |-> !idx_step[PTR_W-1])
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

endmodule

bind af_fetch af_fetch_chk u_fetch_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rs_valid            (rs_valid),
    .rs_flush            (rs_flush),
    .rs_target           (rs_target),
    .rs_priv             (rs_priv),
    .ftq_tail            (ftq_tail),
    .ftq_restart_ok      (ftq_restart_ok),
    .ftq_fetch_head_valid(ftq_fetch_valid[0]),
    .ftq_fetch_idx       (ftq_fetch_idx),
    .fetch_ftq_take      (fetch_ftq_take),
    .bpu_ovr_valid       (bpu_ovr_valid),
    .fetch_ic_valid      (fetch_ic_valid),
    .ic_fetch_ready      (ic_fetch_ready),
    .fetch_ic_pc         (fetch_ic_pc),
    .fetch_ic_start_off  (fetch_ic_start_off),
    .fetch_ic_end_off    (fetch_ic_end_off),
    .fetch_ic_ftq_idx    (fetch_ic_ftq_idx),
    .fetch_ic_tail       (fetch_ic_tail),
    .fetch_ic_first      (fetch_ic_first),
    .cur_priv            (cur_priv)
);
