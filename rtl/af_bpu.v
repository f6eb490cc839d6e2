// Anoa-IFU prediction pipeline

`include "af_defines.vh"

module af_bpu #(
    parameter DUAL_TAKEN_EN = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [`AF_PC_W-1:0] reset_pc,

    // Restart bus
    input wire rs_valid,
    input wire rs_flush,
    input wire [`AF_OFF_W-1:0] rs_pc_off,
    // The return stack will need the length and kind of the resolving instruction.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2:0] rs_hw_len,
    input wire [`AF_KIND_W-1:0] rs_kind,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire rs_taken,
    input wire [`AF_PC_W-1:0] rs_target,
    input wire ctrl_dual_dis,

    // FTQ state and restart checkpoints
    input wire [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input wire ftq_alloc_ok,
    input wire ftq_restart_ok,
    // Only the block address of the restart entry is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`AF_PC_W-1:0] ftq_rs_start_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`AF_HIST_W-1:0] ftq_rs_hist,
    input wire [`AF_RAS_CKPT_W-1:0] ftq_rs_ras,

    // FTQ writes
    output wire [1:0] bpu_wr_valid,
    output wire [2*`AF_PC_W-1:0] bpu_wr_start_pc,
    output wire [2*`AF_OFF_W-1:0] bpu_wr_end_off,
    output wire [1:0] bpu_wr_taken,
    output wire [2*`AF_KIND_W-1:0] bpu_wr_kind,
    output wire [2*`AF_PC_W-1:0] bpu_wr_target,
    output wire [2*`AF_META_W-1:0] bpu_wr_meta,
    output wire [2*`AF_HIST_W-1:0] bpu_wr_hist,
    output wire [2*`AF_RAS_CKPT_W-1:0] bpu_wr_ras,

    // P2 verify and override
    output wire [1:0] bpu_verify,
    output wire bpu_ovr_valid,
    output wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    output wire [`AF_OFF_W-1:0] bpu_ovr_end_off,
    output wire bpu_ovr_taken,
    output wire [`AF_KIND_W-1:0] bpu_ovr_kind,
    output wire [`AF_PC_W-1:0] bpu_ovr_target,
    output wire [`AF_META_W-1:0] bpu_ovr_meta,

    // Update records
    input wire [1:0] ftq_upd_valid,
    // No predictor table is trained yet, so the record contents are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*`AF_UPD_W-1:0] ftq_upd_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [1:0] bpu_upd_take
);

  localparam P = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam KIND_W = `AF_KIND_W;
  localparam HIST_W = `AF_HIST_W;
  localparam RAS_W = `AF_RAS_CKPT_W;
  localparam META_W = `AF_META_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam BLOCK_LSB = 5;
  localparam BLOCK_W = P - BLOCK_LSB;
  localparam HASH_PAIRS = 19;
  localparam [OFF_W-1:0] LAST_OFF = {OFF_W{1'b1}};

  // Hash an exit PC into two bits, the XOR of pc[2k+2:2k+1] for k = 0 to 18
  function [1:0] path_hash;
    input [P-1:0] pc;
    integer k;
    begin
      path_hash = 2'b00;
      for (k = 0; k < HASH_PAIRS; k = k + 1) begin
        path_hash = path_hash ^ pc[2*k+1+:2];
      end
    end
  endfunction

  // Shift the history on a taken exit. It moves left by two and the hash of the
  // exit PC enters at bits 1:0. A not-taken exit shifts nothing.
  function [HIST_W-1:0] hist_shift;
    input [HIST_W-1:0] hist;
    input [P-1:0] pc;
    begin
      hist_shift = (hist << 2) | {{(HIST_W - 2) {1'b0}}, path_hash(pc)};
    end
  endfunction

  // Hold the pipeline state
  reg walk_done_reg;
  reg walk_done_next;
  reg restart_reg;
  reg restart_next;
  reg ckpt_live_reg;
  reg ckpt_live_next;
  reg [P-1:0] pc_reg;
  reg [P-1:0] pc_next;
  reg [HIST_W-1:0] hist_reg;
  reg [HIST_W-1:0] hist_next;
  reg [RAS_W-1:0] ras_reg;
  reg [RAS_W-1:0] ras_next;
  reg [1:0] p2_count_reg;
  reg [1:0] p2_count_next;
  reg [PTR_W-1:0] p2_idx_reg;
  reg [PTR_W-1:0] p2_idx_next;
  reg [OFF_W-1:0] p2_end_off_reg;
  reg [OFF_W-1:0] p2_end_off_next;
  reg p2_taken_reg;
  reg p2_taken_next;
  reg [KIND_W-1:0] p2_kind_reg;
  reg [KIND_W-1:0] p2_kind_next;
  reg [P-1:0] p2_target_reg;
  reg [P-1:0] p2_target_next;

  // Decide the P1 write
  wire dual_on = (DUAL_TAKEN_EN != 0) && !ctrl_dual_dis;
  wire room = restart_reg ? ftq_restart_ok : ftq_alloc_ok;
  wire p1_fire = walk_done_reg && !rs_valid && room;

  // Form a fall-through pair, each block running to offset 15
  wire [BLOCK_W-1:0] block0 = pc_reg[P-1:BLOCK_LSB];
  wire [BLOCK_W-1:0] block1 = block0 + 1'b1;
  wire [BLOCK_W-1:0] block2 = {block0[BLOCK_W-1:1] + 1'b1, block0[0]};

  wire [P-1:0] start0 = pc_reg;
  wire [OFF_W-1:0] end0 = LAST_OFF;
  wire taken0 = 1'b0;
  wire [KIND_W-1:0] kind0 = `AF_KIND_NONE;
  wire [P-1:0] target0 = {block1, {BLOCK_LSB{1'b0}}};

  wire [P-1:0] start1 = target0;
  wire [OFF_W-1:0] end1 = LAST_OFF;
  wire taken1 = 1'b0;
  wire [KIND_W-1:0] kind1 = `AF_KIND_NONE;
  wire [P-1:0] target1 = {block2, {BLOCK_LSB{1'b0}}};

  // Checkpoint the history before each block
  wire [P-1:0] exit0_pc = {block0, end0, 1'b0};
  wire [P-1:0] exit1_pc = {block1, end1, 1'b0};
  wire [HIST_W-1:0] hist0 = hist_reg;
  wire [HIST_W-1:0] hist1 = taken0 ? hist_shift(hist0, exit0_pc) : hist0;
  wire [HIST_W-1:0] hist2 = taken1 ? hist_shift(hist1, exit1_pc) : hist1;

  wire [1:0] wr_valid = {p1_fire && dual_on, p1_fire};
  wire [1:0] wr_count = {wr_valid[1], wr_valid[0] && !wr_valid[1]};

  // Restore the history. A redirect takes the checkpoint of its entry and, when
  // the resolving instruction was taken, shifts in the hash of its PC (block of
  // the entry's start PC plus twice rs_pc_off). A flush takes the checkpoint alone.
  wire [P-1:0] rs_exit_pc = {ftq_rs_start_pc[P-1:BLOCK_LSB], rs_pc_off, 1'b0};
  wire [HIST_W-1:0] rs_hist = (!rs_flush && rs_taken) ? hist_shift(
      ftq_rs_hist, rs_exit_pc
  ) : ftq_rs_hist;

  // Compute the next state
  always @* begin
    // End the table walk. No table needs clearing yet, so it ends in the first
    // cycle after reset.
    walk_done_next = 1'b1;
    restart_next = restart_reg;
    ckpt_live_next = ckpt_live_reg;
    pc_next = pc_reg;
    hist_next = hist_reg;
    ras_next = ras_reg;
    p2_count_next = wr_count;
    p2_idx_next = p2_idx_reg;
    p2_end_off_next = p2_end_off_reg;
    p2_taken_next = p2_taken_reg;
    p2_kind_next = p2_kind_reg;
    p2_target_next = p2_target_reg;

    if (rs_valid) begin
      // Restart on the target. Before the first write after reset the FTQ holds
      // no checkpoint, so a flush then changes only the start address.
      restart_next = 1'b1;
      pc_next = rs_target;
      p2_count_next = 2'd0;
      if (ckpt_live_reg) begin
        hist_next = rs_hist;
        ras_next  = ftq_rs_ras;
      end
    end else if (p1_fire) begin
      // Advance past the written entries
      restart_next = 1'b0;
      ckpt_live_next = 1'b1;
      pc_next = dual_on ? target1 : target0;
      hist_next = dual_on ? hist2 : hist1;
      p2_idx_next = ftq_tail;
      p2_end_off_next = end0;
      p2_taken_next = taken0;
      p2_kind_next = kind0;
      p2_target_next = target0;
    end
  end

  // Update the registers
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_done_reg <= 1'b0;
      restart_reg <= 1'b1;
      ckpt_live_reg <= 1'b0;
      pc_reg <= reset_pc;
      hist_reg <= {HIST_W{1'b0}};
      ras_reg <= {RAS_W{1'b0}};
      p2_count_reg <= 2'd0;
      p2_idx_reg <= {PTR_W{1'b0}};
      p2_end_off_reg <= LAST_OFF;
      p2_taken_reg <= 1'b0;
      p2_kind_reg <= `AF_KIND_NONE;
      p2_target_reg <= {P{1'b0}};
    end else begin
      walk_done_reg <= walk_done_next;
      restart_reg <= restart_next;
      ckpt_live_reg <= ckpt_live_next;
      pc_reg <= pc_next;
      hist_reg <= hist_next;
      ras_reg <= ras_next;
      p2_count_reg <= p2_count_next;
      p2_idx_reg <= p2_idx_next;
      p2_end_off_reg <= p2_end_off_next;
      p2_taken_reg <= p2_taken_next;
      p2_kind_reg <= p2_kind_next;
      p2_target_reg <= p2_target_next;
    end
  end

  // Drive the FTQ write port
  assign bpu_wr_valid = wr_valid;
  assign bpu_wr_start_pc = {start1, start0};
  assign bpu_wr_end_off = {end1, end0};
  assign bpu_wr_taken = {taken1, taken0};
  assign bpu_wr_kind = {kind1, kind0};
  assign bpu_wr_target = {target1, target0};
  assign bpu_wr_meta = {2 * META_W{1'b0}};
  assign bpu_wr_hist = {hist1, hist0};
  assign bpu_wr_ras = {ras_reg, ras_reg};

  // Verify in P2, which agrees with P1 and never overrides
  assign bpu_verify = rs_valid ? 2'd0 : p2_count_reg;
  assign bpu_ovr_valid = 1'b0;
  assign bpu_ovr_idx = p2_idx_reg;
  assign bpu_ovr_end_off = p2_end_off_reg;
  assign bpu_ovr_taken = p2_taken_reg;
  assign bpu_ovr_kind = p2_kind_reg;
  assign bpu_ovr_target = p2_target_reg;
  assign bpu_ovr_meta = {META_W{1'b0}};

  // Take every update record. No predictor table is built yet, so nothing
  // consumes them and they are dropped here.
  assign bpu_upd_take = {ftq_upd_valid[1], ftq_upd_valid[0] && !ftq_upd_valid[1]};

endmodule
