// FTQ formal properties for the simulator

`include "af_defines.vh"

module af_ftq_formal_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rs_valid,
    input logic                         rs_flush,
    input logic [    `AF_FTQ_IDX_W-1:0] rs_ftq_idx,
    input logic [                  1:0] cmt_valid,
    input logic [    2*`AF_OFF_W-1:0]   cmt_pc_off,
    input logic [                5:0]   cmt_hw_len,
    input logic [   2*`AF_KIND_W-1:0]   cmt_kind,
    input logic [                  1:0] cmt_taken,
    input logic [     2*`AF_PC_W-1:0]   cmt_target,
    input logic [                  1:0] bpu_wr_valid,
    input logic [     2*`AF_PC_W-1:0]   bpu_wr_start_pc,
    input logic [   2*`AF_HIST_W-1:0]   bpu_wr_hist,
    input logic [2*`AF_RAS_CKPT_W-1:0]  bpu_wr_ras,
    input logic [                  1:0] bpu_verify,
    input logic                         bpu_ovr_valid,
    input logic [    `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input logic [                  1:0] fetch_ftq_take,
    input logic [                  1:0] ftq_upd_valid,
    input logic [      2*`AF_UPD_W-1:0] ftq_upd_rec,
    input logic [                  1:0] bpu_upd_take,
    input logic [    `AF_FTQ_PTR_W-1:0] head,
    input logic [    `AF_FTQ_PTR_W-1:0] head_next,
    input logic [    `AF_FTQ_PTR_W-1:0] verified,
    input logic [    `AF_FTQ_PTR_W-1:0] fetch,
    input logic [    `AF_FTQ_PTR_W-1:0] tail,
    input logic [   `AF_UPDQ_CNT_W-1:0] updq_count
);

  localparam int I = `AF_FTQ_PTR_W;
  localparam int X = `AF_FTQ_IDX_W;
  localparam int P = `AF_PC_W;
  localparam int W = `AF_UPD_W;
  localparam int H = `AF_HIST_W;
  localparam int R = `AF_RAS_CKPT_W;
  localparam int K = `AF_KIND_W;
  localparam int O = `AF_OFF_W;
  localparam int DEPTH = `AF_FTQ_DEPTH;

  // Reference pointers from the Allocation and Restart rules
  logic [I-1:0] ref_head;
  logic [I-1:0] ref_tail;
  logic [I-1:0] ref_verified;
  logic [I-1:0] ref_fetch;
  int           ref_updq_count;
  logic [  1:0] cmt_count;
  logic [  1:0] wr_count;
  logic [I-1:0] wr_base;
  logic [X-1:0] rs_rel;
  logic [I-1:0] rs_ptr;
  logic [I-1:0] rs_tail;

  assign cmt_count = 2'(cmt_valid[0]) + 2'(cmt_valid[1]);
  assign wr_count  = 2'(bpu_wr_valid[0]) + 2'(bpu_wr_valid[1]);
  assign rs_rel    = rs_ftq_idx - ref_head[X-1:0];
  assign rs_ptr    = ref_head + I'(rs_rel);
  assign wr_base   = bpu_ovr_valid ? bpu_ovr_idx + 1'b1 : ref_tail;
  assign rs_tail   = !rs_flush ? rs_ptr + 1'b1 : (I'(rs_rel) > ref_tail - ref_head) ? ref_tail : rs_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_head       <= '0;
      ref_tail       <= '0;
      ref_verified   <= '0;
      ref_fetch      <= '0;
      ref_updq_count <= 0;
    end else begin
      ref_head       <= ref_head + I'(cmt_count);
      ref_updq_count <= ref_updq_count + int'(cmt_count) - int'(bpu_upd_take);
      if (rs_valid) begin
        ref_tail     <= rs_tail;
        ref_verified <= rs_tail;
        ref_fetch    <= rs_tail + 1'b1;
      end else if (bpu_ovr_valid) begin
        ref_tail     <= bpu_ovr_idx + 1'b1 + I'(wr_count);
        ref_verified <= bpu_ovr_idx + 1'b1;
        ref_fetch    <= ref_fetch + I'(fetch_ftq_take);
      end else begin
        ref_tail     <= ref_tail + I'(wr_count);
        ref_verified <= ref_verified + I'(bpu_verify);
        ref_fetch    <= ref_fetch + I'(fetch_ftq_take);
      end
    end
  end

  a_ref_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    head == ref_head && tail == ref_tail && verified == ref_verified && fetch == ref_fetch)
  else $error("af_ftq_formal_sva: pointers differ from the reference");

  a_commit_frees_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_next == head + I'(cmt_count))
  else $error("af_ftq_formal_sva: commit does not free exactly the head");

  a_updq_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) int'(updq_count) == ref_updq_count)
  else $error("af_ftq_formal_sva: update records lost or duplicated");

  // Expected update records, built from the P1 writes and the commit fields
  typedef struct packed {
    logic [P-1:0] start_pc;
    logic [H-1:0] hist;
    logic [R-1:0] ras;
    logic         taken;
    logic [O-1:0] off;
    logic [2:0]   hw_len;
    logic [K-1:0] kind;
    logic [P-1:0] target;
  } expect_t;

  logic [P-1:0] shadow_start_pc[DEPTH];
  logic [H-1:0] shadow_hist    [DEPTH];
  logic [R-1:0] shadow_ras     [DEPTH];
  expect_t      expected       [$];
  logic         record_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      for (int n = 0; n < int'(bpu_upd_take); n++) void'(expected.pop_front());
      for (int n = 0; n < 2; n++) begin
        if (cmt_valid[n]) begin
          expected.push_back('{
            start_pc: shadow_start_pc[X'(ref_head[X-1:0] + n)],
            hist: shadow_hist[X'(ref_head[X-1:0] + n)],
            ras: shadow_ras[X'(ref_head[X-1:0] + n)],
            taken: cmt_taken[n],
            off: cmt_pc_off[n*O+:O],
            hw_len: cmt_hw_len[n*3+:3],
            kind: cmt_kind[n*K+:K],
            target: cmt_target[n*P+:P]
          });
        end
      end
    end
    if (rst_n && !rs_valid) begin
      for (int n = 0; n < 2; n++) begin
        if (bpu_wr_valid[n]) begin
          shadow_start_pc[X'(wr_base[X-1:0] + n)] <= bpu_wr_start_pc[n*P+:P];
          shadow_hist[X'(wr_base[X-1:0] + n)]     <= bpu_wr_hist[n*H+:H];
          shadow_ras[X'(wr_base[X-1:0] + n)]      <= bpu_wr_ras[n*R+:R];
        end
      end
    end
  end

  always_comb begin
    logic [W-1:0] rec;
    record_match = 1'b1;
    for (int n = 0; n < 2; n++) begin
      rec = ftq_upd_rec[n*W+:W];
      if (n < int'(bpu_upd_take)) begin
        if (n >= expected.size()) begin
          record_match = 1'b0;
        end else if (rec[`AF_UPD_START_PC] !== expected[n].start_pc ||
                     rec[`AF_UPD_HIST] !== expected[n].hist ||
                     rec[`AF_UPD_RAS] !== expected[n].ras ||
                     rec[`AF_UPD_TAKEN] !== expected[n].taken ||
                     rec[`AF_UPD_OFF] !== expected[n].off ||
                     rec[`AF_UPD_HWLEN] !== expected[n].hw_len ||
                     rec[`AF_UPD_KIND] !== expected[n].kind ||
                     rec[`AF_UPD_TARGET] !== expected[n].target) begin
          record_match = 1'b0;
        end
      end
    end
  end

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) record_match)
  else $error("af_ftq_formal_sva: update record out of order or changed");

endmodule

bind af_ftq af_ftq_formal_sva u_formal_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .rs_valid       (rs_valid),
    .rs_flush       (rs_flush),
    .rs_ftq_idx     (rs_ftq_idx),
    .cmt_valid      (cmt_valid),
    .cmt_pc_off     (cmt_pc_off),
    .cmt_hw_len     (cmt_hw_len),
    .cmt_kind       (cmt_kind),
    .cmt_taken      (cmt_taken),
    .cmt_target     (cmt_target),
    .bpu_wr_valid   (bpu_wr_valid),
    .bpu_wr_start_pc(bpu_wr_start_pc),
    .bpu_wr_hist    (bpu_wr_hist),
    .bpu_wr_ras     (bpu_wr_ras),
    .bpu_verify     (bpu_verify),
    .bpu_ovr_valid  (bpu_ovr_valid),
    .bpu_ovr_idx    (bpu_ovr_idx),
    .fetch_ftq_take (fetch_ftq_take),
    .ftq_upd_valid  (ftq_upd_valid),
    .ftq_upd_rec    (ftq_upd_rec),
    .bpu_upd_take   (bpu_upd_take),
    .head           (head_reg),
    .head_next      (head_next),
    .verified       (verified_reg),
    .fetch          (fetch_reg),
    .tail           (tail_reg),
    .updq_count     (updq_count)
);
