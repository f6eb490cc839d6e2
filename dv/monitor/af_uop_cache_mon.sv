// Micro-op cache monitor

`include "af_defines.vh"

module af_uop_cache_mon #(
    parameter COARSE_REPLACE_EN = 1,
    parameter EPOCH_FILLS       = 256,
    parameter HOLD_EPOCHS       = 8
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          rs_valid,
    input wire                          rs_flush,
    input wire [1:0]                    rs_flush_kind,
    input wire                          bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0]      bpu_ovr_idx,
    input wire [1:0]                    cur_priv,
    input wire                          ctrl_uc_dis,
    input wire                          ctrl_coarse_dis,
    input wire [1:0]                    fetch_uc_valid,
    input wire                          uc_fetch_ready,
    input wire [2*`AF_PC_W-1:0]         fetch_uc_pc,
    input wire [7:0]                    fetch_uc_end_off,
    input wire [2*`AF_FTQ_PTR_W-1:0]    fetch_uc_ftq_idx,
    input wire                          fetch_uc_first,
    input wire [1:0]                    uc_fetch_hit,
    input wire [1:0]                    uc_fetch_spill,
    input wire [1:0]                    uc_uq_valid,
    input wire                          uq_uc_take,
    input wire [2*`AF_FTQ_PTR_W-1:0]    uc_uq_ftq_idx,
    input wire [2*`AF_PC_W-1:0]         uc_uq_pc,
    input wire [15:0]                   uc_uq_uop_valid,
    input wire [15:0]                   uc_uq_uop_ent,
    input wire [16*`AF_UOP_W-1:0]       uc_uq_uop,
    input wire                          dec_uq_valid,
    input wire [7:0]                    dec_uq_uop_valid,
    input wire [8*`AF_UOP_W-1:0]        dec_uq_uop,
    input wire [`AF_FTQ_PTR_W-1:0]      dec_uq_ftq_idx,
    input wire [`AF_PC_W-1:0]           dec_uq_pc,
    input wire                          dec_uq_done,
    input wire                          dec_uq_entry_done,
    input wire [2:0]                    dec_uq_way,
    input wire                          dec_uq_first,
    input wire                          dec_uq_evicted,
    input wire                          uq_dec_take,
    input wire [11:0]                   ftq_align_end_off,
    input wire                          ic_uc_inv_valid,
    input wire [5:0]                    ic_uc_inv_set,
    input wire [2:0]                    ic_uc_inv_way,
    input wire [2:0]                    uc_status_escape,
    input wire                          uc_status_train,
    input wire [7:0]                    uc_status_epoch,
    input wire [1:0]                    uc_lk_valid,
    input wire [2*`AF_PC_W-1:0]         uc_lk_pc,
    input wire [7:0]                    uc_lk_end_off,
    input wire [1:0]                    uc_lk_priv,
    input wire [1:0]                    uc_lk_hit,
    input wire [5:0]                    uc_lk_way,
    input wire                          uc_fill_valid,
    input wire [`AF_PC_W-1:0]           uc_fill_pc,
    input wire [3:0]                    uc_fill_end_off,
    input wire [3:0]                    uc_fill_count,
    input wire [1:0]                    uc_fill_priv,
    input wire [2:0]                    uc_fill_ic_way,
    input wire [5:0]                    uc_fill_way,
    input wire                          uc_fill_drop
);

  import "DPI-C" function void af_uc_mon_config(
    input int coarse_built,
    input int epoch_fills,
    input int hold_epochs
  );
  import "DPI-C" function void af_uc_mon_control(
    input bit       rst_n,
    input bit       rs_valid,
    input bit       rs_flush,
    input bit [1:0] rs_flush_kind,
    input bit       ovr_valid,
    input bit [5:0] ovr_idx,
    input bit [1:0] cur_priv,
    input bit       uc_dis,
    input bit       coarse_dis,
    input bit       inv_valid,
    input bit [5:0] inv_set,
    input bit [2:0] inv_way,
    input bit [2:0] st_escape,
    input bit       st_train,
    input bit [7:0] st_epoch
  );
  import "DPI-C" function void af_uc_mon_fetch(
    input bit [1:0]  valid,
    input bit        ready,
    input bit [77:0] pc,
    input bit [7:0]  end_off,
    input bit [11:0] ftq_idx,
    input bit        first,
    input bit [1:0]  hit,
    input bit [1:0]  spill
  );
  import "DPI-C" function void af_uc_mon_queue(
    input bit [1:0]    valid,
    input bit          take,
    input bit [11:0]   ftq_idx,
    input bit [77:0]   pc,
    input bit [15:0]   uop_valid,
    input bit [15:0]   uop_ent,
    input bit [1743:0] uop
  );
  import "DPI-C" function void af_uc_mon_decode(
    input bit         valid,
    input bit         take,
    input bit [7:0]   uop_valid,
    input bit [871:0] uop,
    input bit [5:0]   ftq_idx,
    input bit [38:0]  pc,
    input bit         done,
    input bit         entry_done,
    input bit [2:0]   way,
    input bit         first,
    input bit [3:0]   end_off,
    input bit         evicted
  );
  import "DPI-C" function void af_uc_mon_trace(
    input bit [1:0]  lk_valid,
    input bit [77:0] lk_pc,
    input bit [7:0]  lk_end_off,
    input bit [1:0]  lk_priv,
    input bit [1:0]  lk_hit,
    input bit [5:0]  lk_way,
    input bit        fill_valid,
    input bit [38:0] fill_pc,
    input bit [3:0]  fill_end_off,
    input bit [3:0]  fill_count,
    input bit [1:0]  fill_priv,
    input bit [2:0]  fill_ic_way,
    input bit [5:0]  fill_way,
    input bit        fill_drop
  );
  import "DPI-C" function void af_uc_mon_end();

  initial af_uc_mon_config(COARSE_REPLACE_EN, EPOCH_FILLS, HOLD_EPOCHS);

  // Take the eviction mark of a decode group
  wire dec_evicted = dec_uq_evicted;

  // Hand the cycle's values over at the clock edge, before any register updates
  always @(posedge clk) begin
    af_uc_mon_control(rst_n, rs_valid, rs_flush, rs_flush_kind, bpu_ovr_valid, bpu_ovr_idx, cur_priv,
                      ctrl_uc_dis, ctrl_coarse_dis, ic_uc_inv_valid, ic_uc_inv_set, ic_uc_inv_way,
                      uc_status_escape, uc_status_train, uc_status_epoch);
    af_uc_mon_fetch(fetch_uc_valid, uc_fetch_ready, fetch_uc_pc, fetch_uc_end_off, fetch_uc_ftq_idx,
                    fetch_uc_first, uc_fetch_hit, uc_fetch_spill);
    af_uc_mon_queue(uc_uq_valid, uq_uc_take, uc_uq_ftq_idx, uc_uq_pc, uc_uq_uop_valid, uc_uq_uop_ent, uc_uq_uop);
    af_uc_mon_decode(dec_uq_valid, uq_dec_take, dec_uq_uop_valid, dec_uq_uop, dec_uq_ftq_idx, dec_uq_pc,
                     dec_uq_done, dec_uq_entry_done, dec_uq_way, dec_uq_first, ftq_align_end_off[3:0],
                     dec_evicted);
    af_uc_mon_trace(uc_lk_valid, uc_lk_pc, uc_lk_end_off, uc_lk_priv, uc_lk_hit, uc_lk_way, uc_fill_valid,
                    uc_fill_pc, uc_fill_end_off, uc_fill_count, uc_fill_priv, uc_fill_ic_way, uc_fill_way,
                    uc_fill_drop);
    af_uc_mon_end();
  end

endmodule

bind af_uop_cache af_uop_cache_mon #(
    .COARSE_REPLACE_EN(COARSE_REPLACE_EN),
    .EPOCH_FILLS      (EPOCH_FILLS),
    .HOLD_EPOCHS      (HOLD_EPOCHS)
) u_uop_cache_mon (.*);
