// Micro-op cache compare and way select

`include "af_defines.vh"

module af_uc_lookup #(
    parameter DATA_W = 768
) (
    // Lookups in their result cycle
    input wire                      lk_first_valid,
    input wire [    2*`AF_PC_W-1:0] lk_pc,
    input wire [   2*`AF_OFF_W-1:0] lk_end,
    input wire [2*`AF_BLOCK_HW-1:0] lk_end_hot,
    input wire [2*`AF_BLOCK_HW-1:0] lk_end_le,
    input wire [               1:0] lk_priv,
    input wire                      lk_follow,

    // Tags, data and valid bits of the set of each lookup
    input wire [2*`AF_UC_WAYS*`AF_UC_TAG_W-1:0] tag_rd_data,
    input wire [      2*`AF_UC_WAYS*DATA_W-1:0] data_rd_data,
    input wire [             2*`AF_UC_WAYS-1:0] lk_row_valid,

    // Lanes that the output's first waiting entry leaves
    input wire [`AF_OFF_W:0] pair_room,

    // Results, lookup 1 after the spill rule. The micro-ops of port 0 are
    // those of the first hit, which the output takes first.
    output wire [                              1:0] hit,
    output wire [                              1:0] spill,
    output wire [               2*`AF_UC_WAY_W-1:0] hit_first,
    output wire [               2*`AF_UC_WAY_W-1:0] hit_second,
    output wire [                              1:0] hit_two,
    output wire [                              1:0] hit_fits,
    output wire [                  2*`AF_OFF_W-1:0] hit_count,
    output wire [2*`AF_UC_ENTRY_UOPS*`AF_UOP_W-1:0] hit_uops,
    output wire [                   2*`AF_PC_W-1:0] lk_key_pc
);

  localparam PC_W = `AF_PC_W;
  localparam UOP_W = `AF_UOP_W;
  localparam WAYS = `AF_UC_WAYS;
  localparam WAY_W = `AF_UC_WAY_W;
  localparam TAG_W = `AF_UC_TAG_W;
  localparam OFF_W = `AF_OFF_W;
  localparam HW = `AF_BLOCK_HW;
  localparam WAY_UOPS = `AF_UC_WAY_UOPS;
  localparam ENTRY_UOPS = `AF_UC_ENTRY_UOPS;

  // Tag row fields
  localparam ADDR_W = 28;
  localparam TAG_START = 28;
  localparam TAG_END = 32;
  localparam TAG_SPILL = 36;
  localparam TAG_PRIV = 37;
  localparam TAG_TWO = 43;
  localparam TAG_SECOND = 44;

  // Data row fields
  localparam DATA_CUT = WAY_UOPS * UOP_W;
  localparam DATA_UPTO = DATA_CUT + HW;

  integer compare;
  integer port;
  integer bank;
  integer way;
  integer slot;

  // Compares: lookup 0, lookup 1, and lookup 1 with key start 1. Each one
  // compares the ways of both banks and keeps only its own bank, so the bank
  // bit never selects the wide rows ahead of the compare.
  localparam COMPARES = 3;
  localparam SLOTS = 2 * WAYS;

  reg [COMPARES*SLOTS-1:0] entry_match;
  reg [COMPARES*SLOTS-1:0] second_match;
  reg [COMPARES*SLOTS*OFF_W-1:0] slot_count;
  reg [COMPARES*SLOTS-1:0] slot_fits;
  reg [COMPARES-1:0] cmp_hit;
  reg [COMPARES-1:0] cmp_spill;

  reg [TAG_W-1:0] tag_row;
  reg [DATA_W-1:0] data_row;
  reg [OFF_W-1:0] req_end;
  reg [HW-1:0] req_hot;
  reg [HW-1:0] req_le;
  reg [OFF_W-1:0] key_start;
  reg [HW-1:0] cut_row;
  reg key_match;

  always @(*) begin
    for (compare = 0; compare < COMPARES; compare = compare + 1) begin
      port = compare == 0 ? 0 : 1;
      req_end = lk_end[port*OFF_W+:OFF_W];
      req_hot = lk_end_hot[port*HW+:HW];
      req_le = lk_end_le[port*HW+:HW];
      key_start = compare == 2 ? 4'd1 : lk_pc[port*PC_W+1+:OFF_W];
      cmp_hit[compare] = 1'b0;
      cmp_spill[compare] = 1'b0;

      // Match the key; the first way also checks priv, end and the cut
      for (bank = 0; bank < 2; bank = bank + 1) begin
        for (way = 0; way < WAYS; way = way + 1) begin
          slot = bank * WAYS + way;
          tag_row = tag_rd_data[slot*TAG_W+:TAG_W];
          data_row = data_rd_data[slot*DATA_W+:DATA_W];
          cut_row = data_row[DATA_CUT+:HW];
          key_match = lk_pc[port*PC_W+5] == bank[0] && lk_row_valid[port*WAYS+way] &&
              tag_row[0+:ADDR_W] == lk_pc[port*PC_W+11+:ADDR_W] &&
              tag_row[TAG_START+:OFF_W] == key_start;
          entry_match[compare*SLOTS+slot] = key_match && !tag_row[TAG_SECOND] &&
              tag_row[TAG_PRIV+:2] == lk_priv && req_le[tag_row[TAG_END+:OFF_W]] &&
              (cut_row & req_hot) == {HW{1'b0}};
          second_match[compare*SLOTS+slot] = key_match && tag_row[TAG_SECOND];
          slot_count[(compare*SLOTS+slot)*OFF_W+:OFF_W] = data_row[DATA_UPTO+req_end*OFF_W+:OFF_W];
          slot_fits[compare*SLOTS+slot] =
              {1'b0, data_row[DATA_UPTO+req_end*OFF_W+:OFF_W]} <= pair_room;
          if (entry_match[compare*SLOTS+slot] && tag_row[TAG_SPILL] && req_hot[HW-1]) begin
            cmp_spill[compare] = 1'b1;
          end
        end
      end
      cmp_hit[compare] = entry_match[compare*SLOTS+:SLOTS] != {SLOTS{1'b0}};
    end
  end

  // Lookup 1 continues a spilling lookup 0 at key start 1. The choice is
  // made on the narrow match vectors, ahead of the row select.
  wire follow_spill = lk_follow && lk_first_valid && cmp_hit[0] && cmp_spill[0];
  wire [SLOTS-1:0] first_one = follow_spill ? entry_match[2*SLOTS+:SLOTS] :
      entry_match[SLOTS+:SLOTS];
  wire [SLOTS-1:0] second_one = follow_spill ? second_match[2*SLOTS+:SLOTS] :
      second_match[SLOTS+:SLOTS];
  wire [SLOTS*OFF_W-1:0] count_one = follow_spill ? slot_count[2*SLOTS*OFF_W+:SLOTS*OFF_W] :
      slot_count[SLOTS*OFF_W+:SLOTS*OFF_W];
  wire [SLOTS-1:0] fits_one = follow_spill ? slot_fits[2*SLOTS+:SLOTS] : slot_fits[SLOTS+:SLOTS];
  wire hit_zero = cmp_hit[0];
  wire hit_one = follow_spill ? cmp_hit[2] : cmp_hit[1];

  // The output's first arrival is lookup 0 when it hits, else lookup 1. Its
  // micro-ops are selected here by that choice, on the match vectors.
  wire lead_zero = lk_first_valid && hit_zero;
  wire [SLOTS-1:0] first_lead = lead_zero ? entry_match[0+:SLOTS] : first_one;
  wire [SLOTS-1:0] second_lead = lead_zero ? second_match[0+:SLOTS] : second_one;

  // Select rows by one-hot match over both banks
  reg [TAG_W-1:0] tag_zero;
  reg [TAG_W-1:0] tag_one;
  reg [ENTRY_UOPS*UOP_W-1:0] uops_lead;
  reg [ENTRY_UOPS*UOP_W-1:0] uops_one;
  reg [OFF_W-1:0] count_zero_sel;
  reg [OFF_W-1:0] count_one_sel;
  reg fits_zero_sel;
  reg fits_one_sel;
  reg [WAY_W-1:0] first_way_zero;
  reg [WAY_W-1:0] first_way_one;
  reg [WAY_W-1:0] second_way_zero;
  reg [WAY_W-1:0] second_way_one;

  always @(*) begin
    tag_zero = {TAG_W{1'b0}};
    tag_one = {TAG_W{1'b0}};
    uops_lead = {ENTRY_UOPS * UOP_W{1'b0}};
    uops_one = {ENTRY_UOPS * UOP_W{1'b0}};
    count_zero_sel = {OFF_W{1'b0}};
    count_one_sel = {OFF_W{1'b0}};
    fits_zero_sel = 1'b0;
    fits_one_sel = 1'b0;
    first_way_zero = {WAY_W{1'b0}};
    first_way_one = {WAY_W{1'b0}};
    second_way_zero = {WAY_W{1'b0}};
    second_way_one = {WAY_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (entry_match[slot]) begin
        tag_zero = tag_zero | tag_rd_data[slot*TAG_W+:TAG_W];
        count_zero_sel = count_zero_sel | slot_count[slot*OFF_W+:OFF_W];
        fits_zero_sel = fits_zero_sel | slot_fits[slot];
        first_way_zero = first_way_zero | slot[WAY_W-1:0];
      end
      if (second_match[slot]) begin
        second_way_zero = second_way_zero | slot[WAY_W-1:0];
      end
      if (first_one[slot]) begin
        tag_one = tag_one | tag_rd_data[slot*TAG_W+:TAG_W];
        count_one_sel = count_one_sel | count_one[slot*OFF_W+:OFF_W];
        fits_one_sel = fits_one_sel | fits_one[slot];
        first_way_one = first_way_one | slot[WAY_W-1:0];
        uops_one[0+:WAY_UOPS*UOP_W] = uops_one[0+:WAY_UOPS*UOP_W] |
            data_rd_data[slot*DATA_W+:WAY_UOPS*UOP_W];
      end
      if (second_one[slot]) begin
        second_way_one = second_way_one | slot[WAY_W-1:0];
        uops_one[WAY_UOPS*UOP_W+:WAY_UOPS*UOP_W] = uops_one[WAY_UOPS*UOP_W+:WAY_UOPS*UOP_W] |
            data_rd_data[slot*DATA_W+:WAY_UOPS*UOP_W];
      end
      if (first_lead[slot]) begin
        uops_lead[0+:WAY_UOPS*UOP_W] = uops_lead[0+:WAY_UOPS*UOP_W] |
            data_rd_data[slot*DATA_W+:WAY_UOPS*UOP_W];
      end
      if (second_lead[slot]) begin
        uops_lead[WAY_UOPS*UOP_W+:WAY_UOPS*UOP_W] = uops_lead[WAY_UOPS*UOP_W+:WAY_UOPS*UOP_W] |
            data_rd_data[slot*DATA_W+:WAY_UOPS*UOP_W];
      end
    end
  end

  assign hit = {hit_one, hit_zero};
  assign spill = {follow_spill ? cmp_spill[2] : cmp_spill[1], cmp_spill[0]};
  assign hit_two = {tag_one[TAG_TWO], tag_zero[TAG_TWO]};
  assign hit_fits = {fits_one_sel, fits_zero_sel};
  assign hit_first = {first_way_one, first_way_zero};
  assign hit_second = {second_way_one, second_way_zero};
  assign hit_count = {count_one_sel, count_zero_sel};
  assign hit_uops = {uops_one, uops_lead};
  assign lk_key_pc = {
    lk_pc[2*PC_W-1:PC_W+5], follow_spill ? 4'd1 : lk_pc[PC_W+1+:OFF_W], 1'b0, lk_pc[0+:PC_W]
  };

endmodule
