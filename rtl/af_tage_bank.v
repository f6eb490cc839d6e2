// Direction predictor bank

`include "af_defines.vh"

module af_tage_bank (
    input wire clk,
    input wire rst_n,

    // Lookup, data in the next cycle
    input wire                   rd_en,
    input wire [`AF_BLOCK_W-1:0] rd_block,
    input wire [ `AF_HIST_W-1:0] rd_hist,

    // Clear walk
    input wire                      walk_valid,
    input wire [`AF_WALK_ROW_W-1:0] walk_row,

    // Training write
    input wire                                      bim_wr,
    input wire [                 `AF_BIM_ROW_W-1:0] bim_wr_row,
    input wire [                              31:0] bim_wr_data,
    input wire [               `AF_TAGE_TABLES-1:0] tag_wr,
    input wire [`AF_TAGE_TABLES*`AF_TAGE_IDX_W-1:0] tag_wr_row,
    input wire [            `AF_TAGE_TABLES*32-1:0] tag_wr_data,
    input wire [               `AF_TAGE_TABLES-1:0] useful_wr,
    input wire [             `AF_TAGE_TABLES*2-1:0] useful_wr_data,
    input wire                                      useful_clear,

    // Prediction of the last lookup
    output wire [15:0] rd_taken,
    output wire [15:0] rd_quiet,

    // Rows of the last lookup for training
    output wire [                              31:0] rd_bim_data,
    output wire [                 `AF_BIM_ROW_W-1:0] rd_bim_row,
    output wire [            `AF_TAGE_TABLES*32-1:0] rd_tag_data,
    output wire [`AF_TAGE_TABLES*`AF_TAGE_IDX_W-1:0] rd_tag_row,
    output wire [`AF_TAGE_TABLES*`AF_TAGE_TAG_W-1:0] rd_tag,
    output wire [             `AF_TAGE_TABLES*2-1:0] rd_useful
);

  localparam TABLES = `AF_TAGE_TABLES;
  localparam ROWS = `AF_TAGE_ROWS;
  localparam IDX_W = `AF_TAGE_IDX_W;
  localparam TAG_W = `AF_TAGE_TAG_W;
  localparam SLOT_BITS = `AF_TAGE_SLOT_BITS;
  localparam HIST_W = `AF_HIST_W;
  localparam BIM_ROW_W = `AF_BIM_ROW_W;
  localparam OFFS = 16;

  // Fold the low len bits of the history into width-bit chunks
  function [IDX_W-1:0] fold;
    input [HIST_W-1:0] hist;
    input integer len;
    input integer width;
    integer i;
    begin
      fold = {IDX_W{1'b0}};
      for (i = 0; i < HIST_W; i = i + 1) begin
        if (i < len) fold[i%width] = fold[i%width] ^ hist[i];
      end
    end
  endfunction

  // Take the address inside the bank. Bit 0 of the block is the bank, and
  // the hashes use b[23:0] alone.
  wire [23:0] b = rd_block[24:1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire block_unused = ^{rd_block[`AF_BLOCK_W-1:25], rd_block[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Fold the history, which comes early, and hash the RAM row indexes
  wire [TABLES*IDX_W-1:0] fold_idx;
  wire [TABLES*IDX_W-1:0] fold_tag;
  wire [TABLES*IDX_W-1:0] idx_hash;

  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_hash
      localparam integer LEN = 8 << t;

      assign fold_idx[t*IDX_W+:IDX_W] = fold(rd_hist, LEN, IDX_W);
      assign fold_tag[t*IDX_W+:IDX_W] = fold(rd_hist, LEN, TAG_W - 1);
      assign idx_hash[t*IDX_W+:IDX_W] = b[7:0] ^ b[15:8] ^ fold_idx[t*IDX_W+:IDX_W];
    end
  endgenerate

  // Register the lookup's block bits and folds. The rows and tags are hashed
  // again after the register, so that the late block sees no XOR before it.
  reg [23:0] addr_reg;
  reg [TABLES*IDX_W-1:0] fold_idx_reg;
  reg [TABLES*IDX_W-1:0] fold_tag_reg;
  reg p2_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      addr_reg <= b;
      fold_idx_reg <= fold_idx;
      fold_tag_reg <= fold_tag;
    end
  end

  wire [BIM_ROW_W-1:0] lookup_bim_row = addr_reg[BIM_ROW_W-1:0];
  wire [TABLES*IDX_W-1:0] lookup_row;
  wire [TABLES*TAG_W-1:0] lookup_tag;

  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_rehash
      assign lookup_row[t*IDX_W+:IDX_W] = addr_reg[7:0] ^ addr_reg[15:8] ^
          fold_idx_reg[t*IDX_W+:IDX_W];
      assign lookup_tag[t*TAG_W+:TAG_W] = addr_reg[15:8] ^ addr_reg[23:16] ^
          (fold_tag_reg[t*IDX_W+:IDX_W] << 1);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) p2_reg <= 1'b0;
    else p2_reg <= rd_en;
  end

  // Build the bimodal RAMs, rows 0-255 and 256-511. The walk clears both
  // halves in one cycle.
  wire [31:0] bim_lo_data;
  wire [31:0] bim_hi_data;
  wire bim_rd_hi = b[BIM_ROW_W-1];
  wire bim_wr_hi = bim_wr_row[BIM_ROW_W-1];
  wire bim_lo_wr = walk_valid || (bim_wr && !bim_wr_hi);
  wire bim_hi_wr = walk_valid || (bim_wr && bim_wr_hi);
  wire [7:0] bim_wr_addr = walk_valid ? walk_row : bim_wr_row[7:0];
  wire [31:0] bim_wr_word = walk_valid ? 32'd0 : bim_wr_data;

  af_ram_sp_256x32 u_bim_lo (
      .clk    (clk),
      .en     (bim_lo_wr || (rd_en && !bim_rd_hi)),
      .wr_en  (bim_lo_wr),
      .addr   (bim_lo_wr ? bim_wr_addr : b[7:0]),
      .wr_data(bim_wr_word),
      .rd_data(bim_lo_data)
  );

  af_ram_sp_256x32 u_bim_hi (
      .clk    (clk),
      .en     (bim_hi_wr || (rd_en && bim_rd_hi)),
      .wr_en  (bim_hi_wr),
      .addr   (bim_hi_wr ? bim_wr_addr : b[7:0]),
      .wr_data(bim_wr_word),
      .rd_data(bim_hi_data)
  );

  assign rd_bim_data = lookup_bim_row[BIM_ROW_W-1] ? bim_hi_data : bim_lo_data;

  // Build the tagged RAMs, two slots a row
  wire [TABLES*32-1:0] tag_data;

  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_tag_ram
      wire write = walk_valid || tag_wr[t];
      wire [IDX_W-1:0] write_row = walk_valid ? walk_row : tag_wr_row[t*IDX_W+:IDX_W];

      af_ram_sp_256x32 u_ram (
          .clk    (clk),
          .en     (write || rd_en),
          .wr_en  (write),
          .addr   (write ? write_row : idx_hash[t*IDX_W+:IDX_W]),
          .wr_data(walk_valid ? 32'd0 : tag_wr_data[t*32+:32]),
          .rd_data(tag_data[t*32+:32])
      );
    end
  endgenerate

  // Apply useful-bit writes and clears one cycle late, so that the late
  // trn_wr stays off the 4,096 flip-flops. A lookup of the cycle before
  // samples the bits in the cycle of a late clear, so the clear is forwarded.
  reg [TABLES-1:0] useful_wr_reg;
  reg [TABLES*IDX_W-1:0] useful_row_reg;
  reg [TABLES*2-1:0] useful_data_reg;
  reg useful_clear_reg;

  always @(posedge clk) begin
    useful_row_reg  <= tag_wr_row;
    useful_data_reg <= useful_wr_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      useful_wr_reg <= {TABLES{1'b0}};
      useful_clear_reg <= 1'b0;
    end else begin
      useful_wr_reg <= useful_wr;
      useful_clear_reg <= useful_clear;
    end
  end

  // Keep two useful bits a row
  reg [1:0] useful_reg[0:TABLES*ROWS-1];
  reg [TABLES*2-1:0] useful_hold_reg;
  wire [TABLES*2-1:0] useful_now;

  integer row;
  integer table_index;
  always @(posedge clk) begin
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        if (!rst_n || useful_clear_reg) begin
          useful_reg[table_index*ROWS+row] <= 2'b00;
        end else if (useful_wr_reg[table_index] &&
                     useful_row_reg[table_index*IDX_W+:IDX_W] == row[IDX_W-1:0]) begin
          useful_reg[table_index*ROWS+row] <= useful_data_reg[table_index*2+:2];
        end
      end
    end
  end

  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_useful
      assign useful_now[t*2+:2] = useful_reg[t*ROWS+lookup_row[t*IDX_W+:IDX_W]] &
          {2{!useful_clear_reg}};
    end
  endgenerate

  // Keep the bits seen in the cycle after the read, so that the result holds
  // like the RAM data when a later write changes them
  always @(posedge clk) begin
    if (p2_reg) useful_hold_reg <= useful_now;
  end

  assign rd_useful = p2_reg ? useful_now : useful_hold_reg;

  // Decode every slot's tag match and offset, one-hot
  reg [TABLES*2-1:0] slot_match;
  reg [TABLES*2-1:0] slot_msb;
  reg [TABLES*2-1:0] slot_sat;
  reg [TABLES*2*OFFS-1:0] slot_at;

  integer slot;
  integer off;
  always @* begin
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        slot_match[table_index*2+slot] =
            tag_data[table_index*32+slot*SLOT_BITS+`AF_TAGE_VALID] &&
            tag_data[table_index*32+slot*SLOT_BITS+1+:TAG_W] == lookup_tag[table_index*TAG_W+:TAG_W];
        slot_msb[table_index*2+slot] = tag_data[table_index*32+slot*SLOT_BITS+15];
        slot_sat[table_index*2+slot] =
            &tag_data[table_index*32+slot*SLOT_BITS+13+:3] ||
            ~|tag_data[table_index*32+slot*SLOT_BITS+13+:3];
        for (off = 0; off < OFFS; off = off + 1) begin
          slot_at[(table_index*2+slot)*OFFS+off] = slot_match[table_index*2+slot] &&
              tag_data[table_index*32+slot*SLOT_BITS+9+:4] == off[3:0];
        end
      end
    end
  end

  // Find provider and alternate at every offset
  reg [15:0] taken;
  reg [15:0] quiet;
  reg [TABLES-1:0] hit;
  reg [TABLES-1:0] msb;
  reg [TABLES-1:0] sat;
  reg [TABLES-1:0] useful;
  reg [TABLES-1:0] provider;
  reg [TABLES-1:0] alt_taken;
  reg above;
  reg alt_found;
  reg bim_msb;
  reg bim_sat;

  integer lower;
  always @* begin
    for (off = 0; off < OFFS; off = off + 1) begin
      for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin
        hit[table_index] = slot_at[(table_index*2)*OFFS+off] || slot_at[(table_index*2+1)*OFFS+off];
        if (slot_at[(table_index*2)*OFFS+off]) begin
          msb[table_index] = slot_msb[table_index*2];
          sat[table_index] = slot_sat[table_index*2];
          useful[table_index] = rd_useful[table_index*2];
        end else begin
          msb[table_index] = slot_msb[table_index*2+1];
          sat[table_index] = slot_sat[table_index*2+1];
          useful[table_index] = rd_useful[table_index*2+1];
        end
      end
      bim_msb = rd_bim_data[2*off+1];
      bim_sat = rd_bim_data[2*off+1] == rd_bim_data[2*off];

      // Take the highest hit, then the next lower hit or else the bimodal
      above   = 1'b0;
      for (table_index = TABLES - 1; table_index >= 0; table_index = table_index - 1) begin
        provider[table_index] = hit[table_index] && !above;
        above = above || hit[table_index];
      end
      for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin
        alt_taken[table_index] = bim_msb;
        alt_found = 1'b0;
        for (lower = table_index - 1; lower >= 0; lower = lower - 1) begin
          if (hit[lower] && !alt_found) begin
            alt_taken[table_index] = msb[lower];
            alt_found = 1'b1;
          end
        end
      end

      taken[off] = above ? |(provider & msb) : bim_msb;
      quiet[off] = above ? |(provider & sat & (~(alt_taken ^ msb) | useful)) : bim_sat;
    end
  end

  assign rd_taken = taken;
  assign rd_quiet = quiet;
  assign rd_bim_row = lookup_bim_row;
  assign rd_tag_data = tag_data;
  assign rd_tag_row = lookup_row;
  assign rd_tag = lookup_tag;

endmodule
