// Prediction monitor

module af_bpu_mon (
    input wire clk,
    input wire rst_n,
    input wire [`AF_PC_W-1:0] reset_pc,
    input wire rs_valid,
    input wire rs_flush,
    input wire [`AF_OFF_W-1:0] rs_pc_off,
    input wire rs_taken,
    input wire [`AF_PC_W-1:0] rs_target,
    input wire ctrl_dual_dis,
    input wire [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input wire [`AF_PC_W-1:0] ftq_rs_start_pc,
    input wire [`AF_HIST_W-1:0] ftq_rs_hist,
    input wire [1:0] bpu_wr_valid,
    input wire [2*`AF_PC_W-1:0] bpu_wr_start_pc,
    input wire [2*`AF_OFF_W-1:0] bpu_wr_end_off,
    input wire [1:0] bpu_wr_taken,
    input wire [2*`AF_KIND_W-1:0] bpu_wr_kind,
    input wire [2*`AF_PC_W-1:0] bpu_wr_target,
    input wire [2*`AF_META_W-1:0] bpu_wr_meta,
    input wire [2*`AF_HIST_W-1:0] bpu_wr_hist,
    input wire bpu_ovr_valid,
    input wire [1:0] ftq_upd_valid,
    input wire [2*`AF_UPD_W-1:0] ftq_upd_rec,
    input wire [1:0] bpu_upd_take,
    input wire [1:0] l0_wr_valid,
    input wire [2*`AF_L0_IDX_W-1:0] l0_wr_idx,
    input wire [1:0] l0_wr_alloc
);

  import "DPI-C" function void af_bpu_mon_cycle(
    input bit rst_n,
    input bit [`AF_PC_W-1:0] reset_pc,
    input bit rs_valid,
    input bit rs_flush,
    input bit [`AF_OFF_W-1:0] rs_pc_off,
    input bit rs_taken,
    input bit [`AF_PC_W-1:0] rs_target,
    input bit ctrl_dual_dis,
    input bit [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input bit [`AF_PC_W-1:0] ftq_rs_start_pc,
    input bit [`AF_HIST_W-1:0] ftq_rs_hist,
    input bit [1:0] bpu_wr_valid,
    input bit [2*`AF_PC_W-1:0] bpu_wr_start_pc,
    input bit [2*`AF_OFF_W-1:0] bpu_wr_end_off,
    input bit [1:0] bpu_wr_taken,
    input bit [2*`AF_KIND_W-1:0] bpu_wr_kind,
    input bit [2*`AF_PC_W-1:0] bpu_wr_target,
    input bit [2*`AF_META_W-1:0] bpu_wr_meta,
    input bit [2*`AF_HIST_W-1:0] bpu_wr_hist,
    input bit bpu_ovr_valid,
    input bit [1:0] ftq_upd_valid,
    input bit [2*`AF_UPD_W-1:0] ftq_upd_rec,
    input bit [1:0] bpu_upd_take,
    input bit [1:0] l0_wr_valid,
    input bit [2*`AF_L0_IDX_W-1:0] l0_wr_idx,
    input bit [1:0] l0_wr_alloc
  );

  // Pass the values of each cycle, sampled at its closing edge
  always @(posedge clk) begin
    af_bpu_mon_cycle(rst_n, reset_pc, rs_valid, rs_flush, rs_pc_off, rs_taken, rs_target,
                     ctrl_dual_dis, ftq_tail, ftq_rs_start_pc, ftq_rs_hist, bpu_wr_valid,
                     bpu_wr_start_pc, bpu_wr_end_off, bpu_wr_taken, bpu_wr_kind, bpu_wr_target,
                     bpu_wr_meta, bpu_wr_hist, bpu_ovr_valid, ftq_upd_valid, ftq_upd_rec,
                     bpu_upd_take, l0_wr_valid, l0_wr_idx, l0_wr_alloc);
  end

endmodule

bind af_bpu af_bpu_mon u_af_bpu_mon (
    .clk(clk),
    .rst_n(rst_n),
    .reset_pc(reset_pc),
    .rs_valid(rs_valid),
    .rs_flush(rs_flush),
    .rs_pc_off(rs_pc_off),
    .rs_taken(rs_taken),
    .rs_target(rs_target),
    .ctrl_dual_dis(ctrl_dual_dis),
    .ftq_tail(ftq_tail),
    .ftq_rs_start_pc(ftq_rs_start_pc),
    .ftq_rs_hist(ftq_rs_hist),
    .bpu_wr_valid(bpu_wr_valid),
    .bpu_wr_start_pc(bpu_wr_start_pc),
    .bpu_wr_end_off(bpu_wr_end_off),
    .bpu_wr_taken(bpu_wr_taken),
    .bpu_wr_kind(bpu_wr_kind),
    .bpu_wr_target(bpu_wr_target),
    .bpu_wr_meta(bpu_wr_meta),
    .bpu_wr_hist(bpu_wr_hist),
    .bpu_ovr_valid(bpu_ovr_valid),
    .ftq_upd_valid(ftq_upd_valid),
    .ftq_upd_rec(ftq_upd_rec),
    .bpu_upd_take(bpu_upd_take),
    .l0_wr_valid(l0_wr_valid),
    .l0_wr_idx(l0_wr_idx),
    .l0_wr_alloc(l0_wr_alloc)
);
