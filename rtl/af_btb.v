// Anoa-IFU main BTB

`include "af_defines.vh"

module af_btb (
    input wire clk,
    input wire rst_n,

    // Lookups, one a bank
    input wire [1:0] tbl_rd_en,
    input wire [2*`AF_BLOCK_W-1:0] tbl_rd_block,
    output wire [2*`AF_BTB_WAYS-1:0] btb_rd_hit,
    output wire [2*`AF_BTB_WAYS*`AF_OFF_W-1:0] btb_rd_off,
    output wire [2*`AF_BTB_WAYS*`AF_KIND_W-1:0] btb_rd_kind,
    output wire [2*`AF_BTB_WAYS*3-1:0] btb_rd_len,
    output wire [2*`AF_BTB_WAYS*`AF_PC_W-1:0] btb_rd_target,

    // Clear walk
    input wire walk_valid,
    input wire [`AF_WALK_ROW_W-1:0] walk_row,

    // Training
    input wire trn_valid,
    input wire trn_bank,
    input wire [`AF_OFF_W-1:0] trn_off,
    input wire [2:0] trn_len,
    input wire [`AF_KIND_W-1:0] trn_kind,
    input wire trn_taken,
    input wire [`AF_PC_W-1:0] trn_target,
    output wire btb_trn_hit,
    output wire btb_trn_same_target,
    output wire btb_wr_need,
    input wire trn_wr,

    // RAM writes
    output wire [1:0] btb_wr_en,
    output wire [`AF_BTB_SET_W-1:0] btb_wr_set,
    output wire [`AF_BTB_ROW_W-1:0] btb_wr_data
);

  localparam PC_W = `AF_PC_W;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam OFF_W = `AF_OFF_W;
  localparam KIND_W = `AF_KIND_W;
  localparam LEN_W = 3;
  localparam WAYS = `AF_BTB_WAYS;
  localparam WAY_W = 2;
  localparam SET_W = `AF_BTB_SET_W;
  localparam ADDR_W = SET_W - 1;
  localparam TAG_W = `AF_BTB_TAG_W;
  localparam WAY_BITS = `AF_BTB_WAY_BITS;
  localparam ROW_W = `AF_BTB_ROW_W;
  localparam LOW_W = 256;
  localparam HIGH_W = ROW_W - LOW_W;
  localparam TGT_W = PC_W - 1;
  localparam BANKS = 2;

  // Round-robin victim pointer of each bank
  reg [BANKS*WAY_W-1:0] rr_reg;

  // Held training write
  reg need_reg;
  reg rr_use_reg;
  reg held_bank_reg;
  reg [SET_W-1:0] held_set_reg;
  reg [ROW_W-1:0] held_row_reg;

  wire trn_write = trn_wr && need_reg;

  // Per-bank lookup and RAMs
  wire [BANKS*ROW_W-1:0] rd_row;
  wire [BANKS*TAG_W-1:0] rd_tag;
  wire [BANKS*SET_W-1:0] rd_set;

  genvar bank;
  genvar half;
  genvar way;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_ID = bank;
      wire [BLOCK_W-1:0] block = tbl_rd_block[bank*BLOCK_W+:BLOCK_W];
      wire read = tbl_rd_en[bank];
      wire write = walk_valid || (trn_write && held_bank_reg == BANK_ID);

      // The read address is block bits 9:1, taken without logic because the
      // block arrives late from P1. Only the early write select is ahead of it.
      wire [ADDR_W-1:0] wr_addr = walk_valid ? walk_row : held_set_reg[ADDR_W-1:0];
      wire [ADDR_W-1:0] addr = write ? wr_addr : block[ADDR_W:1];
      wire [ROW_W-1:0] wr_row = walk_valid ? {ROW_W{1'b0}} : held_row_reg;

      // Keep the set and tag of the lookup for the compare in P2
      reg [SET_W-1:0] set_reg;
      reg [TAG_W-1:0] tag_reg;

      always @(posedge clk) begin
        if (read) begin
          set_reg <= block[SET_W:1];
          tag_reg <= block[BLOCK_W-1:SET_W+1];
        end
      end

      // Enable only the half that the read or the training write addresses
      wire [1:0] half_en;
      wire [2*ROW_W-1:0] half_row;

      for (half = 0; half < 2; half = half + 1) begin : g_half
        localparam [0:0] HALF_ID = half;
        wire rd_half = read && block[SET_W] == HALF_ID;
        wire wr_half = walk_valid || (write && held_set_reg[SET_W-1] == HALF_ID);

        assign half_en[half] = rd_half || wr_half;

        af_ram_sp_256x256 u_low (
            .clk    (clk),
            .en     (half_en[half]),
            .wr_en  (write),
            .addr   (addr),
            .wr_data(wr_row[LOW_W-1:0]),
            .rd_data(half_row[half*ROW_W+:LOW_W])
        );

        af_ram_sp_256x32 u_high (
            .clk    (clk),
            .en     (half_en[half]),
            .wr_en  (write),
            .addr   (addr),
            .wr_data(wr_row[ROW_W-1:LOW_W]),
            .rd_data(half_row[half*ROW_W+LOW_W+:HIGH_W])
        );
      end

      assign rd_row[bank*ROW_W+:ROW_W] = set_reg[SET_W-1] ? half_row[ROW_W+:ROW_W] :
          half_row[0+:ROW_W];
      assign rd_tag[bank*TAG_W+:TAG_W] = tag_reg;
      assign rd_set[bank*SET_W+:SET_W] = set_reg;

      // Compare tags and split the ways
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        localparam SLOT = bank * WAYS + way;
        wire [WAY_BITS-1:0] entry = rd_row[bank*ROW_W+way*WAY_BITS+:WAY_BITS];
        wire [1:0] len_code = entry[`AF_BTB_LEN];

        assign btb_rd_hit[SLOT] = entry[`AF_BTB_VALID] && entry[`AF_BTB_TAG] == tag_reg;
        assign btb_rd_off[SLOT*OFF_W+:OFF_W] = entry[`AF_BTB_OFF];
        assign btb_rd_kind[SLOT*KIND_W+:KIND_W] = entry[`AF_BTB_KIND];
        assign btb_rd_len[SLOT*LEN_W+:LEN_W] = {1'b0, len_code} + 1'b1;
        assign btb_rd_target[SLOT*PC_W+:PC_W] = {entry[`AF_BTB_TARGET], 1'b0};
      end
    end
  endgenerate

  // Training row of bank trn_bank
  wire [ROW_W-1:0] trn_row = rd_row[trn_bank*ROW_W+:ROW_W];
  wire [SET_W-1:0] trn_set = rd_set[trn_bank*SET_W+:SET_W];
  wire [TAG_W-1:0] trn_tag = rd_tag[trn_bank*TAG_W+:TAG_W];
  wire [WAY_W-1:0] trn_rr = rr_reg[trn_bank*WAY_W+:WAY_W];
  wire trn_unused = ^{trn_len[LEN_W-1], trn_target[0]};

  // Find the way of the record's branch and the lowest invalid way
  reg [WAYS-1:0] way_match;
  reg [WAYS-1:0] way_same_target;
  reg [WAYS-1:0] way_invalid;
  reg [WAY_W-1:0] match_way;
  reg [WAY_W-1:0] invalid_way;

  integer w;
  always @* begin
    match_way   = {WAY_W{1'b0}};
    invalid_way = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      way_match[w] = btb_rd_hit[trn_bank*WAYS+w] &&
          btb_rd_off[(trn_bank*WAYS+w)*OFF_W+:OFF_W] == trn_off;
      way_same_target[w] = btb_rd_target[(trn_bank*WAYS+w)*PC_W+:PC_W] == {trn_target[PC_W-1:1], 1'b0};
      way_invalid[w] = !trn_row[w*WAY_BITS+`AF_BTB_VALID];
    end
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (way_match[w]) match_way = w[WAY_W-1:0];
      if (way_invalid[w]) invalid_way = w[WAY_W-1:0];
    end
  end

  wire hit = |way_match;
  wire any_invalid = |way_invalid;

  assign btb_trn_hit = hit;
  assign btb_trn_same_target = |(way_match & way_same_target);

  // Choose the way to write
  wire is_cond = trn_kind == `AF_KIND_COND;
  wire is_ret = trn_kind == `AF_KIND_RET;
  wire use_rr = !hit && !any_invalid;
  wire [WAY_W-1:0] dest_way = hit ? match_way : any_invalid ? invalid_way : trn_rr;
  wire [WAY_W:0] dest_slot = {trn_bank, dest_way};
  wire [TGT_W-1:0] old_target = btb_rd_target[dest_slot*PC_W+1+:TGT_W];
  wire [KIND_W-1:0] old_kind = btb_rd_kind[dest_slot*KIND_W+:KIND_W];
  wire [LEN_W-1:0] old_len = btb_rd_len[dest_slot*LEN_W+:LEN_W];

  // Build the new way. A return keeps the target that its way holds.
  wire [1:0] len_code = trn_len[1:0] - 1'b1;
  wire [TGT_W-1:0] new_target = hit && is_ret ? old_target : trn_target[PC_W-1:1];
  wire [WAY_BITS-1:0] taken_way = {new_target, len_code, trn_kind, trn_off, trn_tag, 1'b1};

  // Decide whether the row changes
  wire taken_change = !hit || old_kind != trn_kind || old_len != trn_len ||
      (!is_ret && !way_same_target[dest_way]);
  wire clear_change = !is_cond && hit;
  wire need = trn_taken ? taken_change : clear_change;

  reg [ROW_W-1:0] new_row;

  integer n;
  always @* begin
    new_row = trn_row;
    for (n = 0; n < WAYS; n = n + 1) begin
      if (need && dest_way == n[WAY_W-1:0]) begin
        new_row[n*WAY_BITS+:WAY_BITS] = trn_taken ? taken_way : {WAY_BITS{1'b0}};
      end
    end
  end

  // Hold the new row until the write
  always @(posedge clk) begin
    if (trn_valid) begin
      held_bank_reg <= trn_bank;
      held_set_reg  <= trn_set;
      held_row_reg  <= new_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      need_reg   <= 1'b0;
      rr_use_reg <= 1'b0;
    end else if (trn_valid) begin
      need_reg   <= need;
      rr_use_reg <= trn_taken && use_rr;
    end else if (trn_wr) begin
      need_reg   <= 1'b0;
      rr_use_reg <= 1'b0;
    end
  end

  // Advance the pointer when the write that used it is made
  wire [WAY_W-1:0] held_rr = rr_reg[held_bank_reg*WAY_W+:WAY_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {BANKS * WAY_W{1'b0}};
    end else if (trn_write && rr_use_reg) begin
      rr_reg[held_bank_reg*WAY_W+:WAY_W] <= held_rr + 1'b1;
    end
  end

  // Report the RAM writes
  assign btb_wr_en   = walk_valid ? 2'b11 : {held_bank_reg & trn_write, !held_bank_reg & trn_write};
  assign btb_wr_set  = walk_valid ? {1'b0, walk_row} : held_set_reg;
  assign btb_wr_data = walk_valid ? {ROW_W{1'b0}} : held_row_reg;
  assign btb_wr_need = need_reg;

endmodule
