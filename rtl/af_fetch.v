// Anoa-IFU fetch control

`include "af_defines.vh"

module af_fetch (
    input wire clk,
    input wire rst_n,

    // Restart bus
    input wire rs_valid,
    input wire rs_flush,
    input wire [`AF_PC_W-1:0] rs_target,
    input wire [`AF_PRIV_W-1:0] rs_priv,
    // The micro-op cache path is not built, so every entry takes the decode path.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire ctrl_uc_dis,
    /* verilator lint_on UNUSEDSIGNAL */

    // FTQ read
    input wire [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input wire ftq_restart_ok,
    // The decode path takes one entry per cycle, so only entry 0 of the read is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [1:0] ftq_fetch_valid,
    input wire [`AF_FTQ_PTR_W-1:0] ftq_fetch_idx,
    input wire [2*`AF_PC_W-1:0] ftq_fetch_start_pc,
    input wire [2*`AF_OFF_W-1:0] ftq_fetch_end_off,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [1:0] fetch_ftq_take,

    // Override
    input wire bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,

    // Instruction cache access
    output wire fetch_ic_valid,
    input wire ic_fetch_ready,
    output wire [`AF_PC_W-1:0] fetch_ic_pc,
    output wire [`AF_OFF_W-1:0] fetch_ic_start_off,
    output wire [`AF_OFF_W-1:0] fetch_ic_end_off,
    output wire [`AF_FTQ_PTR_W-1:0] fetch_ic_ftq_idx,
    output wire fetch_ic_tail,
    output wire fetch_ic_first,
    output wire [`AF_PRIV_W-1:0] cur_priv
);

  localparam P = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam BLOCK_LSB = 5;
  localparam BLOCK_W = P - BLOCK_LSB;
  localparam [OFF_W-1:0] LAST_OFF = {OFF_W{1'b1}};
  localparam [OFF_W-1:0] FIRST_OFF = {OFF_W{1'b0}};

  // Hold the privilege level and the restart target
  reg [`AF_PRIV_W-1:0] priv_reg;
  reg [`AF_PRIV_W-1:0] priv_next;
  reg restart_reg;
  reg restart_next;
  reg [P-1:0] target_reg;
  reg [P-1:0] target_next;

  // Hold the access register, with succ the block after the access's block
  reg out_valid_reg;
  reg out_valid_next;
  reg [P-1:0] out_pc_reg;
  reg [P-1:0] out_pc_next;
  reg [OFF_W-1:0] out_start_reg;
  reg [OFF_W-1:0] out_start_next;
  reg [OFF_W-1:0] out_end_reg;
  reg [OFF_W-1:0] out_end_next;
  reg [PTR_W-1:0] out_idx_reg;
  reg [PTR_W-1:0] out_idx_next;
  reg out_tail_reg;
  reg out_tail_next;
  reg out_first_reg;
  reg out_first_next;
  reg [BLOCK_W-1:0] out_succ_reg;
  reg [BLOCK_W-1:0] out_succ_next;

  // Present the first access of a restart straight from the target register
  wire direct = restart_reg && ftq_restart_ok;

  // Step the target block to its successor. This is done after the restart
  // cycle, because the flush input arrives late. Each chunk is incremented on
  // its own and the carries are selected, so the chain stays short ahead of
  // the compare with the FTQ read.
  localparam CHUNK_W = 8;
  localparam CHUNKS = (BLOCK_W + CHUNK_W - 1) / CHUNK_W;

  wire [BLOCK_W-1:0] target_block = target_reg[P-1:BLOCK_LSB];
  wire [BLOCK_W-1:0] target_succ;
  // The top chunk's carry out wraps the block address and is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ CHUNKS-1:0] chunk_ones;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_succ
      localparam LSB = chunk * CHUNK_W;
      localparam WIDTH = (BLOCK_W - LSB < CHUNK_W) ? BLOCK_W - LSB : CHUNK_W;

      wire [WIDTH-1:0] part = target_block[LSB+:WIDTH];
      wire             carry_in;

      assign chunk_ones[chunk] = &part;
      if (chunk == 0) begin : g_first
        assign carry_in = 1'b1;
      end else begin : g_next
        assign carry_in = &chunk_ones[chunk-1:0];
      end
      assign target_succ[LSB+:WIDTH] = carry_in ? part + 1'b1 : part;
    end
  endgenerate

  wire cur_valid = direct || out_valid_reg;
  wire [P-1:0] cur_pc = direct ? target_reg : out_pc_reg;
  wire [OFF_W-1:0] cur_start = direct ? target_reg[BLOCK_LSB-1:1] : out_start_reg;
  wire [OFF_W-1:0] cur_end = direct ? LAST_OFF : out_end_reg;
  wire [PTR_W-1:0] cur_idx = direct ? ftq_tail : out_idx_reg;
  wire cur_tail = direct ? 1'b0 : out_tail_reg;
  wire cur_first = direct ? 1'b1 : out_first_reg;
  wire [BLOCK_W-1:0] cur_succ = direct ? target_succ : out_succ_reg;

  wire accept = cur_valid && ic_fetch_ready;
  wire slot_free = cur_valid ? ic_fetch_ready : !restart_reg;

  // Drop the access of an entry younger than an overridden one
  wire [PTR_W-1:0] ovr_dist = cur_idx - bpu_ovr_idx;
  wire ovr_drop = bpu_ovr_valid && (ovr_dist != {PTR_W{1'b0}}) && !ovr_dist[PTR_W-1];

  // Read the entry at the fetch pointer
  wire [P-1:0] head_pc = ftq_fetch_start_pc[P-1:0];
  wire [OFF_W-1:0] head_end = ftq_fetch_end_off[OFF_W-1:0];
  wire [BLOCK_W-1:0] head_block = head_pc[P-1:BLOCK_LSB];
  wire head_seq = (ftq_fetch_idx == cur_idx + 1'b1) && (head_block == cur_succ);

  // Apply the tail rule. An access that ends at offset 15 is followed by a tail
  // access unless the next entry is here now and starts in the next block.
  wire need_tail = accept && !cur_tail && (cur_end == LAST_OFF);

  // The next state ignores rs_valid here, because a restart overrides it. Only
  // the take sent to the FTQ carries it, which keeps the late restart off the
  // access register.
  wire take_entry = slot_free && ftq_fetch_valid[0] && !bpu_ovr_valid && (!need_tail || head_seq);
  wire take_head = take_entry && !rs_valid;
  wire take_tail = need_tail && !take_entry && !ovr_drop;

  // Compute the next state
  always @* begin
    priv_next = priv_reg;
    restart_next = restart_reg;
    target_next = target_reg;
    out_valid_next = out_valid_reg;
    out_pc_next = out_pc_reg;
    out_start_next = out_start_reg;
    out_end_next = out_end_reg;
    out_idx_next = out_idx_reg;
    out_tail_next = out_tail_reg;
    out_first_next = out_first_reg;
    out_succ_next = out_succ_reg;

    if (rs_valid) begin
      // Drop everything and hold the target for cycle 1
      if (rs_flush) begin
        priv_next = rs_priv;
      end
      restart_next = 1'b1;
      target_next = rs_target;
      out_valid_next = 1'b0;
    end else begin
      if (direct) begin
        restart_next = 1'b0;
      end

      if (take_entry) begin
        // Load the next entry
        out_valid_next = 1'b1;
        out_pc_next = head_pc;
        out_start_next = head_pc[BLOCK_LSB-1:1];
        out_end_next = head_end;
        out_idx_next = ftq_fetch_idx;
        out_tail_next = 1'b0;
        out_first_next = 1'b0;
        out_succ_next = head_block + 1'b1;
      end else if (take_tail) begin
        // Load the tail access of the same entry. Its successor block is never
        // read, because a tail access never needs a tail of its own.
        out_valid_next = 1'b1;
        out_pc_next = {cur_succ, {BLOCK_LSB{1'b0}}};
        out_start_next = FIRST_OFF;
        out_end_next = FIRST_OFF;
        out_idx_next = cur_idx;
        out_tail_next = 1'b1;
        out_first_next = cur_first;
        out_succ_next = cur_succ;
      end else if (direct && !accept) begin
        // Hold an unaccepted first access, because ftq_tail moves on
        out_valid_next = 1'b1;
        out_pc_next = cur_pc;
        out_start_next = cur_start;
        out_end_next = cur_end;
        out_idx_next = cur_idx;
        out_tail_next = cur_tail;
        out_first_next = cur_first;
        out_succ_next = cur_succ;
      end else if (accept || ovr_drop) begin
        out_valid_next = 1'b0;
      end
    end
  end

  // Update the registers
  always @(posedge clk) begin
    if (!rst_n) begin
      priv_reg <= `AF_PRIV_M;
      restart_reg <= 1'b0;
      target_reg <= {P{1'b0}};
      out_valid_reg <= 1'b0;
      out_pc_reg <= {P{1'b0}};
      out_start_reg <= FIRST_OFF;
      out_end_reg <= FIRST_OFF;
      out_idx_reg <= {PTR_W{1'b0}};
      out_tail_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_succ_reg <= {BLOCK_W{1'b0}};
    end else begin
      priv_reg <= priv_next;
      restart_reg <= restart_next;
      target_reg <= target_next;
      out_valid_reg <= out_valid_next;
      out_pc_reg <= out_pc_next;
      out_start_reg <= out_start_next;
      out_end_reg <= out_end_next;
      out_idx_reg <= out_idx_next;
      out_tail_reg <= out_tail_next;
      out_first_reg <= out_first_next;
      out_succ_reg <= out_succ_next;
    end
  end

  // Drive the outputs
  assign fetch_ftq_take = {1'b0, take_head};
  assign fetch_ic_valid = cur_valid;
  assign fetch_ic_pc = cur_pc;
  assign fetch_ic_start_off = cur_start;
  assign fetch_ic_end_off = cur_end;
  assign fetch_ic_ftq_idx = cur_idx;
  assign fetch_ic_tail = cur_tail;
  assign fetch_ic_first = cur_first;
  assign cur_priv = priv_reg;

endmodule
