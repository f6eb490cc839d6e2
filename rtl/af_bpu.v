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
    // Training reads the start PC and the resolved exit of each record.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*`AF_UPD_W-1:0] ftq_upd_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [1:0] bpu_upd_take
);

  localparam PC_W = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam KIND_W = `AF_KIND_W;
  localparam HIST_W = `AF_HIST_W;
  localparam RAS_W = `AF_RAS_CKPT_W;
  localparam META_W = `AF_META_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam UPD_W = `AF_UPD_W;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam BLOCK_LSB = PC_W - BLOCK_W;
  localparam IDX_W = `AF_L0_IDX_W;
  localparam HW_LEN_W = 3;
  localparam RECORDS = 2;
  localparam HASH_PAIRS = 19;
  localparam [OFF_W-1:0] LAST_OFF = {OFF_W{1'b1}};

  // Hash an exit PC into two bits, the XOR of pc[2k+2:2k+1] for k = 0 to 18
  function [1:0] path_hash;
    input [PC_W-1:0] pc;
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
    input [PC_W-1:0] pc;
    begin
      hist_shift = (hist << 2) | {{(HIST_W - 2) {1'b0}}, path_hash(pc)};
    end
  endfunction

  // Place the L0 hit and index in the metadata, the rest reads zero
  function [META_W-1:0] l0_meta;
    input hit;
    input [IDX_W-1:0] idx;
    begin
      l0_meta = {META_W{1'b0}};
      l0_meta[`AF_META_L0_HIT] = hit;
      l0_meta[`AF_META_L0_IDX] = hit ? idx : {IDX_W{1'b0}};
    end
  endfunction

  // Hold the pipeline state
  reg walk_done_reg;
  reg walk_done_next;
  reg restart_reg;
  reg restart_next;
  reg ckpt_live_reg;
  reg ckpt_live_next;
  reg [PC_W-1:0] pc_reg;
  reg [PC_W-1:0] pc_next;
  reg [HIST_W-1:0] hist_reg;
  reg [HIST_W-1:0] hist_next;
  reg [RAS_W-1:0] ras_reg;
  reg [RAS_W-1:0] ras_next;
  reg cam_reg;
  reg cam_next;
  reg [IDX_W-1:0] link_reg;
  reg [IDX_W-1:0] link_next;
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
  reg [PC_W-1:0] p2_target_reg;
  reg [PC_W-1:0] p2_target_next;

  // L0 ports
  wire l0_rd1_valid;
  wire l0_rd1_cam;
  wire [IDX_W-1:0] l0_rd1_idx;
  wire [BLOCK_W-1:0] l0_rd1_block;
  wire [OFF_W-1:0] l0_rd1_off;
  wire l0_hit1;
  wire [IDX_W-1:0] l0_hit1_idx;
  wire [OFF_W-1:0] l0_e1_end_off;
  wire [HW_LEN_W-1:0] l0_e1_hw_len;
  wire [KIND_W-1:0] l0_e1_kind;
  wire l0_e1_taken;
  wire [PC_W-1:0] l0_e1_target;
  wire l0_e1_link_valid;
  wire [IDX_W-1:0] l0_e1_link;
  wire l0_rd2_en;
  wire l0_hit2;
  wire [IDX_W-1:0] l0_hit2_idx;
  wire [OFF_W-1:0] l0_e2_end_off;
  wire [HW_LEN_W-1:0] l0_e2_hw_len;
  wire [KIND_W-1:0] l0_e2_kind;
  wire l0_e2_taken;
  wire [PC_W-1:0] l0_e2_target;
  wire l0_e2_link_valid;
  wire [IDX_W-1:0] l0_e2_link;
  wire [2:0] l0_wr_req;
  wire [3*BLOCK_W-1:0] l0_wr_block;
  wire [3*OFF_W-1:0] l0_wr_end_off;
  wire [3*HW_LEN_W-1:0] l0_wr_hw_len;
  wire [3*KIND_W-1:0] l0_wr_kind;
  wire [2:0] l0_wr_taken;
  wire [3*PC_W-1:0] l0_wr_target;
  wire [1:0] l0_wr_valid;
  // Change of request 1 and the written entries are read by the checker and
  // the reference-model monitor alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] l0_upd_change;
  wire [2*IDX_W-1:0] l0_wr_idx;
  wire [1:0] l0_wr_alloc;
  /* verilator lint_on UNUSEDSIGNAL */

  af_l0_btb #(
      .DUAL_TAKEN_EN(DUAL_TAKEN_EN)
  ) u_l0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .l0_rd1_valid    (l0_rd1_valid),
      .l0_rd1_cam      (l0_rd1_cam),
      .l0_rd1_idx      (l0_rd1_idx),
      .l0_rd1_block    (l0_rd1_block),
      .l0_rd1_off      (l0_rd1_off),
      .l0_hit1         (l0_hit1),
      .l0_hit1_idx     (l0_hit1_idx),
      .l0_e1_end_off   (l0_e1_end_off),
      .l0_e1_hw_len    (l0_e1_hw_len),
      .l0_e1_kind      (l0_e1_kind),
      .l0_e1_taken     (l0_e1_taken),
      .l0_e1_target    (l0_e1_target),
      .l0_e1_link_valid(l0_e1_link_valid),
      .l0_e1_link      (l0_e1_link),
      .l0_rd2_en       (l0_rd2_en),
      .l0_hit2         (l0_hit2),
      .l0_hit2_idx     (l0_hit2_idx),
      .l0_e2_end_off   (l0_e2_end_off),
      .l0_e2_hw_len    (l0_e2_hw_len),
      .l0_e2_kind      (l0_e2_kind),
      .l0_e2_taken     (l0_e2_taken),
      .l0_e2_target    (l0_e2_target),
      .l0_e2_link_valid(l0_e2_link_valid),
      .l0_e2_link      (l0_e2_link),
      .l0_wr_req       (l0_wr_req),
      .l0_wr_block     (l0_wr_block),
      .l0_wr_end_off   (l0_wr_end_off),
      .l0_wr_hw_len    (l0_wr_hw_len),
      .l0_wr_kind      (l0_wr_kind),
      .l0_wr_taken     (l0_wr_taken),
      .l0_wr_target    (l0_wr_target),
      .l0_upd_change   (l0_upd_change),
      .l0_wr_valid     (l0_wr_valid),
      .l0_wr_idx       (l0_wr_idx),
      .l0_wr_alloc     (l0_wr_alloc)
  );

  // Decide the P1 write
  wire dual_on = (DUAL_TAKEN_EN != 0) && !ctrl_dual_dis;
  wire room = restart_reg ? ftq_restart_ok : ftq_alloc_ok;
  wire p1_fire = walk_done_reg && !rs_valid && room;

  // Look up the P1 PC. The restart bus stays off the lookup, which is dropped
  // by p1_fire in a restart cycle.
  wire [BLOCK_W-1:0] pc_block = pc_reg[PC_W-1:BLOCK_LSB];

  assign l0_rd1_valid = walk_done_reg;
  assign l0_rd1_cam = cam_reg;
  assign l0_rd1_idx = link_reg;
  assign l0_rd1_block = pc_block;
  assign l0_rd1_off = pc_reg[BLOCK_LSB-1:1];
  assign l0_rd2_en = dual_on;

  // Form the pair
  wire [BLOCK_W-1:0] target1_block = l0_e1_target[PC_W-1:BLOCK_LSB];
  wire same_block = target1_block == pc_block;
  wire pair = l0_hit2 && (target1_block[0] != pc_block[0] || same_block);

  wire [PC_W-1:0] start0 = pc_reg;
  wire [OFF_W-1:0] end0 = l0_hit1 ? l0_e1_end_off : LAST_OFF;
  wire taken0 = l0_hit1 && l0_e1_taken;
  wire [KIND_W-1:0] kind0 = l0_hit1 ? l0_e1_kind : `AF_KIND_NONE;
  wire [PC_W-1:0] target0 = l0_hit1 ? l0_e1_target : {pc_block + 1'b1, {BLOCK_LSB{1'b0}}};
  wire [META_W-1:0] meta0 = l0_meta(l0_hit1, l0_hit1_idx);

  wire [PC_W-1:0] start1 = l0_e1_target;
  wire [OFF_W-1:0] end1 = l0_e2_end_off;
  wire taken1 = l0_e2_taken;
  wire [KIND_W-1:0] kind1 = l0_e2_kind;
  wire [PC_W-1:0] target1 = l0_e2_target;
  wire [META_W-1:0] meta1 = l0_meta(1'b1, l0_hit2_idx);

  // Checkpoint the history before each block. The exit instruction starts
  // hw_len - 1 halfwords below end_off.
  wire [OFF_W-1:0] exit0_off = l0_e1_end_off + 1'b1 - l0_e1_hw_len;
  wire [OFF_W-1:0] exit1_off = l0_e2_end_off + 1'b1 - l0_e2_hw_len;
  wire [PC_W-1:0] exit0_pc = {pc_block, exit0_off, 1'b0};
  wire [PC_W-1:0] exit1_pc = {target1_block, exit1_off, 1'b0};
  wire [HIST_W-1:0] hist0 = hist_reg;
  wire [HIST_W-1:0] hist1 = taken0 ? hist_shift(hist0, exit0_pc) : hist0;
  wire [HIST_W-1:0] hist2 = taken1 ? hist_shift(hist1, exit1_pc) : hist1;

  wire [1:0] wr_valid = {p1_fire && pair, p1_fire};
  wire [1:0] wr_count = {wr_valid[1], wr_valid[0] && !wr_valid[1]};

  // Follow the last entry's link in the next lookup, else compare all blocks.
  // Any L0 write since that entry was read also falls back to the compare.
  wire l0_written = |l0_wr_valid;
  wire last_link_valid = pair ? l0_e2_link_valid : l0_hit1 && l0_e1_link_valid;
  wire [IDX_W-1:0] last_link = pair ? l0_e2_link : l0_e1_link;

  // Restore the history. A redirect takes the checkpoint of its entry and, when
  // the resolving instruction was taken, shifts in the hash of its PC (block of
  // the entry's start PC plus twice rs_pc_off). A flush takes the checkpoint alone.
  wire [PC_W-1:0] rs_exit_pc = {ftq_rs_start_pc[PC_W-1:BLOCK_LSB], rs_pc_off, 1'b0};
  wire [HIST_W-1:0] rs_hist = (!rs_flush && rs_taken) ? hist_shift(
      ftq_rs_hist, rs_exit_pc
  ) : ftq_rs_hist;

  // Compute the next state
  always @* begin
    // End the table walk. The L0 valid bits clear in reset, so it ends in the
    // first cycle after reset.
    walk_done_next = 1'b1;
    restart_next = restart_reg;
    ckpt_live_next = ckpt_live_reg;
    pc_next = pc_reg;
    hist_next = hist_reg;
    ras_next = ras_reg;
    cam_next = cam_reg || l0_written;
    link_next = link_reg;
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
      cam_next = 1'b1;
      p2_count_next = 2'd0;
      if (ckpt_live_reg) begin
        hist_next = rs_hist;
        ras_next  = ftq_rs_ras;
      end
    end else if (p1_fire) begin
      // Advance past the written entries
      restart_next = 1'b0;
      ckpt_live_next = 1'b1;
      pc_next = pair ? target1 : target0;
      hist_next = pair ? hist2 : hist1;
      cam_next = !last_link_valid || l0_written;
      link_next = last_link;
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
      cam_reg <= 1'b1;
      link_reg <= {IDX_W{1'b0}};
      p2_count_reg <= 2'd0;
      p2_idx_reg <= {PTR_W{1'b0}};
      p2_end_off_reg <= LAST_OFF;
      p2_taken_reg <= 1'b0;
      p2_kind_reg <= `AF_KIND_NONE;
      p2_target_reg <= {PC_W{1'b0}};
    end else begin
      walk_done_reg <= walk_done_next;
      restart_reg <= restart_next;
      ckpt_live_reg <= ckpt_live_next;
      pc_reg <= pc_next;
      hist_reg <= hist_next;
      ras_reg <= ras_next;
      cam_reg <= cam_next;
      link_reg <= link_next;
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
  assign bpu_wr_meta = {meta1, meta0};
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

  // Turn each update record into an L0 write request. A taken exit trains its
  // block's exit. A not-taken record trains a fall-through entry when its last
  // instruction reaches the block end, and nothing otherwise.
  genvar u;
  generate
    for (u = 0; u < RECORDS; u = u + 1) begin : g_train
      /* verilator lint_off UNUSEDSIGNAL */
      wire [UPD_W-1:0] rec = ftq_upd_rec[u*UPD_W+:UPD_W];
      wire [PC_W-1:0] start_pc = rec[`AF_UPD_START_PC];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [BLOCK_W-1:0] block = start_pc[PC_W-1:BLOCK_LSB];
      wire taken = rec[`AF_UPD_TAKEN];
      wire [OFF_W-1:0] off = rec[`AF_UPD_OFF];
      wire [HW_LEN_W-1:0] hw_len = rec[`AF_UPD_HWLEN];
      wire [OFF_W:0] exit_end = {1'b0, off} + {{(OFF_W + 1 - HW_LEN_W) {1'b0}}, hw_len};
      wire reaches_end = exit_end[OFF_W];
      wire [OFF_W-1:0] last_hw = exit_end[OFF_W-1:0] - 1'b1;
      wire [OFF_W-1:0] taken_end = reaches_end ? LAST_OFF : last_hw;

      // Count a taken exit's halfwords up to end_off alone, so that the exit
      // PC that P1 derives from end_off and hw_len is the exit's own also for
      // a straddling exit. The count is at most four, so bit 3 stays clear.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [OFF_W-1:0] in_block = taken_end - off + 1'b1;
      /* verilator lint_on UNUSEDSIGNAL */

      assign l0_wr_req[u] = ftq_upd_valid[u] && (taken || reaches_end);
      assign l0_wr_block[u*BLOCK_W+:BLOCK_W] = block;
      assign l0_wr_end_off[u*OFF_W+:OFF_W] = taken ? taken_end : LAST_OFF;
      assign l0_wr_hw_len[u*HW_LEN_W+:HW_LEN_W] = taken ? in_block[HW_LEN_W-1:0] : hw_len;
      assign l0_wr_kind[u*KIND_W+:KIND_W] = taken ? rec[`AF_UPD_KIND] : `AF_KIND_NONE;
      assign l0_wr_taken[u] = taken;
      assign l0_wr_target[u*PC_W+:PC_W] = taken ? rec[`AF_UPD_TARGET] :
          {block + 1'b1, {BLOCK_LSB{1'b0}}};
    end
  endgenerate

  // Leave the P2 write request idle until P2 is built
  assign l0_wr_req[2] = 1'b0;
  assign l0_wr_block[2*BLOCK_W+:BLOCK_W] = {BLOCK_W{1'b0}};
  assign l0_wr_end_off[2*OFF_W+:OFF_W] = {OFF_W{1'b0}};
  assign l0_wr_hw_len[2*HW_LEN_W+:HW_LEN_W] = {HW_LEN_W{1'b0}};
  assign l0_wr_kind[2*KIND_W+:KIND_W] = {KIND_W{1'b0}};
  assign l0_wr_taken[2] = 1'b0;
  assign l0_wr_target[2*PC_W+:PC_W] = {PC_W{1'b0}};

  // Take record 0, and record 1 with it only when record 0 changes nothing,
  // so that at most one update write is made per cycle
  assign bpu_upd_take = !ftq_upd_valid[0] ? 2'd0 :
      (ftq_upd_valid[1] && !l0_upd_change[0]) ? 2'd2 : 2'd1;

endmodule
