// Decode

`include "af_defines.vh"

module af_decode (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 rs_valid,
    input  wire                                 bpu_ovr_valid,
    input  wire [            `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input  wire                                 pd_dec_valid,
    output wire                                 dec_pd_ready,
    input  wire [            `AF_DEC_LANES-1:0] pd_dec_inst_valid,
    input  wire [         `AF_DEC_LANES*32-1:0] pd_dec_inst,
    input  wire [  `AF_DEC_LANES*`AF_OFF_W-1:0] pd_dec_pc_off,
    input  wire [            `AF_DEC_LANES-1:0] pd_dec_cross,
    input  wire [`AF_DEC_LANES*`AF_FAULT_W-1:0] pd_dec_fault,
    input  wire [            `AF_DEC_LANES-1:0] pd_dec_fault_hi,
    input  wire [            `AF_FTQ_PTR_W-1:0] pd_dec_ftq_idx,
    input  wire [                 `AF_PC_W-1:0] pd_dec_pc,
    input  wire                                 pd_dec_done,
    input  wire                                 pd_dec_entry_done,
    input  wire [             `AF_IC_WAY_W-1:0] pd_dec_way,
    input  wire                                 pd_dec_first,
    input  wire                                 pd_dec_evicted,
    output wire                                 dec_uq_valid,
    input  wire                                 uq_dec_ready,
    output wire [            `AF_DEC_LANES-1:0] dec_uq_uop_valid,
    output wire [  `AF_DEC_LANES*`AF_UOP_W-1:0] dec_uq_uop,
    output wire [            `AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    output wire [                 `AF_PC_W-1:0] dec_uq_pc,
    output wire                                 dec_uq_done,
    output wire                                 dec_uq_entry_done,
    output wire [             `AF_IC_WAY_W-1:0] dec_uq_way,
    output wire                                 dec_uq_first,
    output wire                                 dec_uq_evicted,
    input  wire                                 ic_inv_valid,
    input  wire [             `AF_IC_SET_W-1:0] ic_inv_set,
    input  wire [             `AF_IC_WAY_W-1:0] ic_inv_way
);

  localparam LANES = `AF_DEC_LANES;
  localparam UOP_W = `AF_UOP_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam OFF = `AF_OFF_W;
  localparam FAULT_W = `AF_FAULT_W;
  localparam POS_W = 5;

  // Entries younger than the override are dropped
  function younger;
    input [PTR_W-1:0] idx;
    input [PTR_W-1:0] ovr_idx;
    reg [PTR_W-1:0] distance;
    begin
      distance = idx - ovr_idx;
      younger  = (distance != {PTR_W{1'b0}}) && (distance <= (1 << (PTR_W - 1)));
    end
  endfunction

  // Lane decode
  wire [LANES*32-1:0] inst_expanded;
  wire [LANES*UOP_W-1:0] uop_first;
  wire [LANES*UOP_W-1:0] uop_second;
  wire [LANES-1:0] uop_two;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      af_decode_lane u_lane (
          .inst_raw     (pd_dec_inst[lane*32+:32]),
          .pc_off       (pd_dec_pc_off[lane*OFF+:OFF]),
          .fault        (pd_dec_fault[lane*FAULT_W+:FAULT_W]),
          .fault_hi     (pd_dec_fault_hi[lane]),
          .inst_expanded(inst_expanded[lane*32+:32]),
          .uop_first    (uop_first[lane*UOP_W+:UOP_W]),
          .uop_second   (uop_second[lane*UOP_W+:UOP_W]),
          .uop_two      (uop_two[lane])
      );
    end
  endgenerate

  // Find fused pairs in adjacent lanes
  wire [LANES-1:0] lane_plain;
  wire [LANES-1:0] fuse_head;
  wire [LANES-1:0] fuse_jalr;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_plain
      assign lane_plain[lane] = pd_dec_inst_valid[lane] && !pd_dec_cross[lane] &&
          (pd_dec_fault[lane*FAULT_W+:FAULT_W] == `AF_FAULT_NONE);
    end

    for (lane = 0; lane < LANES - 1; lane = lane + 1) begin : g_fuse
      wire pair_fuse;
      wire pair_jalr;

      af_fuse u_fuse (
          .head     (pd_dec_inst[lane*32+:16]),
          .tail     (pd_dec_inst[(lane+1)*32+:20]),
          .fuse     (pair_fuse),
          .fuse_jalr(pair_jalr)
      );

      assign fuse_head[lane] = lane_plain[lane] && lane_plain[lane+1] && pair_fuse;
      assign fuse_jalr[lane] = pair_jalr;
    end
  endgenerate

  assign fuse_head[LANES-1] = 1'b0;
  assign fuse_jalr[LANES-1] = 1'b0;

  // Build the micro-ops of each lane
  wire [LANES*3-1:0] lane_hw_len;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_len
      assign lane_hw_len[lane*3+:3] = (pd_dec_inst[lane*32+:2] == 2'b11) ? 3'd2 : 3'd1;
    end
  endgenerate

  reg [LANES*UOP_W-1:0] slot_first;
  reg [LANES*2-1:0] slot_count;
  reg [UOP_W-1:0] fused;
  reg [31:7] head_word;
  reg [31:0] tail_word;
  integer i;

  always @* begin
    slot_first = uop_first;
    slot_count = {2 * LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (pd_dec_inst_valid[i]) slot_count[i*2+:2] = uop_two[i] ? 2'd2 : 2'd1;
    end
    for (i = 1; i < LANES; i = i + 1) begin
      if (fuse_head[i-1]) slot_count[i*2+:2] = 2'd0;
    end

    for (i = 0; i < LANES - 1; i = i + 1) begin
      head_word = inst_expanded[i*32+7+:25];
      tail_word = inst_expanded[(i+1)*32+:32];
      fused = {UOP_W{1'b0}};
      fused[`AF_UOP_INST] = tail_word;
      fused[`AF_UOP_IMM] = {head_word[31:12], tail_word[31:20]};
      fused[`AF_UOP_FU] = fuse_jalr[i] ? `AF_FU_JALR : `AF_FU_ALU;
      fused[`AF_UOP_RD_T] = `AF_RT_INT;
      fused[`AF_UOP_RD] = head_word[11:7];
      fused[`AF_UOP_FUSED] = 1'b1;
      fused[`AF_UOP_LAST] = 1'b1;
      fused[`AF_UOP_HWLEN] = lane_hw_len[i*3+:3] + lane_hw_len[(i+1)*3+:3];
      fused[`AF_UOP_PCOFF] = pd_dec_pc_off[i*OFF+:OFF];
      if (fuse_head[i]) slot_first[i*UOP_W+:UOP_W] = fused;
    end
  end

  // Output position of each lane's first micro-op, by a parallel prefix
  reg [LANES*POS_W-1:0] slot_pos;
  reg [LANES*POS_W-1:0] pos_prev;
  // The total is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POS_W-1:0] pos_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  integer level;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      slot_pos[i*POS_W+:POS_W] = {{(POS_W - 2) {1'b0}}, slot_count[i*2+:2]};
    end
    for (level = 0; level < 3; level = level + 1) begin
      pos_prev = slot_pos;
      for (i = 0; i < LANES; i = i + 1) begin
        if (i >= (1 << level)) begin
          slot_pos[i*POS_W+:POS_W] = pos_prev[i*POS_W+:POS_W] +
              pos_prev[(i-(1<<level))*POS_W+:POS_W];
        end
      end
    end
    pos_sum  = slot_pos[(LANES-1)*POS_W+:POS_W];

    // Shift the inclusive sums to exclusive ones
    slot_pos = {slot_pos[(LANES-1)*POS_W-1:0], {POS_W{1'b0}}};
  end

  // Compact the micro-ops from lane 0
  reg [LANES*UOP_W-1:0] packed_uop;
  reg [LANES-1:0] packed_valid;
  reg [POS_W-1:0] out_pos;
  integer k;

  always @* begin
    packed_uop   = {LANES * UOP_W{1'b0}};
    packed_valid = {LANES{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      out_pos = k[POS_W-1:0];
      for (i = 0; i < LANES; i = i + 1) begin
        if (slot_count[i*2+:2] != 2'd0 && slot_pos[i*POS_W+:POS_W] == out_pos) begin
          packed_uop[k*UOP_W+:UOP_W] = packed_uop[k*UOP_W+:UOP_W] | slot_first[i*UOP_W+:UOP_W];
          packed_valid[k]    = 1'b1;
        end
        if (slot_count[i*2+:2] == 2'd2 && slot_pos[i*POS_W+:POS_W] + 1'b1 == out_pos) begin
          packed_uop[k*UOP_W+:UOP_W] = packed_uop[k*UOP_W+:UOP_W] | uop_second[i*UOP_W+:UOP_W];
          packed_valid[k]    = 1'b1;
        end
      end
    end
  end

  // Handshake
  reg out_valid_reg;
  reg [LANES-1:0] out_uop_valid_reg;
  reg [LANES*UOP_W-1:0] out_uop_reg;
  reg [PTR_W-1:0] out_ftq_idx_reg;
  reg [`AF_PC_W-1:0] out_pc_reg;
  reg out_done_reg;
  reg out_entry_done_reg;
  reg [`AF_IC_WAY_W-1:0] out_way_reg;
  reg out_first_reg;
  reg out_evicted_reg;

  // Mark a held group whose line an eviction notice names
  wire out_evicted = out_evicted_reg | (ic_inv_valid &&
      out_pc_reg[6+:`AF_IC_SET_W] == ic_inv_set && out_way_reg == ic_inv_way);

  wire in_drop = rs_valid || (bpu_ovr_valid && younger(pd_dec_ftq_idx, bpu_ovr_idx));
  wire out_drop = out_valid_reg && bpu_ovr_valid && younger(out_ftq_idx_reg, bpu_ovr_idx);
  wire out_free = !out_valid_reg || uq_dec_ready;
  wire load = pd_dec_valid && !in_drop && out_free && rst_n;

  // Take nothing while in reset
  assign dec_pd_ready = rst_n && (in_drop || out_free);

  reg out_valid_next;
  always @* begin
    out_valid_next = out_valid_reg;
    if (rs_valid) out_valid_next = 1'b0;
    else if (load) out_valid_next = 1'b1;
    else if (uq_dec_ready || out_drop) out_valid_next = 1'b0;
  end

  // Output registers
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg     <= 1'b0;
      out_uop_valid_reg <= {LANES{1'b0}};
    end else begin
      out_valid_reg <= out_valid_next;
      if (load) out_uop_valid_reg <= packed_valid;
      else if (!out_valid_next) out_uop_valid_reg <= {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_uop_reg        <= packed_uop;
      out_ftq_idx_reg    <= pd_dec_ftq_idx;
      out_pc_reg         <= pd_dec_pc;
      out_done_reg       <= pd_dec_done;
      out_entry_done_reg <= pd_dec_entry_done;
      out_way_reg        <= pd_dec_way;
      out_first_reg      <= pd_dec_first;
    end
  end

  always @(posedge clk) begin
    out_evicted_reg <= load ? pd_dec_evicted : out_evicted;
  end

  assign dec_uq_valid      = out_valid_reg;
  assign dec_uq_uop_valid  = out_uop_valid_reg;
  assign dec_uq_uop        = out_uop_reg;
  assign dec_uq_ftq_idx    = out_ftq_idx_reg;
  assign dec_uq_pc         = out_pc_reg;
  assign dec_uq_done       = out_done_reg;
  assign dec_uq_entry_done = out_entry_done_reg;
  assign dec_uq_way        = out_way_reg;
  assign dec_uq_first      = out_first_reg;
  assign dec_uq_evicted    = out_evicted;

endmodule
