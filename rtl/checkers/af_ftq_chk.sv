// FTQ protocol and invariant checker

`include "af_defines.vh"

module af_ftq_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rs_valid,
    input logic                       rs_flush,
    input logic [  `AF_FTQ_IDX_W-1:0] rs_ftq_idx,
    input logic [                1:0] cmt_valid,
    input logic [2*`AF_FTQ_IDX_W-1:0] cmt_ftq_idx,
    input logic [                1:0] bpu_wr_valid,
    input logic [                1:0] bpu_verify,
    input logic                       bpu_walk,
    input logic                       bpu_ovr_valid,
    input logic [  `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input logic                       ftq_alloc_ok,
    input logic                       ftq_restart_ok,
    input logic [                1:0] ftq_upd_valid,
    input logic [                1:0] bpu_upd_take,
    input logic [                1:0] ftq_fetch_valid,
    input logic [                1:0] fetch_ftq_take,
    input logic                       ftq_pf_valid,
    input logic                       ic_pf_take,
    input logic [  `AF_FTQ_PTR_W-1:0] head,
    input logic [  `AF_FTQ_PTR_W-1:0] verified,
    input logic [  `AF_FTQ_PTR_W-1:0] fetch,
    input logic [  `AF_FTQ_PTR_W-1:0] prefetch,
    input logic [  `AF_FTQ_PTR_W-1:0] tail,
    input logic [ `AF_UPDQ_CNT_W-1:0] updq_count,
    input logic                       redir_valid,
    input logic [  `AF_FTQ_IDX_W-1:0] redir_slot
);

  localparam int PTR_W = `AF_FTQ_PTR_W;
  localparam int IDX_W = `AF_FTQ_IDX_W;
  localparam int DEPTH = `AF_FTQ_DEPTH;
  localparam int UPDQ_DEPTH = `AF_UPDQ_DEPTH;

  // Offsets from the head
  logic [PTR_W-1:0] tail_off;
  logic [PTR_W-1:0] verified_off;
  logic [PTR_W-1:0] fetch_off;
  logic [PTR_W-1:0] prefetch_off;
  logic [PTR_W-1:0] ovr_off;
  logic [PTR_W-1:0] base_off;
  logic [IDX_W-1:0] base_slot;
  logic [IDX_W-1:0] rs_off;
  logic [1:0] cmt_count;
  logic [1:0] wr_count;

  assign tail_off     = tail - head;
  assign verified_off = verified - head;
  assign fetch_off    = fetch - head;
  assign prefetch_off = prefetch - head;
  assign ovr_off      = bpu_ovr_idx - head;
  assign base_off     = bpu_ovr_valid ? ovr_off + 1'b1 : tail_off;
  assign base_slot    = bpu_ovr_valid ? IDX_W'(bpu_ovr_idx[IDX_W-1:0] + 1'b1) : tail[IDX_W-1:0];
  assign rs_off       = rs_ftq_idx - head[IDX_W-1:0];
  assign cmt_count    = 2'(cmt_valid[0]) + 2'(cmt_valid[1]);
  assign wr_count     = 2'(bpu_wr_valid[0]) + 2'(bpu_wr_valid[1]);

  // Track the first write after a restart and the empty FTQ after reset
  logic restart_pending;
  logic written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_pending <= 1'b0;
      written         <= 1'b0;
    end else if (rs_valid) begin
      restart_pending <= 1'b1;
    end else if (bpu_wr_valid[0]) begin
      restart_pending <= 1'b0;
      written         <= 1'b1;
    end
  end

  // Restart index inside the live entries
  a_redirect_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_valid && !rs_flush |-> PTR_W'(rs_off) < tail_off)
  else $error("af_ftq_chk: redirect index outside the live entries");

  a_flush_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_valid && rs_flush && written |-> PTR_W'(rs_off) <= tail_off)
  else $error("af_ftq_chk: flush index outside the live entries");

  // Commit records name the head pair
  a_cmt_order :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_valid[1] |-> cmt_valid[0])
  else $error("af_ftq_chk: commit record 1 without record 0");

  a_cmt_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmt_valid[0] |-> cmt_ftq_idx[IDX_W-1:0] == head[IDX_W-1:0] && tail_off != '0)
  else $error("af_ftq_chk: commit record 0 does not name the oldest live entry");

  a_cmt_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmt_valid[1] |-> cmt_ftq_idx[2*IDX_W-1:IDX_W] == IDX_W'(head[IDX_W-1:0] + 1'b1) && tail_off > PTR_W'(1))
  else $error("af_ftq_chk: commit record 1 does not name the entry after record 0");

  a_cmt_verified :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmt_valid[0] |-> PTR_W'(cmt_count) <= verified_off)
  else $error("af_ftq_chk: commit record for an entry not yet verified");

  a_cmt_before_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_valid && rs_flush && written |-> IDX_W'(cmt_count) <= rs_off)
  else $error("af_ftq_chk: commit record for the flushed entry or a younger one");

  a_cmt_before_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_valid && !rs_flush |-> IDX_W'(cmt_count) <= rs_off + 1'b1)
  else $error("af_ftq_chk: commit record younger than the redirected entry");

  // Allocation. In an override's cycle P1's pair lands after the overridden
  // entry.
  a_wr_order :
  assert property (@(posedge clk) disable iff (!rst_n) bpu_wr_valid[1] |-> bpu_wr_valid[0])
  else $error("af_ftq_chk: write 1 without write 0");

  a_wr_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_wr_valid[0] && !rs_valid |-> (restart_pending ? ftq_restart_ok : ftq_alloc_ok))
  else $error("af_ftq_chk: FTQ write while allocation is not allowed");

  a_wr_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_wr_valid[0] && !rs_valid |-> base_off + PTR_W'(wr_count) <= PTR_W'(DEPTH))
  else $error("af_ftq_chk: FTQ write over a live entry");

  // Verify and override stay inside the written entries
  a_verify_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rs_valid && !bpu_ovr_valid |-> bpu_verify != 2'd3 && verified_off + PTR_W'(bpu_verify) <= tail_off)
  else $error("af_ftq_chk: verify past the tail");

  a_ovr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_ovr_valid && !rs_valid |-> ovr_off >= verified_off && ovr_off < tail_off)
  else $error("af_ftq_chk: override of an entry that is verified or not written");

  // An override in the cycle of a restart names an entry that the restart
  // discards, so the FTQ may write its fields without looking at the restart
  a_ovr_dead_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_valid && bpu_ovr_valid |-> ovr_off >= PTR_W'(rs_off) + PTR_W'(!rs_flush))
  else $error("af_ftq_chk: override of an entry that stays live across a restart");

  // Consumers take only what is offered
  a_fetch_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rs_valid |-> fetch_ftq_take != 2'd3 && (fetch_ftq_take != 2'd1 || ftq_fetch_valid[0])
      && (fetch_ftq_take != 2'd2 || ftq_fetch_valid[1]))
  else $error("af_ftq_chk: fetch takes an entry that is not offered");

  a_pf_take :
  assert property (@(posedge clk) disable iff (!rst_n) ic_pf_take && !rs_valid |-> ftq_pf_valid)
  else $error("af_ftq_chk: prefetch takes an entry that is not offered");

  a_upd_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_upd_take != 2'd3 && (bpu_upd_take != 2'd1 || ftq_upd_valid[0])
      && (bpu_upd_take != 2'd2 || ftq_upd_valid[1]))
  else $error("af_ftq_chk: update take beyond the queued records");

  // Held truncation lands alone and is read only through its bypass
  a_held_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    redir_valid && !rs_valid |->
      (!bpu_wr_valid[0] || base_slot != redir_slot)
      && (!bpu_wr_valid[1] || IDX_W'(base_slot + 1'b1) != redir_slot))
  else $error("af_ftq_chk: entry write on the slot of a held truncation");

  a_held_no_override :
  assert property (@(posedge clk) disable iff (!rst_n)
    redir_valid && !rs_valid && bpu_ovr_valid |-> bpu_ovr_idx[IDX_W-1:0] != redir_slot)
  else $error("af_ftq_chk: override on the slot of a held truncation");

  a_held_fetch_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    redir_valid |-> fetch[IDX_W-1:0] != redir_slot && IDX_W'(fetch[IDX_W-1:0] + 1'b1) != redir_slot)
  else $error("af_ftq_chk: fetch pair reads the slot of a held truncation");

  // Update queue space
  a_updq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(updq_count) + int'(cmt_count) - int'(bpu_upd_take) <= UPDQ_DEPTH)
  else $error("af_ftq_chk: update queue overflow");

  a_updq_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(updq_count) + int'(tail_off) <= UPDQ_DEPTH)
  else $error("af_ftq_chk: update queue reservation broken");

  // Pointer order
  a_ptr_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_off <= PTR_W'(DEPTH) && verified_off <= tail_off)
  else $error("af_ftq_chk: head, verified and tail out of order");

  a_ptr_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_off <= tail_off + 1'b1 && fetch_off <= verified_off + 1'b1)
  else $error("af_ftq_chk: fetch pointer out of order");

  a_ptr_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_off >= fetch_off && prefetch_off <= tail_off + 1'b1)
  else $error("af_ftq_chk: prefetch pointer out of order");

  a_alloc_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_alloc_ok == (!bpu_walk && tail_off <= PTR_W'(DEPTH - 4) &&
                     int'(updq_count) + int'(tail_off) + 4 <= UPDQ_DEPTH))
  else $error("af_ftq_chk: alloc_ok does not match the free entries and the walk");

  a_restart_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_restart_ok == (!bpu_walk && tail_off <= PTR_W'(DEPTH - 2) &&
                       int'(updq_count) + int'(tail_off) + 2 <= UPDQ_DEPTH))
  else $error("af_ftq_chk: restart_ok does not match the free entries");

  // Corner cases reached
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) tail_off == PTR_W'(DEPTH));
  c_restart_wait :
  cover property (@(posedge clk) disable iff (!rst_n) restart_pending && !ftq_restart_ok);
  c_updq_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(updq_count) == UPDQ_DEPTH);
  c_flush_with_cmt :
  cover property (@(posedge clk) disable iff (!rst_n) rs_valid && rs_flush && cmt_valid[0]);
  c_held_restart :
  cover property (@(posedge clk) disable iff (!rst_n) redir_valid && rs_valid);
  c_held_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
    redir_valid && cmt_valid[0] && (head[IDX_W-1:0] == redir_slot
      || cmt_valid[1] && IDX_W'(head[IDX_W-1:0] + 1'b1) == redir_slot));

endmodule

bind af_ftq af_ftq_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rs_valid       (rs_valid),
    .rs_flush       (rs_flush),
    .rs_ftq_idx     (rs_ftq_idx),
    .cmt_valid      (cmt_valid),
    .cmt_ftq_idx    (cmt_ftq_idx),
    .bpu_wr_valid   (bpu_wr_valid),
    .bpu_verify     (bpu_verify),
    .bpu_walk       (bpu_walk),
    .bpu_ovr_valid  (bpu_ovr_valid),
    .bpu_ovr_idx    (bpu_ovr_idx),
    .ftq_alloc_ok   (ftq_alloc_ok),
    .ftq_restart_ok (ftq_restart_ok),
    .ftq_upd_valid  (ftq_upd_valid),
    .bpu_upd_take   (bpu_upd_take),
    .ftq_fetch_valid(ftq_fetch_valid),
    .fetch_ftq_take (fetch_ftq_take),
    .ftq_pf_valid   (ftq_pf_valid),
    .ic_pf_take     (ic_pf_take),
    .head           (head_reg),
    .verified       (verified_reg),
    .fetch          (fetch_reg),
    .prefetch       (prefetch_reg),
    .tail           (tail_reg),
    .updq_count     (updq_count),
    .redir_valid    (redir_valid_reg),
    .redir_slot     (redir_slot_reg)
);
