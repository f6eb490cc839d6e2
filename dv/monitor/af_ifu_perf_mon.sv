// Performance monitor for the top-level measurements

`include "af_defines.vh"

// Stop on a misspelt or missing wire rather than binding an implicit net
`default_nettype none

module af_ifu_perf_mon (
    input wire        clk,
    input wire        rst_n,
    input wire [1:0]  bpu_wr_valid,
    input wire [1:0]  bpu_wr_taken,
    input wire [63:0] bpu_wr_meta,
    input wire        bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire        rs_valid,
    input wire        rs_flush,
    input wire [`AF_FTQ_IDX_W-1:0] rs_ftq_idx,
    input wire [1:0]  fetch_uc_valid,
    input wire        uc_fetch_ready,
    input wire        fetch_uc_first,
    input wire [1:0]  uc_fetch_hit,
    input wire [1:0]  uc_fetch_spill,
    input wire        ic_uc_inv_valid,
    input wire [1:0]  uc_uq_valid,
    input wire        uq_uc_take,
    input wire [15:0] uc_uq_uop_valid,
    input wire [2*`AF_FTQ_PTR_W-1:0] uc_uq_ftq_idx,
    input wire        dec_uq_valid,
    input wire [`AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    input wire        uq_bnd_valid,
    input wire [`AF_FTQ_IDX_W-1:0] uq_bnd_ftq_idx,
    input wire [`AF_PC_W-1:0] uq_bnd_target
);

  import "DPI-C" function void af_perf_bpu(
    input int valid,
    input int taken,
    input int l0_hit
  );

  import "DPI-C" function void af_perf_ovr(
    input int ovr_valid,
    input int ovr_idx,
    input int restart,
    input int flush,
    input int restart_idx
  );

  import "DPI-C" function void af_perf_uc(
    input int lookup,
    input int first,
    input int hit,
    input int offer,
    input int take,
    input int uops,
    input int spill,
    input int inv
  );

  import "DPI-C" function void af_perf_bnd(
    input int bnd_valid,
    input int bnd_idx,
    input int dec_valid,
    input int dec_idx,
    input int uc_valid,
    input int uc_idx,
    input longint bnd_target
  );

  // Report every cycle out of reset
  always @(posedge clk) begin
    if (rst_n) begin
      af_perf_bpu({30'd0, bpu_wr_valid}, {30'd0, bpu_wr_taken},
                  {30'd0, bpu_wr_meta[32+`AF_META_L0_HIT], bpu_wr_meta[`AF_META_L0_HIT]});
      af_perf_ovr({31'd0, bpu_ovr_valid}, {{(32-`AF_FTQ_PTR_W){1'b0}}, bpu_ovr_idx}, {31'd0, rs_valid},
                  {31'd0, rs_flush}, {{(32-`AF_FTQ_IDX_W){1'b0}}, rs_ftq_idx});
      af_perf_uc({30'd0, fetch_uc_valid & {2{uc_fetch_ready}}}, {31'd0, fetch_uc_first}, {30'd0, uc_fetch_hit},
                 {30'd0, uc_uq_valid}, {31'd0, uq_uc_take}, {16'd0, uc_uq_uop_valid},
                 {30'd0, uc_fetch_hit & uc_fetch_spill}, {31'd0, ic_uc_inv_valid});
      af_perf_bnd({31'd0, uq_bnd_valid}, {{(32-`AF_FTQ_IDX_W){1'b0}}, uq_bnd_ftq_idx}, {31'd0, dec_uq_valid},
                  {{(32-`AF_FTQ_PTR_W){1'b0}}, dec_uq_ftq_idx}, {30'd0, uc_uq_valid},
                  {{(32-2*`AF_FTQ_PTR_W){1'b0}}, uc_uq_ftq_idx}, {{(64-`AF_PC_W){1'b0}}, uq_bnd_target});
    end
  end

endmodule

bind af_ifu af_ifu_perf_mon perf_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .bpu_wr_valid   (bpu_wr_valid),
    .bpu_wr_taken   (bpu_wr_taken),
    .bpu_wr_meta    (bpu_wr_meta),
    .bpu_ovr_valid  (bpu_ovr_valid),
    .bpu_ovr_idx    (bpu_ovr_idx),
    .rs_valid       (rs_valid),
    .rs_flush       (rs_flush),
    .rs_ftq_idx     (rs_ftq_idx),
    .fetch_uc_valid (fetch_uc_valid),
    .uc_fetch_ready (uc_fetch_ready),
    .fetch_uc_first (fetch_uc_first),
    .uc_fetch_hit   (uc_fetch_hit),
    .uc_fetch_spill (uc_fetch_spill),
    .ic_uc_inv_valid(ic_uc_inv_valid),
    .uc_uq_valid    (uc_uq_valid),
    .uq_uc_take     (uq_uc_take),
    .uc_uq_uop_valid(uc_uq_uop_valid),
    .uc_uq_ftq_idx  (uc_uq_ftq_idx),
    .dec_uq_valid   (dec_uq_valid),
    .dec_uq_ftq_idx (dec_uq_ftq_idx),
    .uq_bnd_valid   (uq_bnd_valid),
    .uq_bnd_ftq_idx (uq_bnd_ftq_idx),
    .uq_bnd_target  (uq_bnd_target)
);

`default_nettype wire
