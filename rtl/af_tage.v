// Anoa-IFU direction predictor

`include "af_defines.vh"

module af_tage #(
    parameter TAGE_U_RESET_LOG = 14
) (
    input wire clk,
    input wire rst_n,

    // Lookups, one a bank
    input wire [              1:0] tbl_rd_en,
    input wire [2*`AF_BLOCK_W-1:0] tbl_rd_block,
    input wire [ 2*`AF_HIST_W-1:0] tbl_rd_hist,

    // Clear walk
    input wire                      walk_valid,
    input wire [`AF_WALK_ROW_W-1:0] walk_row,

    // Prediction, the cycle after the read
    output wire [2*16-1:0] tage_rd_taken,
    output wire [2*16-1:0] tage_rd_quiet,

    // Training
    input  wire                  trn_valid,
    input  wire                  trn_bank,
    input  wire [ `AF_OFF_W-1:0] trn_off,
    input  wire [`AF_KIND_W-1:0] trn_kind,
    input  wire                  trn_taken,
    input  wire                  btb_trn_hit,
    output wire                  tage_wr_need,
    input  wire                  trn_wr,

    // RAM and useful-bit writes
    output wire [                               1:0] bim_wr_en,
    output wire [                 `AF_BIM_ROW_W-1:0] bim_wr_row,
    output wire [                              31:0] bim_wr_data,
    output wire [             2*`AF_TAGE_TABLES-1:0] tag_wr_en,
    output wire [`AF_TAGE_TABLES*`AF_TAGE_IDX_W-1:0] tag_wr_row,
    output wire [            `AF_TAGE_TABLES*32-1:0] tag_wr_data,
    output wire [             2*`AF_TAGE_TABLES-1:0] useful_wr_en,
    output wire [`AF_TAGE_TABLES*`AF_TAGE_IDX_W-1:0] useful_wr_row,
    output wire [             `AF_TAGE_TABLES*2-1:0] useful_wr_data,
    output wire                                      useful_clear
);

  localparam TABLES = `AF_TAGE_TABLES;
  localparam IDX_W = `AF_TAGE_IDX_W;
  localparam TAG_W = `AF_TAGE_TAG_W;
  localparam SLOT_BITS = `AF_TAGE_SLOT_BITS;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam HIST_W = `AF_HIST_W;
  localparam BIM_ROW_W = `AF_BIM_ROW_W;
  localparam OFF_W = `AF_OFF_W;
  localparam COUNT_W = TAGE_U_RESET_LOG;

  // Hold the training result until its write
  reg hold_bank_reg;
  reg [BIM_ROW_W-1:0] hold_bim_row_reg;
  reg [31:0] hold_bim_data_reg;
  reg hold_bim_change_reg;
  reg [TABLES*IDX_W-1:0] hold_tag_row_reg;
  reg [TABLES*32-1:0] hold_tag_data_reg;
  reg [TABLES-1:0] hold_tag_change_reg;
  reg [TABLES*2-1:0] hold_useful_reg;
  reg [TABLES-1:0] hold_useful_change_reg;
  reg hold_clear_reg;

  // Take no lookup, walk cycle or write in reset
  wire [1:0] rd_en = tbl_rd_en & {2{rst_n}};
  wire walk = walk_valid && rst_n;

  // Write the held rows into their bank
  wire write = trn_wr && tage_wr_need && rst_n;
  wire [1:0] bank_write = {write && hold_bank_reg, write && !hold_bank_reg};
  wire [TABLES-1:0] tag_write = {TABLES{write}} & hold_tag_change_reg;
  wire [TABLES-1:0] useful_write = {TABLES{write}} & hold_useful_change_reg;

  // Build the two banks
  wire [2*16-1:0] bank_taken;
  wire [2*16-1:0] bank_quiet;
  wire [2*32-1:0] bank_bim_data;
  wire [2*BIM_ROW_W-1:0] bank_bim_row;
  wire [2*TABLES*32-1:0] bank_tag_data;
  wire [2*TABLES*IDX_W-1:0] bank_tag_row;
  wire [2*TABLES*TAG_W-1:0] bank_tag;
  wire [2*TABLES*2-1:0] bank_useful;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      af_tage_bank u_bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .rd_en         (rd_en[bank]),
          .rd_block      (tbl_rd_block[bank*BLOCK_W+:BLOCK_W]),
          .rd_hist       (tbl_rd_hist[bank*HIST_W+:HIST_W]),
          .walk_valid    (walk),
          .walk_row      (walk_row),
          .bim_wr        (bank_write[bank] && hold_bim_change_reg),
          .bim_wr_row    (hold_bim_row_reg),
          .bim_wr_data   (hold_bim_data_reg),
          .tag_wr        (tag_write & {TABLES{hold_bank_reg == bank}}),
          .tag_wr_row    (hold_tag_row_reg),
          .tag_wr_data   (hold_tag_data_reg),
          .useful_wr     (useful_write & {TABLES{hold_bank_reg == bank}}),
          .useful_wr_data(hold_useful_reg),
          .useful_clear  (useful_clear),
          .rd_taken      (bank_taken[bank*16+:16]),
          .rd_quiet      (bank_quiet[bank*16+:16]),
          .rd_bim_data   (bank_bim_data[bank*32+:32]),
          .rd_bim_row    (bank_bim_row[bank*BIM_ROW_W+:BIM_ROW_W]),
          .rd_tag_data   (bank_tag_data[bank*TABLES*32+:TABLES*32]),
          .rd_tag_row    (bank_tag_row[bank*TABLES*IDX_W+:TABLES*IDX_W]),
          .rd_tag        (bank_tag[bank*TABLES*TAG_W+:TABLES*TAG_W]),
          .rd_useful     (bank_useful[bank*TABLES*2+:TABLES*2])
      );
    end
  endgenerate

  assign tage_rd_taken = bank_taken;
  assign tage_rd_quiet = bank_quiet;

  // Select the rows of the training lookup
  wire [31:0] trn_bim_data = bank_bim_data[trn_bank*32+:32];
  wire [BIM_ROW_W-1:0] trn_bim_row = bank_bim_row[trn_bank*BIM_ROW_W+:BIM_ROW_W];
  wire [TABLES*32-1:0] trn_tag_data = bank_tag_data[trn_bank*TABLES*32+:TABLES*32];
  wire [TABLES*IDX_W-1:0] trn_tag_row = bank_tag_row[trn_bank*TABLES*IDX_W+:TABLES*IDX_W];
  wire [TABLES*TAG_W-1:0] trn_tag = bank_tag[trn_bank*TABLES*TAG_W+:TABLES*TAG_W];
  wire [TABLES*2-1:0] trn_useful = bank_useful[trn_bank*TABLES*2+:TABLES*2];
  wire trn_cond = trn_kind == `AF_KIND_COND;

  // Find the slots that hit at the exit's offset, slot 0 first
  reg [TABLES-1:0] hit;
  reg [TABLES-1:0] hit_slot;
  reg [TABLES*3-1:0] hit_ctr;
  reg [TABLES-1:0] hit_msb;
  reg [TABLES-1:0] hit_useful;
  reg [1:0] slot_hit;

  integer table_index;
  integer slot;
  always @* begin
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        slot_hit[slot] = trn_tag_data[table_index*32+slot*SLOT_BITS+`AF_TAGE_VALID] &&
            trn_tag_data[table_index*32+slot*SLOT_BITS+1+:TAG_W] ==
            trn_tag[table_index*TAG_W+:TAG_W] &&
            trn_tag_data[table_index*32+slot*SLOT_BITS+9+:OFF_W] == trn_off;
      end
      hit[table_index] = |slot_hit;
      hit_slot[table_index] = !slot_hit[0];
      hit_ctr[table_index*3+:3] = trn_tag_data[table_index*32+hit_slot[table_index]*SLOT_BITS+13+:3];
      hit_msb[table_index] = hit_ctr[table_index*3+2];
      hit_useful[table_index] = trn_useful[table_index*2+hit_slot[table_index]];
    end
  end

  // Mark provider, alternate and the tables above the provider, one-hot
  reg [TABLES-1:0] provider;
  reg [TABLES-1:0] alternate;
  reg [TABLES-1:0] above_provider;
  reg [TABLES-1:0] saturated;
  reg seen_one;
  reg seen_two;

  always @* begin
    seen_one = 1'b0;
    seen_two = 1'b0;
    for (table_index = TABLES - 1; table_index >= 0; table_index = table_index - 1) begin
      provider[table_index] = hit[table_index] && !seen_one;
      alternate[table_index] = hit[table_index] && seen_one && !seen_two;
      seen_two = seen_two || (seen_one && hit[table_index]);
      seen_one = seen_one || hit[table_index];
      above_provider[table_index] = !seen_one;
      saturated[table_index] = trn_taken ? &hit_ctr[table_index*3+:3] : ~|hit_ctr[table_index*3+:3];
    end
  end

  wire [1:0] bim_ctr = trn_bim_data[trn_off*2+:2];
  wire provider_found = |hit;
  wire provider_taken = provider_found ? |(provider & hit_msb) : bim_ctr[1];
  wire alt_taken = |alternate ? |(alternate & hit_msb) : bim_ctr[1];
  wire mispredict = provider_taken != trn_taken;
  wire bim_saturated = trn_taken ? &bim_ctr : ~|bim_ctr;

  // Pick the lowest table above the provider with a slot whose useful bit is
  // clear, and in it an invalid slot first, then the lower slot
  reg [TABLES-1:0] can_allocate;
  reg [TABLES-1:0] allocate;
  reg [TABLES-1:0] victim;
  reg [1:0] free;
  reg [1:0] empty;
  reg lower_found;

  always @* begin
    lower_found = 1'b0;
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin
      free = ~trn_useful[table_index*2+:2];
      empty = free & ~{trn_tag_data[table_index*32+SLOT_BITS], trn_tag_data[table_index*32]};
      victim[table_index] = empty[0] ? 1'b0 : empty[1] ? 1'b1 : !free[0];
      can_allocate[table_index] = above_provider[table_index] && |free;
      allocate[table_index] = can_allocate[table_index] && !lower_found;
      lower_found = lower_found || can_allocate[table_index];
    end
  end

  wire allocated = |can_allocate;

  // Find the rows with a useful bit set
  reg [TABLES-1:0] reset_needed;

  always @* begin
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin
      reset_needed[table_index] = |trn_useful[table_index*2+:2];
    end
  end

  // Decide what changes. Without a BTB way only the bimodal counter of a
  // conditional exit can move.
  wire trn_full = trn_cond && btb_trn_hit;
  wire bim_change = trn_cond && (btb_trn_hit ? !provider_found && !bim_saturated :
      trn_taken && bim_ctr != 2'd2);
  wire [TABLES-1:0] provider_step = provider & ~saturated;
  wire [TABLES-1:0] provider_useful = provider & {TABLES{alt_taken != provider_taken}};
  wire [TABLES-1:0] useful_reset = {TABLES{mispredict && !allocated}} & above_provider;
  wire [TABLES-1:0] tag_change = {TABLES{trn_full}} &
      (provider_step | ({TABLES{mispredict}} & allocate));
  wire [TABLES-1:0] useful_change = {TABLES{trn_full}} &
      ((provider_useful & ~(hit_useful ^ {TABLES{mispredict}})) | (useful_reset & reset_needed));

  // Compute the new rows, written only where a change flag is set
  reg [1:0] new_bim_ctr;
  reg [31:0] new_bim;
  reg [TABLES*32-1:0] new_tag;
  reg [TABLES*2-1:0] new_useful;
  reg [2:0] new_ctr;

  always @* begin
    if (!btb_trn_hit) new_bim_ctr = 2'd2;
    else if (trn_taken) new_bim_ctr = bim_ctr + 2'd1;
    else new_bim_ctr = bim_ctr - 2'd1;
    new_bim = trn_bim_data;
    new_bim[trn_off*2+:2] = new_bim_ctr;

    new_tag = trn_tag_data;
    new_useful = trn_useful;
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin
      new_ctr = trn_taken ? hit_ctr[table_index*3+:3] + 3'd1 : hit_ctr[table_index*3+:3] - 3'd1;
      if (allocate[table_index]) begin
        new_tag[table_index*32+victim[table_index]*SLOT_BITS+:SLOT_BITS] = {
          trn_taken ? 3'd4 : 3'd3, trn_off, trn_tag[table_index*TAG_W+:TAG_W], 1'b1
        };
      end else begin
        new_tag[table_index*32+hit_slot[table_index]*SLOT_BITS+13+:3] = new_ctr;
      end
      if (useful_reset[table_index]) begin
        new_useful[table_index*2+:2] = 2'b00;
      end else begin
        new_useful[table_index*2+hit_slot[table_index]] = !mispredict;
      end
    end
  end

  // Count conditional trainings for the periodic useful-bit clear
  reg [COUNT_W-1:0] count_reg;
  wire count_done = trn_valid && trn_cond && &count_reg;

  always @(posedge clk) begin
    if (!rst_n) count_reg <= {COUNT_W{1'b0}};
    else if (trn_valid && trn_cond) count_reg <= count_reg + 1'b1;
  end

  // Register the new rows
  always @(posedge clk) begin
    if (trn_valid) begin
      hold_bank_reg <= trn_bank;
      hold_bim_row_reg <= trn_bim_row;
      hold_bim_data_reg <= new_bim;
      hold_tag_row_reg <= trn_tag_row;
      hold_tag_data_reg <= new_tag;
      hold_useful_reg <= new_useful;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_bim_change_reg <= 1'b0;
      hold_tag_change_reg <= {TABLES{1'b0}};
      hold_useful_change_reg <= {TABLES{1'b0}};
      hold_clear_reg <= 1'b0;
    end else if (trn_valid) begin
      hold_bim_change_reg <= bim_change;
      hold_tag_change_reg <= tag_change;
      hold_useful_change_reg <= useful_change;
      hold_clear_reg <= count_done;
    end else if (trn_wr) begin
      hold_bim_change_reg <= 1'b0;
      hold_tag_change_reg <= {TABLES{1'b0}};
      hold_useful_change_reg <= {TABLES{1'b0}};
      hold_clear_reg <= 1'b0;
    end
  end

  assign tage_wr_need = hold_bim_change_reg || |hold_tag_change_reg ||
      |hold_useful_change_reg || hold_clear_reg;

  // Show the writes, the walk's included
  assign bim_wr_en = walk ? 2'b11 : bank_write & {2{hold_bim_change_reg}};
  assign bim_wr_row = walk ? {1'b0, walk_row} : hold_bim_row_reg;
  assign bim_wr_data = walk ? 32'd0 : hold_bim_data_reg;
  assign tag_wr_en = walk ? {2 * TABLES{1'b1}} :
      {tag_write & {TABLES{hold_bank_reg}}, tag_write & {TABLES{!hold_bank_reg}}};
  assign tag_wr_row = walk ? {TABLES{walk_row}} : hold_tag_row_reg;
  assign tag_wr_data = walk ? {TABLES * 32{1'b0}} : hold_tag_data_reg;
  assign useful_wr_en = {
    useful_write & {TABLES{hold_bank_reg}}, useful_write & {TABLES{!hold_bank_reg}}
  };
  assign useful_wr_row = hold_tag_row_reg;
  assign useful_wr_data = hold_useful_reg;
  assign useful_clear = write && hold_clear_reg;

endmodule
