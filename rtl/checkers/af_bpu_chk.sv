// Prediction pipeline checker

`include "af_defines.vh"

module af_bpu_chk #(
    parameter int DUAL_TAKEN_EN = 1
) (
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
    input logic [   `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input logic [       `AF_OFF_W-1:0] bpu_ovr_end_off,
    input logic                        bpu_ovr_taken,
    input logic [      `AF_KIND_W-1:0] bpu_ovr_kind,
    input logic [        `AF_PC_W-1:0] bpu_ovr_target,
    input logic [   `AF_FTQ_PTR_W-1:0] ftq_tail,
    input logic [        `AF_PC_W-1:0] ras_top,
    input logic [        `AF_PC_W-1:0] ras_second,
    input logic                        walk_valid,
    input logic [                 1:0] tbl_rd_en,
    input logic [   2*`AF_BLOCK_W-1:0] tbl_rd_block,
    input logic [    2*`AF_HIST_W-1:0] tbl_rd_hist,
    input logic                        trn_force,
    input logic                        trn_wr,
    input logic                        trn_bank,
    input logic [                 1:0] ftq_upd_valid,
    input logic [     2*`AF_UPD_W-1:0] ftq_upd_rec,
    input logic [                 1:0] bpu_upd_take,
    input logic                        ctrl_dual_dis,
    input logic                        l0_rd1_valid,
    input logic                        l0_rd1_cam,
    input logic [    `AF_L0_IDX_W-1:0] l0_rd1_idx,
    input logic [     `AF_BLOCK_W-1:0] l0_rd1_block,
    input logic [       `AF_OFF_W-1:0] l0_rd1_off,
    input logic                        l0_hit1,
    input logic [    `AF_L0_IDX_W-1:0] l0_hit1_idx,
    input logic [       `AF_OFF_W-1:0] l0_e1_end_off,
    input logic [                 2:0] l0_e1_hw_len,
    input logic [       `AF_OFF_W-1:0] l0_e1_next_off,
    input logic [      `AF_KIND_W-1:0] l0_e1_kind,
    input logic                        l0_e1_taken,
    input logic [        `AF_PC_W-1:0] l0_e1_target,
    input logic                        l0_e1_link_valid,
    input logic [    `AF_L0_IDX_W-1:0] l0_e1_link,
    input logic                        l0_rd2_en,
    input logic                        l0_hit2,
    input logic [    `AF_L0_IDX_W-1:0] l0_hit2_idx,
    input logic [       `AF_OFF_W-1:0] l0_e2_end_off,
    input logic [                 2:0] l0_e2_hw_len,
    input logic [       `AF_OFF_W-1:0] l0_e2_next_off,
    input logic [      `AF_KIND_W-1:0] l0_e2_kind,
    input logic                        l0_e2_taken,
    input logic [        `AF_PC_W-1:0] l0_e2_target,
    input logic                        l0_e2_link_valid,
    input logic [    `AF_L0_IDX_W-1:0] l0_e2_link,
    input logic [                 2:0] l0_wr_req,
    input logic [   3*`AF_BLOCK_W-1:0] l0_wr_block,
    input logic [     3*`AF_OFF_W-1:0] l0_wr_end_off,
    input logic [             3*3-1:0] l0_wr_hw_len,
    input logic [     3*`AF_OFF_W-1:0] l0_wr_next_off,
    input logic [    3*`AF_KIND_W-1:0] l0_wr_kind,
    input logic [                 2:0] l0_wr_taken,
    input logic [      3*`AF_PC_W-1:0] l0_wr_target,
    input logic [                 1:0] l0_upd_change,
    input logic [                 1:0] l0_wr_valid,
    input logic [  `AF_L0_ENTRIES-1:0] l0_valid,
    input logic [     `AF_BLOCK_W-1:0] l0_block        [`AF_L0_ENTRIES],
    input logic [       `AF_OFF_W-1:0] l0_end_off      [`AF_L0_ENTRIES]
);

  localparam int PC_W = `AF_PC_W;
  localparam int HIST_W = `AF_HIST_W;
  localparam int RAS_W = `AF_RAS_CKPT_W;
  localparam int OFF_W = `AF_OFF_W;
  localparam int KIND_W = `AF_KIND_W;
  localparam int META_W = `AF_META_W;
  localparam int UPD_W = `AF_UPD_W;
  localparam int BLOCK_W = `AF_BLOCK_W;
  localparam int BLOCK_LSB = PC_W - BLOCK_W;
  localparam int HW_LEN_W = 3;
  localparam int IDX_W = `AF_L0_IDX_W;
  localparam int ENTRIES = `AF_L0_ENTRIES;

  // Path hash, written out from the history rule
  function automatic logic [1:0] exit_hash(input logic [PC_W-1:0] pc);
    logic [1:0] h = 2'b00;
    for (int k = 0; k <= 18; k++) h ^= {pc[2*k+2], pc[2*k+1]};
    return h;
  endfunction

  function automatic logic [HIST_W-1:0] taken_exit(input logic [HIST_W-1:0] hist,
                                                   input logic [PC_W-1:0] pc);
    return (hist << 2) | HIST_W'(exit_hash(pc));
  endfunction

  // Entry fields
  logic [PC_W-1:0] start_pc[2];
  logic [OFF_W-1:0] end_off[2];
  logic [KIND_W-1:0] kind[2];
  logic [PC_W-1:0] target[2];
  logic [HIST_W-1:0] hist[2];
  logic [`AF_META_W-1:0] meta[2];
  logic [HW_LEN_W-1:0] hw_len[2];
  logic [PC_W-1:0] exit_pc[2];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      start_pc[e] = bpu_wr_start_pc[e*PC_W+:PC_W];
      end_off[e] = bpu_wr_end_off[e*OFF_W+:OFF_W];
      kind[e] = bpu_wr_kind[e*KIND_W+:KIND_W];
      target[e] = bpu_wr_target[e*PC_W+:PC_W];
      hist[e] = bpu_wr_hist[e*HIST_W+:HIST_W];
      meta[e] = bpu_wr_meta[e*`AF_META_W+:`AF_META_W];
      // The exit instruction starts hw_len - 1 halfwords below end_off
      hw_len[e] = e == 0 ? l0_e1_hw_len : l0_e2_hw_len;
      exit_pc[e] = {start_pc[e][PC_W-1:BLOCK_LSB], end_off[e] + 1'b1 - OFF_W'(hw_len[e]), 1'b0};
    end
  end

  wire [1:0] wr_count = 2'(bpu_wr_valid[0]) + 2'(bpu_wr_valid[1]);
  wire [HIST_W-1:0] hist_after0 = bpu_wr_taken[0] ? taken_exit(hist[0], exit_pc[0]) : hist[0];
  wire [HIST_W-1:0] hist_after1 = bpu_wr_taken[1] ? taken_exit(hist[1], exit_pc[1]) : hist[1];

  // Checkpoints and blocks of the written entries, by FTQ pointer
  logic [HIST_W-1:0] slot_hist[64];
  logic [BLOCK_W-1:0] slot_block[64];
  wire [5:0] wr_base = bpu_ovr_valid ? bpu_ovr_idx + 1'b1 : ftq_tail;

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (rst_n && !rs_valid && bpu_wr_valid[e]) begin
        slot_hist[6'(wr_base+e)]  <= hist[e];
        slot_block[6'(wr_base+e)] <= start_pc[e][PC_W-1:BLOCK_LSB];
      end
    end
  end

  // History after an override: the entry's checkpoint, shifted by its new
  // exit when taken. The exit's in-block length is the one sent to the L0.
  wire [HW_LEN_W-1:0] ovr_len = l0_wr_hw_len[2*HW_LEN_W+:HW_LEN_W];
  wire [PC_W-1:0] ovr_exit_pc = {
    slot_block[bpu_ovr_idx], bpu_ovr_end_off + 1'b1 - OFF_W'(ovr_len), 1'b0
  };
  wire [HIST_W-1:0] ovr_hist = bpu_ovr_taken ? taken_exit(slot_hist[bpu_ovr_idx], ovr_exit_pc) :
      slot_hist[bpu_ovr_idx];

  // Expected state of the next write
  logic first_due;
  logic ckpt_live;
  logic [PC_W-1:0] exp_start;
  logic [HIST_W-1:0] exp_hist;
  logic [5:0] unverified;

  wire [PC_W-1:0] now_start = bpu_ovr_valid ? bpu_ovr_target : exp_start;
  wire [HIST_W-1:0] now_hist = bpu_ovr_valid ? ovr_hist : exp_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_due <= 1'b1;
      ckpt_live <= 1'b0;
      exp_start <= reset_pc;
      exp_hist <= '0;
      unverified <= '0;
    end else if (rs_valid) begin
      first_due  <= 1'b1;
      exp_start  <= rs_target;
      unverified <= '0;
      if (ckpt_live) begin
        exp_hist <= (!rs_flush && rs_taken) ? taken_exit(
            ftq_rs_hist, {ftq_rs_block, rs_pc_off, 1'b0}
        ) : ftq_rs_hist;
      end
    end else begin
      unverified <= unverified + 6'(wr_count) - 6'(bpu_verify);
      exp_start  <= now_start;
      exp_hist   <= now_hist;
      if (bpu_ovr_valid) unverified <= 6'(wr_count);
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

  // Writes only when the FTQ has room, never in a restart cycle or the walk
  a_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] |-> !rs_valid && !walk_valid && !trn_force &&
      (first_due ? ftq_restart_ok : ftq_alloc_ok))
  else $error("af_bpu_chk: FTQ write without room");

  a_wr_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && bpu_wr_valid[1] |-> bpu_wr_valid[0])
  else $error("af_bpu_chk: entry 1 written without entry 0");

  // Entries follow each other, the restart target and the override target
  a_wr_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] |-> start_pc[0] == now_start)
  else $error("af_bpu_chk: entry does not start where the previous prediction, restart or override says");

  a_pair_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[1] |-> start_pc[1] == target[0])
  else $error("af_bpu_chk: second entry does not start at the first entry target");

  // History checkpoints
  a_wr_hist0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] |-> hist[0] == now_hist)
  else $error("af_bpu_chk: entry 0 checkpoint differs from the restored or shifted history");

  a_wr_hist1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[1] |-> hist[1] == hist_after0)
  else $error("af_bpu_chk: entry 1 checkpoint differs from the history after entry 0");

  // Pair formation
  function automatic logic [META_W-1:0] l0_meta(input logic hit, input logic [IDX_W-1:0] idx);
    logic [META_W-1:0] m = '0;
    m[`AF_META_L0_HIT] = hit;
    m[`AF_META_L0_IDX] = hit ? idx : '0;
    return m;
  endfunction

  wire [BLOCK_W-1:0] pc_block = start_pc[0][PC_W-1:BLOCK_LSB];
  wire [BLOCK_W-1:0] second_block = l0_e1_target[PC_W-1:BLOCK_LSB];
  wire ret0 = l0_hit1 && l0_e1_taken && l0_e1_kind == `AF_KIND_RET;
  wire call0 = l0_hit1 && l0_e1_taken && l0_e1_kind == `AF_KIND_CALL;
  wire ret1 = l0_e2_taken && l0_e2_kind == `AF_KIND_RET;
  wire pair_due = l0_hit2 && (!ret0 || l0_e1_target == ras_top) &&
      (second_block[0] != pc_block[0] || second_block == pc_block);
  // A call pushes halfword next_off of its block, or of the next block when
  // the exit reaches the block end
  wire [BLOCK_W-1:0] call0_block = end_off[0] == '1 ? pc_block + 1'b1 : pc_block;
  wire [PC_W-1:0] call0_push = {call0_block, l0_e1_next_off, 1'b0};
  wire [PC_W-1:0] top1 = call0 ? call0_push : ret0 ? ras_second : ras_top;

  logic [META_W-1:0] meta1_due;
  always_comb begin
    meta1_due = l0_meta(1'b1, l0_hit2_idx);
    meta1_due[`AF_META_HIST_ADJ] = bpu_wr_taken[0];
    meta1_due[`AF_META_HIST_TOP] = bpu_wr_taken[0] ? hist[0][HIST_W-1:HIST_W-2] : 2'b00;
  end

  a_miss_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] && !l0_hit1 |->
      !bpu_wr_valid[1] && end_off[0] == '1 && !bpu_wr_taken[0] && kind[0] == `AF_KIND_NONE &&
      target[0] == {pc_block + 1'b1, 5'b00000} && meta[0] == '0)
  else $error("af_bpu_chk: port-1 miss did not write one fall-through entry");

  a_hit_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] && l0_hit1 |->
      end_off[0] == l0_e1_end_off && bpu_wr_taken[0] == l0_e1_taken && kind[0] == l0_e1_kind &&
      target[0] == (ret0 ? ras_top : l0_e1_target) && meta[0] == l0_meta(
      1'b1, l0_hit1_idx
  ))
  else $error("af_bpu_chk: entry 0 differs from the port-1 entry");

  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] |-> bpu_wr_valid[1] == pair_due)
  else $error("af_bpu_chk: second entry written against the pair rule");

  a_pair_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[1] |->
      end_off[1] == l0_e2_end_off && bpu_wr_taken[1] == l0_e2_taken && kind[1] == l0_e2_kind &&
      target[1] == (ret1 ? top1 : l0_e2_target) && meta[1] == meta1_due)
  else $error("af_bpu_chk: entry 1 differs from the port-2 entry");

  a_port2_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> l0_rd2_en == (DUAL_TAKEN_EN != 0 && !ctrl_dual_dis))
  else $error("af_bpu_chk: port 2 enable differs from the build and CTRL bit 1");

  // Port 1 looks up the P1 PC, and compares all blocks after a restart
  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_wr_valid[0] |->
      l0_rd1_valid && l0_rd1_block == pc_block && l0_rd1_off == start_pc[0][BLOCK_LSB-1:1])
  else $error("af_bpu_chk: write without a lookup of its start PC");

  // Both blocks are looked up in the main tables with the pair's history
  for (genvar e = 0; e < 2; e++) begin : g_table_read
    wire bank = start_pc[e][BLOCK_LSB];
    a_table_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && bpu_wr_valid[e] |-> tbl_rd_en[bank] &&
        tbl_rd_block[bank*BLOCK_W+:BLOCK_W] == start_pc[e][PC_W-1:BLOCK_LSB] &&
        tbl_rd_hist[bank*HIST_W+:HIST_W] == hist[0])
    else $error("af_bpu_chk: entry %0d written without its main-table lookup", e);
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_bank_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && tbl_rd_en[b] |-> tbl_rd_block[b*BLOCK_W] == b[0] && !walk_valid)
    else $error("af_bpu_chk: bank %0d read a block of the other parity or during the walk", b);
  end

  a_bank_one_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && trn_wr |-> !tbl_rd_en[trn_bank] && !walk_valid)
  else $error("af_bpu_chk: training write meets a read of its bank");

  // The clear walk takes the first 256 cycles after reset
  logic [8:0] walk_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) walk_cycles <= '0;
    else if (walk_cycles != 9'd256) walk_cycles <= walk_cycles + 1'b1;
  end

  a_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> walk_valid == (walk_cycles != 9'd256))
  else $error("af_bpu_chk: clear walk does not take exactly 256 cycles");

  // Port 1 follows the link of the last entry written when that entry came
  // from a hit with a link and the L0 has not been written since, and
  // compares all blocks otherwise and in an override's cycle
  logic follow_ok;
  logic [IDX_W-1:0] follow_idx;

  always_ff @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      follow_ok <= 1'b0;
    end else if (bpu_wr_valid[0]) begin
      follow_ok <= (bpu_wr_valid[1] ? l0_e2_link_valid && (!ret1 || l0_e2_target == top1) :
                    l0_hit1 && l0_e1_link_valid && (!ret0 || l0_e1_target == ras_top)) &&
          l0_wr_valid == 2'b00;
      follow_idx <= bpu_wr_valid[1] ? l0_e2_link : l0_e1_link;
    end else if (l0_wr_valid != 2'b00 || bpu_ovr_valid) begin
      follow_ok <= 1'b0;
    end
  end

  a_lookup_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_rd1_valid |-> l0_rd1_cam == (!follow_ok || bpu_ovr_valid) &&
      (l0_rd1_cam || l0_rd1_idx == follow_idx))
  else $error("af_bpu_chk: port 1 mode differs from the link rule");

  // A lookup at one entry gives what the compare of all blocks would give
  logic cam_hit;
  logic [IDX_W-1:0] cam_idx;
  always_comb begin
    cam_hit = 1'b0;
    cam_idx = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (l0_valid[e] && l0_block[e] == l0_rd1_block && l0_rd1_off <= l0_end_off[e]) begin
        cam_hit = 1'b1;
        cam_idx = IDX_W'(e);
      end
    end
  end

  a_link_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_rd1_valid && !l0_rd1_cam |->
      l0_hit1 == cam_hit && (!cam_hit || l0_hit1_idx == cam_idx))
  else $error("af_bpu_chk: lookup at entry %0d differs from the compare of all blocks", l0_rd1_idx);

  // Training requests, from the update records
  logic [1:0] skip;
  for (genvar r = 0; r < 2; r++) begin : g_train
    wire [UPD_W-1:0] rec = ftq_upd_rec[r*UPD_W+:UPD_W];
    wire [PC_W-1:0] rec_start = rec[`AF_UPD_START_PC];
    wire rec_taken = rec[`AF_UPD_TAKEN];
    wire [4:0] rec_end = 5'(rec[`AF_UPD_OFF]) + 5'(rec[`AF_UPD_HWLEN]);
    wire [BLOCK_W-1:0] rec_block = rec_start[PC_W-1:BLOCK_LSB];
    wire [OFF_W-1:0] rec_end_off = rec_taken && rec_end < 5'd16 ? 4'(rec_end - 1'b1) : 4'd15;
    wire [META_W-1:0] rec_meta = rec[`AF_UPD_META];

    // Skip a quiet record whose resolved exit equals the predicted one
    assign skip[r] = rec_meta[`AF_META_QUIET] && rec_taken == rec[`AF_UPD_PRED_TAKEN] &&
        (!rec_taken || (rec[`AF_UPD_KIND] == rec[`AF_UPD_PRED_KIND] &&
         rec[`AF_UPD_TARGET] == rec[`AF_UPD_PRED_TARGET] && rec_end_off == rec[`AF_UPD_END_OFF]));

    // A record requests its L0 write only when it can be taken
    wire want = ftq_upd_valid[r] && (rec_taken || rec_end >= 5'd16);
    a_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> (!l0_wr_req[r] || (want && bpu_upd_take != 2'd0 &&
                                     (r == 0 || (skip[0] && skip[1])))) &&
        (!(want && bpu_upd_take > 2'(r)) || l0_wr_req[r]))
    else $error("af_bpu_chk: record %0d made the wrong write request", r);

    a_request_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && l0_wr_req[r] |->
        l0_wr_block[r*BLOCK_W+:BLOCK_W] == rec_block && l0_wr_taken[r] == rec_taken &&
        l0_wr_end_off[r*OFF_W+:OFF_W] == rec_end_off &&
        l0_wr_hw_len[r*HW_LEN_W+:HW_LEN_W] ==
        (rec_taken ? 3'(rec_end_off - rec[`AF_UPD_OFF] + 1'b1) : rec[`AF_UPD_HWLEN]) &&
        l0_wr_next_off[r*OFF_W+:OFF_W] == (rec_taken ? 4'(rec_end) : 4'd0) &&
        l0_wr_kind[r*KIND_W+:KIND_W] == (rec_taken ? rec[`AF_UPD_KIND] : `AF_KIND_NONE) &&
        l0_wr_target[r*PC_W+:PC_W] == (rec_taken ? rec[`AF_UPD_TARGET] : {rec_block + 1'b1, 5'b00000}))
    else $error("af_bpu_chk: record %0d request fields differ from the training rule", r);
  end

  // P2's request carries the overridden entry's block and, when the entry
  // takes the decision, the entry's new fields
  a_p2_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> l0_wr_req[2] == bpu_ovr_valid &&
      (!bpu_ovr_valid || l0_wr_block[2*BLOCK_W+:BLOCK_W] == slot_block[bpu_ovr_idx]) &&
      (!bpu_ovr_valid || l0_wr_end_off[2*OFF_W+:OFF_W] != bpu_ovr_end_off ||
       (l0_wr_taken[2] == bpu_ovr_taken && l0_wr_kind[2*KIND_W+:KIND_W] == bpu_ovr_kind &&
        l0_wr_target[2*PC_W+:PC_W] == bpu_ovr_target)))
  else $error("af_bpu_chk: P2 write request differs from the override");

  // P2's next_off follows end_off inside the block, and past the block end
  // it leaves the exit at most four halfwords long
  wire [OFF_W-1:0] p2_req_end_off = l0_wr_end_off[2*OFF_W+:OFF_W];
  wire [OFF_W-1:0] p2_req_next_off = l0_wr_next_off[2*OFF_W+:OFF_W];
  wire [HW_LEN_W-1:0] p2_req_hw_len = l0_wr_hw_len[2*HW_LEN_W+:HW_LEN_W];

  a_p2_next_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_wr_req[2] |->
      (!l0_wr_taken[2] ? p2_req_next_off == '0 :
       p2_req_end_off != '1 ? p2_req_next_off == p2_req_end_off + 1'b1 :
       5'(p2_req_next_off) + 5'(p2_req_hw_len) <= 5'd4))
  else $error("af_bpu_chk: P2 write request's next_off does not follow its exit");

  // P2 verifies only written entries
  a_verify_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> bpu_verify <= 2'd2 && 6'(bpu_verify) <= unverified)
  else $error("af_bpu_chk: more entries verified than written");

  a_verify_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !rs_valid ##1 rst_n && !rs_valid && !bpu_ovr_valid ##1 rst_n |->
      bpu_verify <= $past(
      wr_count, 2
  ))
  else $error("af_bpu_chk: P2 verified more entries than P1 wrote two cycles earlier");

  // An override names an entry that P1 wrote two cycles earlier, with no
  // restart and no other override since
  a_ovr_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bpu_ovr_valid |-> $past(
      bpu_wr_valid[0], 2
  ) && !$past(
      rs_valid, 2
  ) && !$past(
      rs_valid
  ) && !$past(
      bpu_ovr_valid
  ) && (bpu_ovr_idx == $past(
      wr_base, 2
  ) || ($past(
      bpu_wr_valid[1], 2
  ) && bpu_ovr_idx == $past(
      wr_base, 2
  ) + 1'b1)))
  else $error("af_bpu_chk: override of an entry that P2 did not decide in the cycle before");

  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rs_valid |-> bpu_verify == 2'd0)
  else $error("af_bpu_chk: verify in a restart cycle");

  // Record 0 is taken unless it needs the busy trainer, and record 1 with it
  // only when both are skipped and record 0 changes nothing in the L0
  a_upd_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !walk_valid |->
      (bpu_upd_take != 2'd0 || !ftq_upd_valid[0] || !skip[0]) &&
      (bpu_upd_take != 2'd2 || (skip[0] && skip[1] && !l0_upd_change[0])) &&
      (bpu_upd_take != 2'd1 || !ftq_upd_valid[1] || !skip[0] || !skip[1] || l0_upd_change[0]) &&
      bpu_upd_take <= 2'(ftq_upd_valid[0]) + 2'(ftq_upd_valid[1]))
  else $error("af_bpu_chk: update records taken against the take rule");

endmodule

bind af_bpu af_bpu_chk #(
    .DUAL_TAKEN_EN(DUAL_TAKEN_EN)
) u_bpu_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reset_pc        (reset_pc),
    .rs_valid        (rs_valid),
    .rs_flush        (rs_flush),
    .rs_pc_off       (rs_pc_off),
    .rs_taken        (rs_taken),
    .rs_target       (rs_target),
    .ftq_alloc_ok    (ftq_alloc_ok),
    .ftq_restart_ok  (ftq_restart_ok),
    .ftq_rs_block    (ftq_rs_start_pc[`AF_PC_W-1:5]),
    .ftq_rs_hist     (ftq_rs_hist),
    .ftq_rs_ras      (ftq_rs_ras),
    .bpu_wr_valid    (bpu_wr_valid),
    .bpu_wr_start_pc (bpu_wr_start_pc),
    .bpu_wr_end_off  (bpu_wr_end_off),
    .bpu_wr_taken    (bpu_wr_taken),
    .bpu_wr_kind     (bpu_wr_kind),
    .bpu_wr_target   (bpu_wr_target),
    .bpu_wr_meta     (bpu_wr_meta),
    .bpu_wr_hist     (bpu_wr_hist),
    .bpu_wr_ras      (bpu_wr_ras),
    .bpu_verify      (bpu_verify),
    .bpu_ovr_valid   (bpu_ovr_valid),
    .bpu_ovr_idx     (bpu_ovr_idx),
    .bpu_ovr_end_off (bpu_ovr_end_off),
    .bpu_ovr_taken   (bpu_ovr_taken),
    .bpu_ovr_kind    (bpu_ovr_kind),
    .bpu_ovr_target  (bpu_ovr_target),
    .ftq_tail        (ftq_tail),
    .ras_top         (ras_top),
    .ras_second      (ras_second),
    .walk_valid      (walk_valid),
    .tbl_rd_en       (tbl_rd_en),
    .tbl_rd_block    (tbl_rd_block),
    .tbl_rd_hist     (tbl_rd_hist),
    .trn_force       (trn_force),
    .trn_wr          (trn_wr),
    .trn_bank        (trn_bank),
    .ftq_upd_valid   (ftq_upd_valid),
    .ftq_upd_rec     (ftq_upd_rec),
    .bpu_upd_take    (bpu_upd_take),
    .ctrl_dual_dis   (ctrl_dual_dis),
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
    .l0_valid        (u_l0.valid_reg),
    .l0_block        (u_l0.block_reg),
    .l0_end_off      (u_l0.end_off_reg)
);
