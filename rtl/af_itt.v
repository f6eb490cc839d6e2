// Anoa-IFU indirect target table

`include "af_defines.vh"

module af_itt (
    input wire clk,
    input wire rst_n,

    // Lookups, one a bank
    input wire [1:0] tbl_rd_en,
    input wire [2*`AF_BLOCK_W-1:0] tbl_rd_block,
    input wire [2*`AF_HIST_W-1:0] tbl_rd_hist,
    output wire [1:0] itt_rd_hit,
    output wire [2*`AF_PC_W-1:0] itt_rd_target,
    output wire [2*2-1:0] itt_rd_conf,

    // Clear walk
    input wire walk_valid,
    input wire [`AF_WALK_ROW_W-1:0] walk_row,

    // Training
    input wire trn_valid,
    input wire trn_bank,
    input wire [`AF_KIND_W-1:0] trn_kind,
    input wire trn_taken,
    input wire [`AF_PC_W-1:0] trn_target,
    input wire btb_trn_hit,
    input wire btb_trn_same_target,
    output wire itt_wr_need,
    input wire trn_wr,

    // RAM writes
    output wire [1:0] itt_wr_en,
    output wire [`AF_ITT_IDX_W-1:0] itt_wr_row,
    output wire [`AF_ITT_ROW_BITS-1:0] itt_wr_data
);

  localparam PC_W = `AF_PC_W;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam HIST_W = `AF_HIST_W;
  localparam IDX_W = `AF_ITT_IDX_W;
  localparam TAG_W = `AF_ITT_TAG_W;
  localparam ROW_BITS = `AF_ITT_ROW_BITS;
  localparam RAM_W = 64;
  localparam TGT_W = PC_W - 1;
  localparam CONF_W = 2;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};
  localparam WALK_W = `AF_WALK_ROW_W;
  localparam BANKS = 2;

  // Held training write
  reg need_reg;
  reg held_bank_reg;
  reg [IDX_W-1:0] held_idx_reg;
  reg [ROW_BITS-1:0] held_row_reg;

  wire trn_write = trn_wr && need_reg;

  // The table has 128 rows, so the walk clears it in its first half
  wire walk_write = walk_valid && !walk_row[WALK_W-1];

  // Per-bank lookup and RAM
  wire [BANKS*TAG_W-1:0] rd_tag;
  wire [BANKS*IDX_W-1:0] rd_idx;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_ID = bank;
      wire [BLOCK_W-1:0] block = tbl_rd_block[bank*BLOCK_W+:BLOCK_W];
      wire [HIST_W-1:0] hist = tbl_rd_hist[bank*HIST_W+:HIST_W];
      wire read = tbl_rd_en[bank];
      wire write = walk_write || (trn_write && held_bank_reg == BANK_ID);

      // Index b[6:0] ^ fold(H, 32, 7), tag b[14:7] ^ fold(H, 32, 8)
      wire [IDX_W-1:0] index = block[IDX_W:1] ^ hist[6:0] ^ hist[13:7] ^ hist[20:14] ^
          hist[27:21] ^ {3'b000, hist[31:28]};
      wire [TAG_W-1:0] tag = block[IDX_W+TAG_W:IDX_W+1] ^ hist[7:0] ^ hist[15:8] ^
          hist[23:16] ^ hist[31:24];
      wire [IDX_W-1:0] wr_idx = walk_valid ? walk_row[IDX_W-1:0] : held_idx_reg;
      wire [IDX_W-1:0] addr = write ? wr_idx : index;
      wire [RAM_W-1:0] wr_data = {
        {(RAM_W - ROW_BITS) {1'b0}}, walk_valid ? {ROW_BITS{1'b0}} : held_row_reg
      };
      wire [RAM_W-1:0] ram_row;

      // Keep the row and tag of the lookup for the compare in P2
      reg [IDX_W-1:0] idx_reg;
      reg [TAG_W-1:0] tag_reg;

      always @(posedge clk) begin
        if (read) begin
          idx_reg <= index;
          tag_reg <= tag;
        end
      end

      af_ram_sp_128x64 u_ram (
          .clk    (clk),
          .en     (read || write),
          .wr_en  (write),
          .addr   (addr),
          .wr_data(wr_data),
          .rd_data(ram_row)
      );

      wire ram_unused = ^{ram_row[RAM_W-1:ROW_BITS], block[BLOCK_W-1:IDX_W+TAG_W+1], block[0],
          hist[HIST_W-1:32]};
      wire [ROW_BITS-1:0] row = ram_row[ROW_BITS-1:0];

      assign rd_tag[bank*TAG_W+:TAG_W] = tag_reg;
      assign rd_idx[bank*IDX_W+:IDX_W] = idx_reg;

      assign itt_rd_hit[bank] = row[`AF_ITT_VALID] && row[`AF_ITT_TAG] == tag_reg;
      assign itt_rd_target[bank*PC_W+:PC_W] = {row[`AF_ITT_TARGET], 1'b0};
      assign itt_rd_conf[bank*CONF_W+:CONF_W] = row[`AF_ITT_CONF];
    end
  endgenerate

  // Training row of bank trn_bank
  wire [TAG_W-1:0] trn_tag = rd_tag[trn_bank*TAG_W+:TAG_W];
  wire [IDX_W-1:0] trn_idx = rd_idx[trn_bank*IDX_W+:IDX_W];
  wire [TGT_W-1:0] old_target = itt_rd_target[trn_bank*PC_W+1+:TGT_W];
  wire [CONF_W-1:0] old_conf = itt_rd_conf[trn_bank*CONF_W+:CONF_W];
  wire hit = itt_rd_hit[trn_bank];
  wire trn_unused = trn_target[0];

  // Train taken jumps, calls and indirect jumps
  wire trains = trn_taken && (trn_kind == `AF_KIND_JUMP || trn_kind == `AF_KIND_CALL ||
      trn_kind == `AF_KIND_IND);
  wire same = old_target == trn_target[PC_W-1:1];
  // Allocate for an indirect jump that the BTB lacks, or for a branch whose
  // BTB target moved. A direct jump or call found by its first training stays
  // out, so that it takes no row from a real indirect branch.
  wire alloc = btb_trn_hit ? !btb_trn_same_target : trn_kind == `AF_KIND_IND;

  // Move the confidence, or replace the target at confidence 0
  reg [TGT_W-1:0] new_target;
  reg [CONF_W-1:0] new_conf;

  always @* begin
    new_target = old_target;
    new_conf   = old_conf;
    if (!hit) begin
      new_target = trn_target[PC_W-1:1];
      new_conf   = {CONF_W{1'b0}};
    end else if (same) begin
      if (old_conf != CONF_MAX) new_conf = old_conf + 1'b1;
    end else if (old_conf != {CONF_W{1'b0}}) begin
      new_conf = old_conf - 1'b1;
    end else begin
      new_target = trn_target[PC_W-1:1];
    end
  end

  wire [ROW_BITS-1:0] new_row = {new_conf, new_target, trn_tag, 1'b1};
  wire need = trains && (hit ? !(same && old_conf == CONF_MAX) : alloc);

  // Hold the new row until the write
  always @(posedge clk) begin
    if (trn_valid) begin
      held_idx_reg <= trn_idx;
      held_row_reg <= new_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_bank_reg <= 1'b0;
      need_reg <= 1'b0;
    end else if (trn_valid) begin
      held_bank_reg <= trn_bank;
      need_reg <= need;
    end else if (trn_wr) begin
      need_reg <= 1'b0;
    end
  end

  // Report the RAM writes
  assign itt_wr_en = walk_valid ? {2{walk_write}} : {held_bank_reg & trn_write,
                                                      !held_bank_reg & trn_write};
  assign itt_wr_row = walk_valid ? walk_row[IDX_W-1:0] : held_idx_reg;
  assign itt_wr_data = walk_valid ? {ROW_BITS{1'b0}} : held_row_reg;
  assign itt_wr_need = need_reg;

endmodule
