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
    input wire [2:0] rs_hw_len,
    input wire [`AF_KIND_W-1:0] rs_kind,
    input wire rs_taken,
    input wire [`AF_PC_W-1:0] rs_target,
    input wire ctrl_dual_dis,

    // Back-end flush, recorded during the clear walk, and the restart that
    // ends the walk
    input wire flush_valid,
    input wire [`AF_PC_W-1:0] flush_target,
    input wire [`AF_PRIV_W-1:0] flush_priv,
    output wire boot_rs_valid,
    output wire [`AF_PC_W-1:0] boot_rs_target,
    output wire [`AF_PRIV_W-1:0] boot_rs_priv,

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
    output wire [1:0] bpu_verify_quiet,
    output wire bpu_walk,
    output wire bpu_ovr_valid,
    output wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    output wire [`AF_OFF_W-1:0] bpu_ovr_end_off,
    output wire bpu_ovr_taken,
    output wire [`AF_KIND_W-1:0] bpu_ovr_kind,
    output wire [`AF_PC_W-1:0] bpu_ovr_target,
    output wire [`AF_META_W-1:0] bpu_ovr_meta,

    // Update records
    input wire [1:0] ftq_upd_valid,
    input wire [1:0] ftq_upd_skip,
    input wire [2*`AF_UPD_W-1:0] ftq_upd_rec,
    output wire [1:0] bpu_upd_take
);

  localparam PC_W = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam KIND_W = `AF_KIND_W;
  localparam HIST_W = `AF_HIST_W;
  localparam RAS_W = `AF_RAS_CKPT_W;
  localparam META_W = `AF_META_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam BLOCK_LSB = PC_W - BLOCK_W;
  localparam IDX_W = `AF_L0_IDX_W;
  localparam HW_LEN_W = 3;
  localparam HASH_PAIRS = 19;
  localparam WAYS = `AF_BTB_WAYS;
  localparam HW = `AF_BLOCK_HW;
  localparam TABLES = `AF_TAGE_TABLES;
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
  wire [OFF_W-1:0] l0_e1_next_off;
  wire [KIND_W-1:0] l0_e1_kind;
  wire l0_e1_taken;
  wire [PC_W-1:0] l0_e1_target;
  wire l0_e1_link_valid;
  wire [IDX_W-1:0] l0_e1_link;
  wire l0_rd2_en;
  wire [IDX_W-1:0] l0_rd2_idx;
  wire [IDX_W-1:0] l0_e1_next_link;
  wire [IDX_W-1:0] l0_e2_next_link;
  wire l0_hit2;
  wire [IDX_W-1:0] l0_hit2_idx;
  wire [OFF_W-1:0] l0_e2_end_off;
  wire [HW_LEN_W-1:0] l0_e2_hw_len;
  wire [OFF_W-1:0] l0_e2_next_off;
  wire [KIND_W-1:0] l0_e2_kind;
  wire l0_e2_taken;
  wire [PC_W-1:0] l0_e2_target;
  wire l0_e2_link_valid;
  wire [IDX_W-1:0] l0_e2_link;
  wire [PC_W-1:0] l0_e2_start;
  wire l0_e2_after_ret;
  wire [2:0] l0_wr_req;
  wire [3*BLOCK_W-1:0] l0_wr_block;
  wire [3*OFF_W-1:0] l0_wr_end_off;
  wire [3*HW_LEN_W-1:0] l0_wr_hw_len;
  wire [3*OFF_W-1:0] l0_wr_next_off;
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
      .l0_e1_next_off  (l0_e1_next_off),
      .l0_e1_kind      (l0_e1_kind),
      .l0_e1_taken     (l0_e1_taken),
      .l0_e1_target    (l0_e1_target),
      .l0_e1_link_valid(l0_e1_link_valid),
      .l0_e1_link      (l0_e1_link),
      .l0_rd2_en       (l0_rd2_en),
      .l0_rd2_idx      (l0_rd2_idx),
      .l0_e1_next_link (l0_e1_next_link),
      .l0_e2_next_link (l0_e2_next_link),
      .l0_hit2         (l0_hit2),
      .l0_hit2_idx     (l0_hit2_idx),
      .l0_e2_end_off   (l0_e2_end_off),
      .l0_e2_hw_len    (l0_e2_hw_len),
      .l0_e2_next_off  (l0_e2_next_off),
      .l0_e2_kind      (l0_e2_kind),
      .l0_e2_taken     (l0_e2_taken),
      .l0_e2_target    (l0_e2_target),
      .l0_e2_link_valid(l0_e2_link_valid),
      .l0_e2_link      (l0_e2_link),
      .l0_e2_start     (l0_e2_start),
      .l0_e2_after_ret (l0_e2_after_ret),
      .l0_wr_req       (l0_wr_req),
      .l0_wr_block     (l0_wr_block),
      .l0_wr_end_off   (l0_wr_end_off),
      .l0_wr_hw_len    (l0_wr_hw_len),
      .l0_wr_next_off  (l0_wr_next_off),
      .l0_wr_kind      (l0_wr_kind),
      .l0_wr_taken     (l0_wr_taken),
      .l0_wr_target    (l0_wr_target),
      .l0_upd_change   (l0_upd_change),
      .l0_wr_valid     (l0_wr_valid),
      .l0_wr_idx       (l0_wr_idx),
      .l0_wr_alloc     (l0_wr_alloc)
  );

  // Pipeline state
  reg walk_done_reg;
  reg [`AF_WALK_ROW_W-1:0] walk_row_reg;
  reg restart_reg;
  reg restart_next;
  reg ckpt_live_reg;
  reg ckpt_live_next;
  reg [PC_W-1:0] pc_reg;
  reg [PC_W-1:0] pc_next;
  reg [HIST_W-1:0] hist_reg;
  reg [HIST_W-1:0] hist_next;
  reg cam_reg;
  reg cam_next;
  reg [IDX_W-1:0] link_reg;
  reg [IDX_W-1:0] link_next;
  reg [IDX_W-1:0] link2_reg;
  reg [IDX_W-1:0] link2_next;

  // Entries in P2, entry 1 in the upper half of each vector
  reg [1:0] p2_valid_reg;
  reg [PTR_W-1:0] p2_idx_reg;
  reg [2*BLOCK_W-1:0] p2_block_reg;
  reg [2*OFF_W-1:0] p2_start_off_reg;
  reg [2*OFF_W-1:0] p2_end_off_reg;
  reg [1:0] p2_taken_reg;
  reg [2*KIND_W-1:0] p2_kind_reg;
  reg [2*PC_W-1:0] p2_target_reg;
  reg [2*PC_W-1:0] p2_ras_top_reg;
  reg [2*META_W-1:0] p2_meta_reg;
  reg [2*HIST_W-1:0] p2_hist_reg;
  reg [2*RAS_W-1:0] p2_ras_reg;

  // Registered P2 result
  reg [1:0] verify_reg;
  reg [1:0] verify_quiet_reg;
  reg ovr_valid_reg;
  reg [PTR_W-1:0] ovr_idx_reg;
  reg [OFF_W-1:0] ovr_end_off_reg;
  reg ovr_taken_reg;
  reg [KIND_W-1:0] ovr_kind_reg;
  reg [PC_W-1:0] ovr_target_reg;
  reg [META_W-1:0] ovr_meta_reg;
  reg [BLOCK_W-1:0] ovr_block_reg;
  reg [OFF_W-1:0] dec_end_off_reg;
  reg [HW_LEN_W-1:0] dec_hw_len_reg;
  reg [OFF_W-1:0] dec_next_off_reg;
  reg dec_taken_reg;
  reg [KIND_W-1:0] dec_kind_reg;
  reg [PC_W-1:0] dec_target_reg;

  // Main tables
  wire [1:0] tbl_rd_en;
  wire [2*BLOCK_W-1:0] tbl_rd_block;
  wire [2*HIST_W-1:0] tbl_rd_hist;
  wire walk_valid;
  wire [`AF_WALK_ROW_W-1:0] walk_row;
  wire [2*WAYS-1:0] btb_rd_hit;
  wire [2*WAYS*OFF_W-1:0] btb_rd_off;
  wire [2*WAYS*KIND_W-1:0] btb_rd_kind;
  wire [2*WAYS*HW_LEN_W-1:0] btb_rd_len;
  wire [2*WAYS*PC_W-1:0] btb_rd_target;
  wire [2*HW-1:0] tage_rd_taken;
  wire [2*HW-1:0] tage_rd_quiet;
  wire [1:0] itt_rd_hit;
  wire [2*PC_W-1:0] itt_rd_target;
  wire [2*2-1:0] itt_rd_conf;
  wire trn_valid;
  wire trn_bank;
  wire [OFF_W-1:0] trn_off;
  wire [HW_LEN_W-1:0] trn_len;
  wire [KIND_W-1:0] trn_kind;
  wire trn_taken;
  wire [PC_W-1:0] trn_target;
  wire btb_wr_need;
  wire tage_wr_need;
  wire itt_wr_need;
  wire trn_wr;
  wire btb_trn_hit;
  wire btb_trn_same_target;

  // Return stack
  wire [PC_W-1:0] ras_top;
  // The address below the top after a restore is read by the checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PC_W-1:0] ras_second;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RAS_W-1:0] ras_ckpt;
  wire [PC_W-1:0] ras_pair_top;
  wire [PC_W-1:0] ras_pair_second;
  wire [RAS_W-1:0] ras_ckpt1;
  wire ras_p1_valid;
  wire [2*2-1:0] ras_p1_op;
  wire [2*PC_W-1:0] ras_p1_addr;
  wire ras_fix_valid;
  wire [RAS_W-1:0] ras_fix_ckpt;
  wire [1:0] ras_fix_op;
  wire [PC_W-1:0] ras_fix_addr;
  wire [2*2-1:0] ras_cmt_op;
  wire [2*PC_W-1:0] ras_cmt_addr;

  // Training
  wire trn_force;
  wire [1:0] trn_rd_en;
  wire [BLOCK_W-1:0] trn_rd_block;
  wire [HIST_W-1:0] trn_rd_hist;
  wire [1:0] p1_reads;

  // Decide the P1 write. A forced training access of a bank stops P1 for
  // that cycle.
  wire dual_on = (DUAL_TAKEN_EN != 0) && !ctrl_dual_dis;
  wire room = restart_reg ? ftq_restart_ok : ftq_alloc_ok;
  wire p1_try = walk_done_reg && room && !trn_force;
  wire p1_fire = p1_try && !rs_valid;

  // Look up the P1 PC. The restart bus stays off the lookup, which is dropped
  // by p1_fire in a restart cycle.
  wire [BLOCK_W-1:0] pc_block = pc_reg[PC_W-1:BLOCK_LSB];

  assign l0_rd1_valid = walk_done_reg;
  assign l0_rd1_cam = cam_reg;
  assign l0_rd1_idx = link_reg;
  assign l0_rd1_block = pc_block;
  assign l0_rd1_off = pc_reg[BLOCK_LSB-1:1];
  assign l0_rd2_en = dual_on;
  assign l0_rd2_idx = link2_reg;

  // Name the return-stack operation of each port's entry
  wire call0 = l0_hit1 && l0_e1_taken && l0_e1_kind == `AF_KIND_CALL;
  wire ret0 = l0_hit1 && l0_e1_taken && l0_e1_kind == `AF_KIND_RET;
  wire call1 = l0_e2_taken && l0_e2_kind == `AF_KIND_CALL;
  wire ret1 = l0_e2_taken && l0_e2_kind == `AF_KIND_RET;

  // Push the address after the exit, which is halfword next_off of the block,
  // or of the next block when the exit reaches the block end. Entry 1 takes
  // its start from port 2, which never waits for the compare of all blocks.
  wire [BLOCK_W-1:0] target1_block = l0_e2_start[PC_W-1:BLOCK_LSB];
  wire [BLOCK_W-1:0] push0_block = l0_e1_end_off == LAST_OFF ? pc_block + 1'b1 : pc_block;
  wire [BLOCK_W-1:0] push1_block = l0_e2_end_off == LAST_OFF ? target1_block + 1'b1 : target1_block;
  wire [PC_W-1:0] push0 = {push0_block, l0_e1_next_off, 1'b0};
  wire [PC_W-1:0] push1 = {push1_block, l0_e2_next_off, 1'b0};

  // Use port 2 after a return only when the L0 target is the stack top,
  // because the link was made for the stored target
  wire ret_link_ok = !ret0 || l0_e1_target == ras_top;
  wire pair_ret_ok = !l0_e2_after_ret || l0_e2_start == ras_pair_top;

  // Form the pair
  wire same_block = target1_block == pc_block;
  wire pair = l0_hit2 && pair_ret_ok && (target1_block[0] != pc_block[0] || same_block);

  wire [PC_W-1:0] start0 = pc_reg;
  wire [OFF_W-1:0] end0 = l0_hit1 ? l0_e1_end_off : LAST_OFF;
  wire taken0 = l0_hit1 && l0_e1_taken;
  wire [KIND_W-1:0] kind0 = l0_hit1 ? l0_e1_kind : `AF_KIND_NONE;
  wire [PC_W-1:0] target0 = !l0_hit1 ? {pc_block + 1'b1, {BLOCK_LSB{1'b0}}} :
      ret0 ? ras_top : l0_e1_target;
  wire [META_W-1:0] meta0 = l0_meta(l0_hit1, l0_hit1_idx);

  // A return in entry 1 pops what entry 0 left on the stack. A pair never
  // follows a restore, so the stack registers alone give these addresses.
  wire [PC_W-1:0] ras_top1 = call0 ? push0 : ret0 ? ras_pair_second : ras_pair_top;

  wire [PC_W-1:0] start1 = l0_e2_start;
  wire [OFF_W-1:0] end1 = l0_e2_end_off;
  wire taken1 = l0_e2_taken;
  wire [KIND_W-1:0] kind1 = l0_e2_kind;
  wire [PC_W-1:0] target1 = ret1 ? ras_top1 : l0_e2_target;
  reg [META_W-1:0] meta1;

  always @* begin
    meta1 = l0_meta(1'b1, l0_hit2_idx);
    meta1[`AF_META_HIST_ADJ] = taken0;
    meta1[`AF_META_HIST_TOP] = taken0 ? hist_reg[HIST_W-1:HIST_W-2] : 2'b00;
  end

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

  // Look up the main tables for the blocks of the pair. P1 reads both banks,
  // the other one with the block of port 1's target, whenever it may write,
  // so that every select of the table addresses is early and the second
  // block's address is the L0 target through the index hash alone.
  wire bank0 = pc_block[0];
  wire [BLOCK_W-1:1] read_block = l0_e1_target[PC_W-1:BLOCK_LSB+1];

  assign p1_reads = {2{p1_try}};

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire p1_here = bank0 == b[0];
      assign tbl_rd_en[b] = p1_reads[b] || trn_rd_en[b];
      assign tbl_rd_block[b*BLOCK_W+:BLOCK_W] = !p1_reads[b] ? trn_rd_block :
          p1_here ? pc_block : {read_block[BLOCK_W-1:1], b[0]};
      assign tbl_rd_hist[b*HIST_W+:HIST_W] = p1_reads[b] ? hist_reg : trn_rd_hist;
    end
  endgenerate

  // Drive the return stack with the pair's operations
  wire [1:0] op0 = call0 ? `AF_RAS_PUSH : ret0 ? `AF_RAS_POP : `AF_RAS_NONE;
  wire [1:0] op1 = !pair ? `AF_RAS_NONE : call1 ? `AF_RAS_PUSH : ret1 ? `AF_RAS_POP : `AF_RAS_NONE;

  assign ras_p1_valid = p1_fire;
  assign ras_p1_op = {op1, op0};
  assign ras_p1_addr = {push1, push0};

  // Follow the last entry's link in the next lookup, else compare all blocks.
  // Any L0 write since that entry was read also falls back to the compare,
  // and so does a return whose stack target differs from the stored target,
  // for which the link was made. The link of that link is registered too, so
  // that port 2 reads by a register and not through port 1.
  wire l0_written = |l0_wr_valid;
  wire ret1_link_ok = !ret1 || l0_e2_target == ras_top1;
  wire last_link_valid = pair ? l0_e2_link_valid && ret1_link_ok :
      l0_hit1 && l0_e1_link_valid && ret_link_ok;
  wire [IDX_W-1:0] last_link = pair ? l0_e2_link : l0_e1_link;
  wire [IDX_W-1:0] last_next_link = pair ? l0_e2_next_link : l0_e1_next_link;

  // Restore the history. A redirect takes the checkpoint of its entry and, when
  // the resolving instruction was taken, shifts in the hash of its PC (block of
  // the entry's start PC plus twice rs_pc_off). A flush takes the checkpoint alone.
  wire [PC_W-1:0] rs_exit_pc = {ftq_rs_start_pc[PC_W-1:BLOCK_LSB], rs_pc_off, 1'b0};
  wire rs_exit_taken = !rs_flush && rs_taken;
  wire [HIST_W-1:0] rs_hist = rs_exit_taken ? hist_shift(ftq_rs_hist, rs_exit_pc) : ftq_rs_hist;
  // Add in halfwords, so the push address keeps bit 0 clear by construction.
  // The offset sum comes from the restart bus alone and picks the entry's
  // block or the next one, so the late block read passes one increment.
  wire [OFF_W:0] rs_push_low = {1'b0, rs_pc_off} + {{(OFF_W + 1 - HW_LEN_W) {1'b0}}, rs_hw_len};
  wire [BLOCK_W-1:0] rs_block = ftq_rs_start_pc[PC_W-1:BLOCK_LSB];
  wire [BLOCK_W-1:0] rs_push_block = rs_push_low[OFF_W] ? rs_block + 1'b1 : rs_block;
  wire [PC_W-1:0] rs_push = {rs_push_block, rs_push_low[OFF_W-1:0], 1'b0};
  wire [1:0] rs_op = !rs_exit_taken ? `AF_RAS_NONE : rs_kind == `AF_KIND_CALL ? `AF_RAS_PUSH :
      rs_kind == `AF_KIND_RET ? `AF_RAS_POP : `AF_RAS_NONE;

  // Decide both P2 entries
  wire [1:0] p2_override;
  wire [1:0] p2_quiet;
  wire [2*OFF_W-1:0] p2_new_end_off;
  wire [1:0] p2_new_taken;
  wire [2*KIND_W-1:0] p2_new_kind;
  wire [2*PC_W-1:0] p2_new_target;
  wire [2*PC_W-1:0] p2_new_exit_pc;
  wire [2*PC_W-1:0] p2_new_push_pc;
  wire [2*OFF_W-1:0] p2_dec_end_off;
  wire [2*HW_LEN_W-1:0] p2_dec_hw_len;
  wire [2*OFF_W-1:0] p2_dec_next_off;
  wire [1:0] p2_dec_taken;
  wire [2*KIND_W-1:0] p2_dec_kind;
  wire [2*PC_W-1:0] p2_dec_target;

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_p2
      wire bank = p2_block_reg[e*BLOCK_W];
      wire [WAYS-1:0] hit = btb_rd_hit[bank*WAYS+:WAYS];

      af_bpu_p2 u_p2 (
          .p2_block       (p2_block_reg[e*BLOCK_W+:BLOCK_W]),
          .p2_start_off   (p2_start_off_reg[e*OFF_W+:OFF_W]),
          .p2_end_off     (p2_end_off_reg[e*OFF_W+:OFF_W]),
          .p2_taken       (p2_taken_reg[e]),
          .p2_kind        (p2_kind_reg[e*KIND_W+:KIND_W]),
          .p2_target      (p2_target_reg[e*PC_W+:PC_W]),
          .p2_ras_top     (p2_ras_top_reg[e*PC_W+:PC_W]),
          .btb_rd_hit     (hit),
          .btb_rd_off     (btb_rd_off[bank*WAYS*OFF_W+:WAYS*OFF_W]),
          .btb_rd_kind    (btb_rd_kind[bank*WAYS*KIND_W+:WAYS*KIND_W]),
          .btb_rd_len     (btb_rd_len[bank*WAYS*HW_LEN_W+:WAYS*HW_LEN_W]),
          .btb_rd_target  (btb_rd_target[bank*WAYS*PC_W+:WAYS*PC_W]),
          .tage_rd_taken  (tage_rd_taken[bank*HW+:HW]),
          .tage_rd_quiet  (tage_rd_quiet[bank*HW+:HW]),
          .itt_rd_hit     (itt_rd_hit[bank]),
          .itt_rd_target  (itt_rd_target[bank*PC_W+:PC_W]),
          .itt_rd_conf    (itt_rd_conf[bank*2+:2]),
          .p2_override    (p2_override[e]),
          .p2_quiet       (p2_quiet[e]),
          .p2_new_end_off (p2_new_end_off[e*OFF_W+:OFF_W]),
          .p2_new_taken   (p2_new_taken[e]),
          .p2_new_kind    (p2_new_kind[e*KIND_W+:KIND_W]),
          .p2_new_target  (p2_new_target[e*PC_W+:PC_W]),
          .p2_new_exit_pc (p2_new_exit_pc[e*PC_W+:PC_W]),
          .p2_new_push_pc (p2_new_push_pc[e*PC_W+:PC_W]),
          .p2_dec_end_off (p2_dec_end_off[e*OFF_W+:OFF_W]),
          .p2_dec_hw_len  (p2_dec_hw_len[e*HW_LEN_W+:HW_LEN_W]),
          .p2_dec_next_off(p2_dec_next_off[e*OFF_W+:OFF_W]),
          .p2_dec_taken   (p2_dec_taken[e]),
          .p2_dec_kind    (p2_dec_kind[e*KIND_W+:KIND_W]),
          .p2_dec_target  (p2_dec_target[e*PC_W+:PC_W])
      );
    end
  endgenerate

  // Override the first entry that differs. An override of entry 0 discards
  // entry 1, so entry 1 counts only when entry 0 passes.
  wire ovr0 = p2_valid_reg[0] && p2_override[0];
  wire ovr1 = p2_valid_reg[1] && !p2_override[0] && p2_override[1];
  wire p2_ovr = (ovr0 || ovr1) && !rs_valid;

  wire sel = !ovr0;
  wire [1:0] pass_count = !p2_valid_reg[0] || p2_override[0] ? 2'd0 :
      p2_valid_reg[1] && !p2_override[1] ? 2'd2 : 2'd1;

  // Select the overridden entry's result
  wire [OFF_W-1:0] sel_end_off = p2_new_end_off[sel*OFF_W+:OFF_W];
  wire sel_taken = p2_new_taken[sel];
  wire [KIND_W-1:0] sel_kind = p2_new_kind[sel*KIND_W+:KIND_W];
  wire [PC_W-1:0] sel_target = p2_new_target[sel*PC_W+:PC_W];
  wire [PC_W-1:0] sel_exit_pc = p2_new_exit_pc[sel*PC_W+:PC_W];
  wire [PC_W-1:0] sel_push_pc = p2_new_push_pc[sel*PC_W+:PC_W];
  wire [RAS_W-1:0] sel_ras = p2_ras_reg[sel*RAS_W+:RAS_W];
  wire [HIST_W-1:0] sel_hist = p2_hist_reg[sel*HIST_W+:HIST_W];
  reg [META_W-1:0] sel_meta;

  always @* begin
    sel_meta = p2_meta_reg[sel*META_W+:META_W];
    sel_meta[`AF_META_QUIET] = p2_quiet[sel];
  end

  // Restore the return stack for a restart, or in P2 for an override, so
  // that P1 sees the restored top in the override cycle. The pair that P1
  // makes during P2 is discarded with its operations.
  wire [1:0] sel_op = !sel_taken ? `AF_RAS_NONE : sel_kind == `AF_KIND_CALL ? `AF_RAS_PUSH :
      sel_kind == `AF_KIND_RET ? `AF_RAS_POP : `AF_RAS_NONE;

  assign ras_fix_valid = rs_valid ? ckpt_live_reg : p2_ovr;
  assign ras_fix_ckpt = rs_valid ? ftq_rs_ras : sel_ras;
  assign ras_fix_op = rs_valid ? rs_op : sel_op;
  assign ras_fix_addr = rs_valid ? rs_push : sel_push_pc;

  // Pick P1's own advance last, because it arrives latest. A restart wins over
  // an override, and both over P1. The override loads P1's PC and history at
  // the end of P2, where the decision has time to spare, so no select at the
  // start of the P1 loop waits for it.
  wire p2_ovr_any = ovr0 || ovr1;
  wire p1_advance = p1_fire && !p2_ovr_any;
  wire [HIST_W-1:0] ovr_hist = sel_taken ? hist_shift(sel_hist, sel_exit_pc) : sel_hist;
  wire [PC_W-1:0] pc_held = rs_valid ? rs_target : p2_ovr_any ? sel_target : pc_reg;
  wire [HIST_W-1:0] hist_held = !rs_valid && p2_ovr_any ? ovr_hist : hist_reg;

  // Give a restart's checkpoint and P1's history one gate each at the end,
  // because both come late. P1 never advances in a restart cycle, so the
  // selects are exclusive.
  wire rs_hist_load = rs_valid && ckpt_live_reg;
  wire hist_hold = !p1_advance && !rs_hist_load;

  always @* begin
    pc_next   = p1_advance ? (pair ? target1 : target0) : pc_held;
    hist_next = ({HIST_W{p1_advance}} & (pair ? hist2 : hist1)) | ({HIST_W{rs_hist_load}} & rs_hist) |
        ({HIST_W{hist_hold}} & hist_held);
  end

  // Compute the rest of the next state
  always @* begin
    restart_next = restart_reg;
    ckpt_live_next = ckpt_live_reg;
    cam_next = cam_reg || l0_written;
    link_next = link_reg;
    link2_next = link2_reg;

    if (rs_valid) begin
      // Restart on the target. Before the first write after reset the FTQ holds
      // no checkpoint, so a flush then changes only the start address.
      restart_next = 1'b1;
      cam_next = 1'b1;
    end else if (p2_ovr) begin
      // Continue at the override's target with the entry's checkpoint after
      // its new exit. The pair written in this cycle is discarded.
      cam_next = 1'b1;
    end else if (p1_fire) begin
      // Advance past the written entries
      restart_next = 1'b0;
      ckpt_live_next = 1'b1;
      cam_next = !last_link_valid || l0_written;
      link_next = last_link;
      link2_next = last_next_link;
    end
  end

  // Update the registers
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_done_reg <= 1'b0;
      walk_row_reg <= {`AF_WALK_ROW_W{1'b0}};
      restart_reg <= 1'b1;
      ckpt_live_reg <= 1'b0;
      pc_reg <= reset_pc;
      hist_reg <= {HIST_W{1'b0}};
      cam_reg <= 1'b1;
      link_reg <= {IDX_W{1'b0}};
      link2_reg <= {IDX_W{1'b0}};
      p2_valid_reg <= 2'b00;
      verify_reg <= 2'd0;
      ovr_valid_reg <= 1'b0;
    end else begin
      walk_done_reg <= walk_done_reg || walk_row_reg == {`AF_WALK_ROW_W{1'b1}};
      walk_row_reg <= walk_row_reg + {{(`AF_WALK_ROW_W - 1) {1'b0}}, !walk_done_reg};
      restart_reg <= restart_next;
      ckpt_live_reg <= ckpt_live_next;
      pc_reg <= pc_next;
      hist_reg <= hist_next;
      cam_reg <= cam_next;
      link_reg <= link_next;
      link2_reg <= link2_next;
      p2_valid_reg <= p2_ovr ? 2'b00 : wr_valid;
      verify_reg <= rs_valid ? 2'd0 : pass_count;
      ovr_valid_reg <= p2_ovr;
    end
  end

  // Hold P1's entries for P2. In an override's cycle they land after the
  // overridden entry, not at the registered tail.
  always @(posedge clk) begin
    p2_idx_reg <= ovr_valid_reg ? ovr_idx_reg + 1'b1 : ftq_tail;
    p2_block_reg <= {start1[PC_W-1:BLOCK_LSB], pc_block};
    p2_start_off_reg <= {start1[BLOCK_LSB-1:1], start0[BLOCK_LSB-1:1]};
    p2_end_off_reg <= {end1, end0};
    p2_taken_reg <= {taken1, taken0};
    p2_kind_reg <= {kind1, kind0};
    p2_target_reg <= {target1, target0};
    p2_ras_top_reg <= {ras_top1, ras_top};
    p2_meta_reg <= {meta1, meta0};
    p2_hist_reg <= {hist1, hist0};
    p2_ras_reg <= {ras_ckpt1, ras_ckpt};
  end

  // Hold the P2 result for the override cycle
  always @(posedge clk) begin
    verify_quiet_reg <= p2_quiet;
    ovr_idx_reg <= p2_idx_reg + {{(PTR_W - 1) {1'b0}}, sel};
    ovr_end_off_reg <= sel_end_off;
    ovr_taken_reg <= sel_taken;
    ovr_kind_reg <= sel_kind;
    ovr_target_reg <= sel_target;
    ovr_meta_reg <= sel_meta;
    ovr_block_reg <= p2_block_reg[sel*BLOCK_W+:BLOCK_W];
    dec_end_off_reg <= p2_dec_end_off[sel*OFF_W+:OFF_W];
    dec_hw_len_reg <= p2_dec_hw_len[sel*HW_LEN_W+:HW_LEN_W];
    dec_next_off_reg <= p2_dec_next_off[sel*OFF_W+:OFF_W];
    dec_taken_reg <= p2_dec_taken[sel];
    dec_kind_reg <= p2_dec_kind[sel*KIND_W+:KIND_W];
    dec_target_reg <= p2_dec_target[sel*PC_W+:PC_W];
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
  assign bpu_wr_ras = {ras_ckpt1, ras_ckpt};

  // Pass and override, one cycle after P2
  assign bpu_verify = rs_valid ? 2'd0 : verify_reg;
  assign bpu_verify_quiet = verify_quiet_reg;
  assign bpu_ovr_valid = ovr_valid_reg;
  assign bpu_ovr_idx = ovr_idx_reg;
  assign bpu_ovr_end_off = ovr_end_off_reg;
  assign bpu_ovr_taken = ovr_taken_reg;
  assign bpu_ovr_kind = ovr_kind_reg;
  assign bpu_ovr_target = ovr_target_reg;
  assign bpu_ovr_meta = ovr_meta_reg;

  // Write the override's decision into the L0 through request 2
  assign l0_wr_req[2] = ovr_valid_reg;
  assign l0_wr_block[2*BLOCK_W+:BLOCK_W] = ovr_block_reg;
  assign l0_wr_end_off[2*OFF_W+:OFF_W] = dec_end_off_reg;
  assign l0_wr_hw_len[2*HW_LEN_W+:HW_LEN_W] = dec_hw_len_reg;
  assign l0_wr_next_off[2*OFF_W+:OFF_W] = dec_next_off_reg;
  assign l0_wr_kind[2*KIND_W+:KIND_W] = dec_kind_reg;
  assign l0_wr_taken[2] = dec_taken_reg;
  assign l0_wr_target[2*PC_W+:PC_W] = dec_target_reg;

  // Train the L0 and the main tables from the update records
  af_bpu_train u_train (
      .clk            (clk),
      .rst_n          (rst_n),
      .walk_done      (walk_done_reg),
      .p1_must_run    (restart_reg || ovr_valid_reg),
      .ftq_upd_valid  (ftq_upd_valid),
      .ftq_upd_skip   (ftq_upd_skip),
      .ftq_upd_rec    (ftq_upd_rec),
      .bpu_upd_take   (bpu_upd_take),
      .l0_upd_change  (l0_upd_change),
      .l0_upd_req     (l0_wr_req[1:0]),
      .l0_upd_block   (l0_wr_block[2*BLOCK_W-1:0]),
      .l0_upd_end_off (l0_wr_end_off[2*OFF_W-1:0]),
      .l0_upd_hw_len  (l0_wr_hw_len[2*HW_LEN_W-1:0]),
      .l0_upd_next_off(l0_wr_next_off[2*OFF_W-1:0]),
      .l0_upd_kind    (l0_wr_kind[2*KIND_W-1:0]),
      .l0_upd_taken   (l0_wr_taken[1:0]),
      .l0_upd_target  (l0_wr_target[2*PC_W-1:0]),
      .p1_reads       (p1_reads),
      .trn_force      (trn_force),
      .trn_rd_en      (trn_rd_en),
      .trn_rd_block   (trn_rd_block),
      .trn_rd_hist    (trn_rd_hist),
      .trn_valid      (trn_valid),
      .trn_bank       (trn_bank),
      .trn_off        (trn_off),
      .trn_len        (trn_len),
      .trn_kind       (trn_kind),
      .trn_taken      (trn_taken),
      .trn_target     (trn_target),
      .btb_wr_need    (btb_wr_need),
      .tage_wr_need   (tage_wr_need),
      .itt_wr_need    (itt_wr_need),
      .trn_wr         (trn_wr),
      .ras_cmt_op     (ras_cmt_op),
      .ras_cmt_addr   (ras_cmt_addr)
  );

  // Clear every table RAM after reset
  assign walk_valid = !walk_done_reg;
  assign bpu_walk   = !walk_done_reg;

  // Record a flush during the walk, and present one trap flush to its target,
  // or to reset_pc, in the first cycle after the walk. The restart bus is held
  // during the walk, so fetch control starts with P1.
  reg boot_pending_reg;
  reg [PC_W-1:0] boot_target_reg;
  reg [`AF_PRIV_W-1:0] boot_priv_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      boot_pending_reg <= 1'b1;
      boot_target_reg <= reset_pc;
      boot_priv_reg <= `AF_PRIV_M;
    end else begin
      if (walk_done_reg) boot_pending_reg <= 1'b0;
      if (!walk_done_reg && flush_valid) begin
        boot_target_reg <= flush_target;
        boot_priv_reg   <= flush_priv;
      end
    end
  end

  assign boot_rs_valid = walk_done_reg && boot_pending_reg;
  assign boot_rs_target = boot_target_reg;
  assign boot_rs_priv = boot_priv_reg;
  assign walk_row = walk_row_reg;

  // Table RAM writes, seen by the checkers and the reference-model monitor
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] btb_wr_en;
  wire [`AF_BTB_SET_W-1:0] btb_wr_set;
  wire [`AF_BTB_ROW_W-1:0] btb_wr_data;
  wire [1:0] bim_wr_en;
  wire [`AF_BIM_ROW_W-1:0] bim_wr_row;
  wire [32-1:0] bim_wr_data;
  wire [2*TABLES-1:0] tag_wr_en;
  wire [TABLES*`AF_TAGE_IDX_W-1:0] tag_wr_row;
  wire [TABLES*32-1:0] tag_wr_data;
  wire [2*TABLES-1:0] useful_wr_en;
  wire [TABLES*`AF_TAGE_IDX_W-1:0] useful_wr_row;
  wire [TABLES*2-1:0] useful_wr_data;
  wire useful_clear;
  wire [1:0] itt_wr_en;
  wire [`AF_ITT_IDX_W-1:0] itt_wr_row;
  wire [`AF_ITT_ROW_BITS-1:0] itt_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  af_btb u_btb (
      .clk                (clk),
      .rst_n              (rst_n),
      .tbl_rd_en          (tbl_rd_en),
      .tbl_rd_block       (tbl_rd_block),
      .walk_valid         (walk_valid),
      .walk_row           (walk_row),
      .btb_rd_hit         (btb_rd_hit),
      .btb_rd_off         (btb_rd_off),
      .btb_rd_kind        (btb_rd_kind),
      .btb_rd_len         (btb_rd_len),
      .btb_rd_target      (btb_rd_target),
      .trn_valid          (trn_valid),
      .trn_bank           (trn_bank),
      .trn_off            (trn_off),
      .trn_len            (trn_len),
      .trn_kind           (trn_kind),
      .trn_taken          (trn_taken),
      .trn_target         (trn_target),
      .btb_wr_need        (btb_wr_need),
      .btb_trn_hit        (btb_trn_hit),
      .btb_trn_same_target(btb_trn_same_target),
      .trn_wr             (trn_wr),
      .btb_wr_en          (btb_wr_en),
      .btb_wr_set         (btb_wr_set),
      .btb_wr_data        (btb_wr_data)
  );

  af_tage u_tage (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_rd_en     (tbl_rd_en),
      .tbl_rd_block  (tbl_rd_block),
      .tbl_rd_hist   (tbl_rd_hist),
      .walk_valid    (walk_valid),
      .walk_row      (walk_row),
      .tage_rd_taken (tage_rd_taken),
      .tage_rd_quiet (tage_rd_quiet),
      .trn_valid     (trn_valid),
      .trn_bank      (trn_bank),
      .trn_off       (trn_off),
      .trn_kind      (trn_kind),
      .trn_taken     (trn_taken),
      .btb_trn_hit   (btb_trn_hit),
      .tage_wr_need  (tage_wr_need),
      .trn_wr        (trn_wr),
      .bim_wr_en     (bim_wr_en),
      .bim_wr_row    (bim_wr_row),
      .bim_wr_data   (bim_wr_data),
      .tag_wr_en     (tag_wr_en),
      .tag_wr_row    (tag_wr_row),
      .tag_wr_data   (tag_wr_data),
      .useful_wr_en  (useful_wr_en),
      .useful_wr_row (useful_wr_row),
      .useful_wr_data(useful_wr_data),
      .useful_clear  (useful_clear)
  );

  af_itt u_itt (
      .clk                (clk),
      .rst_n              (rst_n),
      .tbl_rd_en          (tbl_rd_en),
      .tbl_rd_block       (tbl_rd_block),
      .tbl_rd_hist        (tbl_rd_hist),
      .walk_valid         (walk_valid),
      .walk_row           (walk_row),
      .itt_rd_hit         (itt_rd_hit),
      .itt_rd_target      (itt_rd_target),
      .itt_rd_conf        (itt_rd_conf),
      .trn_valid          (trn_valid),
      .trn_bank           (trn_bank),
      .trn_kind           (trn_kind),
      .trn_taken          (trn_taken),
      .trn_target         (trn_target),
      .btb_trn_hit        (btb_trn_hit),
      .btb_trn_same_target(btb_trn_same_target),
      .itt_wr_need        (itt_wr_need),
      .trn_wr             (trn_wr),
      .itt_wr_en          (itt_wr_en),
      .itt_wr_row         (itt_wr_row),
      .itt_wr_data        (itt_wr_data)
  );

  af_ras u_ras (
      .clk            (clk),
      .rst_n          (rst_n),
      .ras_top        (ras_top),
      .ras_second     (ras_second),
      .ras_ckpt       (ras_ckpt),
      .ras_pair_top   (ras_pair_top),
      .ras_pair_second(ras_pair_second),
      .ras_ckpt1      (ras_ckpt1),
      .ras_p1_valid   (ras_p1_valid),
      .ras_p1_op      (ras_p1_op),
      .ras_p1_addr    (ras_p1_addr),
      .ras_fix_valid  (ras_fix_valid),
      .ras_fix_ckpt   (ras_fix_ckpt),
      .ras_fix_op     (ras_fix_op),
      .ras_fix_addr   (ras_fix_addr),
      .ras_cmt_op     (ras_cmt_op),
      .ras_cmt_addr   (ras_cmt_addr)
  );


endmodule
