// Prediction pipeline checker

`include "af_defines.vh"

module af_bpu_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic [        `AF_PC_W-1:0] reset_pc,
    input logic                        rs_valid,
    input logic                        rs_flush,
    input logic [       `AF_OFF_W-1:0] rs_pc_off,
    input logic                        rs_taken,
    input logic [        `AF_PC_W-1:0] rs_target,
    input logic                        ftq_alloc_ok,
    input logic                        ftq_restart_ok,
    input logic [        `AF_PC_W-1:5] ftq_rs_block,
    input logic [      `AF_HIST_W-1:0] ftq_rs_hist,
    input logic [  `AF_RAS_CKPT_W-1:0] ftq_rs_ras,
    input logic [                 1:0] bpu_wr_valid,
    input logic [      2*`AF_PC_W-1:0] bpu_wr_start_pc,
    input logic [     2*`AF_OFF_W-1:0] bpu_wr_end_off,
    input logic [                 1:0] bpu_wr_taken,
    input logic [    2*`AF_KIND_W-1:0] bpu_wr_kind,
    input logic [      2*`AF_PC_W-1:0] bpu_wr_target,
    input logic [    2*`AF_META_W-1:0] bpu_wr_meta,
    input logic [    2*`AF_HIST_W-1:0] bpu_wr_hist,
    input logic [2*`AF_RAS_CKPT_W-1:0] bpu_wr_ras,
    input logic [                 1:0] bpu_verify,
    input logic                        bpu_ovr_valid,
    input logic [                 1:0] ftq_upd_valid,
    input logic [                 1:0] bpu_upd_take
);

  localparam int P = `AF_PC_W;
  localparam int HIST_W = `AF_HIST_W;
  localparam int RAS_W = `AF_RAS_CKPT_W;
  localparam int OFF_W = `AF_OFF_W;
  localparam int KIND_W = `AF_KIND_W;
  localparam int BLOCK_LSB = 5;

  // Path hash, written out from the history rule
  function automatic logic [1:0] exit_hash(input logic [P-1:0] pc);
    logic [1:0] h = 2'b00;
    for (int k = 0; k <= 18; k++) h ^= {pc[2*k+2], pc[2*k+1]};
    return h;
  endfunction

  function automatic logic [HIST_W-1:0] taken_exit(input logic [HIST_W-1:0] hist,
                                                   input logic [P-1:0] pc);
    return (hist << 2) | HIST_W'(exit_hash(pc));
  endfunction

  // Entry fields
  logic [P-1:0] start_pc[2];
  logic [OFF_W-1:0] end_off[2];
  logic [KIND_W-1:0] kind[2];
  logic [P-1:0] target[2];
  logic [HIST_W-1:0] hist[2];
  logic [RAS_W-1:0] ras[2];
  logic [`AF_META_W-1:0] meta[2];
  logic [P-1:0] exit_pc[2];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      start_pc[e] = bpu_wr_start_pc[e*P+:P];
      end_off[e] = bpu_wr_end_off[e*OFF_W+:OFF_W];
      kind[e] = bpu_wr_kind[e*KIND_W+:KIND_W];
      target[e] = bpu_wr_target[e*P+:P];
      hist[e] = bpu_wr_hist[e*HIST_W+:HIST_W];
      ras[e] = bpu_wr_ras[e*RAS_W+:RAS_W];
      meta[e] = bpu_wr_meta[e*`AF_META_W+:`AF_META_W];
      exit_pc[e] = {start_pc[e][P-1:BLOCK_LSB], end_off[e], 1'b0};
    end
  end

  wire [1:0] wr_count = 2'(bpu_wr_valid[0]) + 2'(bpu_wr_valid[1]);
  wire [HIST_W-1:0] hist_after0 = bpu_wr_taken[0] ? taken_exit(hist[0], exit_pc[0]) : hist[0];
  wire [HIST_W-1:0] hist_after1 = bpu_wr_taken[1] ? taken_exit(hist[1], exit_pc[1]) : hist[1];

  // Expected state of the next write
  logic first_due;
  logic ckpt_live;
  logic [P-1:0] exp_start;
  logic [HIST_W-1:0] exp_hist;
  logic [RAS_W-1:0] exp_ras;
  logic [5:0] unverified;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_due <= 1'b1;
      ckpt_live <= 1'b0;
      exp_start <= reset_pc;
      exp_hist <= '0;
      exp_ras <= '0;
      unverified <= '0;
    end else if (rs_valid) begin
      first_due  <= 1'b1;
      exp_start  <= rs_target;
      unverified <= '0;
      if (ckpt_live) begin
        exp_hist <= (!rs_flush && rs_taken) ? taken_exit(
            ftq_rs_hist, {ftq_rs_block, rs_pc_off, 1'b0}
        ) : ftq_rs_hist;
        exp_ras <= ftq_rs_ras;
      end
    end else begin
      unverified <= unverified + 6'(wr_count) - 6'(bpu_verify);
      if (bpu_wr_valid[0]) begin
        first_due <= 1'b0;
        ckpt_live <= 1'b1;
        exp_start <= bpu_wr_valid[1] ? target[1] : target[0];
        exp_hist  <= bpu_wr_valid[1] ? hist_after1 : hist_after0;
      end
    end
  end

  // Every antecedent also samples rst_n. disable iff sees the current value of
  // rst_n, so it misses a one-cycle reset that ends at the sampling edge.

  // Writes only when the FTQ has room, never in a restart cycle
  a_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] |-> !rs_valid && (first_due ? ftq_restart_ok : ftq_alloc_ok))
  else $error("af_bpu_chk: FTQ write without room");

  a_wr_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && bpu_wr_valid[1] |-> bpu_wr_valid[0])
  else $error("af_bpu_chk: entry 1 written without entry 0");

  // Entries follow each other and the restart target
  a_wr_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] |-> start_pc[0] == exp_start)
  else $error("af_bpu_chk: entry does not start where the previous prediction or restart says");

  a_pair_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[1] |-> start_pc[1] == target[0])
  else $error("af_bpu_chk: second entry does not start at the first entry target");

  // History and return-stack checkpoints
  a_wr_hist0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] |-> hist[0] == exp_hist && ras[0] == exp_ras)
  else $error("af_bpu_chk: entry 0 checkpoint differs from the restored or shifted history");

  a_wr_hist1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[1] |-> hist[1] == hist_after0 && ras[1] == exp_ras)
  else $error("af_bpu_chk: entry 1 checkpoint differs from the history after entry 0");

  // Fall-through entries of this version
  for (genvar e = 0; e < 2; e++) begin : g_entry
    a_fall_through :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && bpu_wr_valid[e] |->
        end_off[e] == '1 && !bpu_wr_taken[e] && kind[e] == `AF_KIND_NONE && meta[e] == '0 &&
        target[e] == {start_pc[e][P-1:BLOCK_LSB] + 1'b1, 5'b00000})
    else $error("af_bpu_chk: entry is not a fall-through block");
  end

  // P2 verifies what P1 wrote, one cycle later, and nothing more
  a_verify_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> bpu_verify <= 2'd2 && 6'(bpu_verify) <= unverified)
  else $error("af_bpu_chk: more entries verified than written");

  a_verify_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !rs_valid ##1 rst_n && !rs_valid |-> bpu_verify == $past(
      wr_count
  ))
  else $error("af_bpu_chk: P2 did not verify the entries written one cycle earlier");

  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rs_valid |-> bpu_verify == 2'd0 && !bpu_ovr_valid)
  else $error("af_bpu_chk: verify or override in a restart cycle");

  // Update records are all taken
  a_upd_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> bpu_upd_take == 2'(ftq_upd_valid[0]) + 2'(ftq_upd_valid[1]))
  else $error("af_bpu_chk: update records left untaken");

endmodule

bind af_bpu af_bpu_chk u_bpu_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reset_pc       (reset_pc),
    .rs_valid       (rs_valid),
    .rs_flush       (rs_flush),
    .rs_pc_off      (rs_pc_off),
    .rs_taken       (rs_taken),
    .rs_target      (rs_target),
    .ftq_alloc_ok   (ftq_alloc_ok),
    .ftq_restart_ok (ftq_restart_ok),
    .ftq_rs_block   (ftq_rs_start_pc[`AF_PC_W-1:5]),
    .ftq_rs_hist    (ftq_rs_hist),
    .ftq_rs_ras     (ftq_rs_ras),
    .bpu_wr_valid   (bpu_wr_valid),
    .bpu_wr_start_pc(bpu_wr_start_pc),
    .bpu_wr_end_off (bpu_wr_end_off),
    .bpu_wr_taken   (bpu_wr_taken),
    .bpu_wr_kind    (bpu_wr_kind),
    .bpu_wr_target  (bpu_wr_target),
    .bpu_wr_meta    (bpu_wr_meta),
    .bpu_wr_hist    (bpu_wr_hist),
    .bpu_wr_ras     (bpu_wr_ras),
    .bpu_verify     (bpu_verify),
    .bpu_ovr_valid  (bpu_ovr_valid),
    .ftq_upd_valid  (ftq_upd_valid),
    .bpu_upd_take   (bpu_upd_take)
);
