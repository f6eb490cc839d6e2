// Decode checker

`include "af_defines.vh"

module af_decode_chk (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rs_valid,
    input logic                               bpu_ovr_valid,
    input logic                               pd_dec_valid,
    input logic                               dec_pd_ready,
    input logic [          `AF_DEC_LANES-1:0] pd_dec_inst_valid,
    input logic                               dec_uq_valid,
    input logic                               uq_dec_ready,
    input logic [          `AF_DEC_LANES-1:0] dec_uq_uop_valid,
    input logic [`AF_DEC_LANES*`AF_UOP_W-1:0] dec_uq_uop,
    input logic [          `AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    input logic [               `AF_PC_W-1:0] dec_uq_pc,
    input logic                               dec_uq_done,
    input logic                               dec_uq_entry_done,
    input logic [                        4:0] pos_sum
);

  localparam int LANES = `AF_DEC_LANES;
  localparam int UOP_W = `AF_UOP_W;

  // Nothing leaves during reset
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !dec_uq_valid);

  // Output group holds until the queue takes it
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_uq_valid && !uq_dec_ready && !rs_valid && !bpu_ovr_valid |=>
      dec_uq_valid && $stable(
      dec_uq_uop_valid
  ) && $stable(
      dec_uq_uop
  ) && $stable(
      dec_uq_ftq_idx
  ) && $stable(
      dec_uq_pc
  ) && $stable(
      dec_uq_done
  ) && $stable(
      dec_uq_entry_done
  ));

  // Valid micro-ops sit contiguous from lane 0
  a_out_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_uq_valid |-> ((dec_uq_uop_valid & (dec_uq_uop_valid + 1'b1)) == '0));

  a_out_lanes_with_group :
  assert property (@(posedge clk) disable iff (!rst_n) !dec_uq_valid |-> (dec_uq_uop_valid == '0));

  // Input lanes sit contiguous from lane 0
  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_dec_valid |-> ((pd_dec_inst_valid & (pd_dec_inst_valid + 1'b1)) == '0));

  // Group selection never asks for more than eight micro-ops
  a_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_dec_valid && dec_pd_ready |-> (pos_sum <= 5'd8));

  // Every exception micro-op ends its instruction and has no operands
  for (genvar lane = 0; lane < LANES; lane++) begin : g_uop
    // The checks below read only some of the fields
    /* verilator lint_off UNUSEDSIGNAL */
    wire [UOP_W-1:0] uop = dec_uq_uop[lane*UOP_W+:UOP_W];
    /* verilator lint_on UNUSEDSIGNAL */
    a_exc_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_uq_valid && dec_uq_uop_valid[lane] && (uop[`AF_UOP_EXC] != `AF_EXC_NONE) |->
        uop[`AF_UOP_LAST] && !uop[`AF_UOP_CRACK] && !uop[`AF_UOP_FUSED] &&
        (uop[`AF_UOP_IMM] == '0) && (uop[`AF_UOP_FU] == '0) && (uop[`AF_UOP_RD_T] == '0) &&
        (uop[`AF_UOP_RS1_T] == '0) && (uop[`AF_UOP_RS2_T] == '0) &&
        (uop[`AF_UOP_RS3_T] == '0));

    a_hw_len_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_uq_valid && dec_uq_uop_valid[lane] |->
        (uop[`AF_UOP_HWLEN] >= 3'd1) && (uop[`AF_UOP_HWLEN] <= 3'd4));
  end

endmodule

bind af_decode af_decode_chk u_decode_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rs_valid         (rs_valid),
    .bpu_ovr_valid    (bpu_ovr_valid),
    .pd_dec_valid     (pd_dec_valid),
    .dec_pd_ready     (dec_pd_ready),
    .pd_dec_inst_valid(pd_dec_inst_valid),
    .dec_uq_valid     (dec_uq_valid),
    .uq_dec_ready     (uq_dec_ready),
    .dec_uq_uop_valid (dec_uq_uop_valid),
    .dec_uq_uop       (dec_uq_uop),
    .dec_uq_ftq_idx   (dec_uq_ftq_idx),
    .dec_uq_pc        (dec_uq_pc),
    .dec_uq_done      (dec_uq_done),
    .dec_uq_entry_done(dec_uq_entry_done),
    .pos_sum          (pos_sum)
);
