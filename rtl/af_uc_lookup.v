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

    // Results, lookup 1 after the spill rule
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
  integer way;

  function [WAY_W-1:0] encode;
    input [WAYS-1:0] onehot;
    integer i;
    begin
      encode = {WAY_W{1'b0}};
      for (i = 0; i < WAYS; i = i + 1) begin
        if (onehot[i]) begin
          encode = encode | i[WAY_W-1:0];
        end
      end
    end
  endfunction

  // Compares: lookup 0, lookup 1, and lookup 1 with key start 1
  localparam COMPARES = 3;

  reg [COMPARES-1:0] cmp_hit;
  reg [COMPARES-1:0] cmp_spill;
  reg [COMPARES*WAY_W-1:0] cmp_first;
  reg [COMPARES*WAY_W-1:0] cmp_second;
  reg [COMPARES-1:0] cmp_two;
  reg [COMPARES*OFF_W-1:0] cmp_count;
  reg [COMPARES-1:0] cmp_fits;
  reg [WAYS-1:0] way_fits;
  reg [COMPARES*ENTRY_UOPS*UOP_W-1:0] cmp_uops;

  reg [WAYS*TAG_W-1:0] rd_tags;
  reg [WAYS*DATA_W-1:0] rd_data;
  reg [WAYS-1:0] rd_valid;
  reg [WAYS-1:0] entry_match;
  reg [WAYS-1:0] second_match;
  reg [TAG_W-1:0] tag_row;
  reg [DATA_W-1:0] first_row;
  reg [DATA_W-1:0] second_row;
  reg [OFF_W-1:0] req_end;
  reg [HW-1:0] req_hot;
  reg [HW-1:0] req_le;
  reg [OFF_W-1:0] key_start;
  reg [HW-1:0] cut_row;
  reg bank;

  always @(*) begin
    for (compare = 0; compare < COMPARES; compare = compare + 1) begin
      port      = compare == 0 ? 0 : 1;
      bank      = lk_pc[port*PC_W+5];
      req_end   = lk_end[port*OFF_W+:OFF_W];
      req_hot   = lk_end_hot[port*HW+:HW];
      req_le    = lk_end_le[port*HW+:HW];
      key_start = compare == 2 ? 4'd1 : lk_pc[port*PC_W+1+:OFF_W];
      rd_tags   = tag_rd_data[bank*WAYS*TAG_W+:WAYS*TAG_W];
      rd_data   = data_rd_data[bank*WAYS*DATA_W+:WAYS*DATA_W];
      rd_valid  = lk_row_valid[port*WAYS+:WAYS];

      // Match the key; the first way also checks priv, end and the cut
      for (way = 0; way < WAYS; way = way + 1) begin
        tag_row = rd_tags[way*TAG_W+:TAG_W];
        cut_row = rd_data[way*DATA_W+DATA_CUT+:HW];
        second_match[way] = rd_valid[way] &&
            tag_row[0+:ADDR_W] == lk_pc[port*PC_W+11+:ADDR_W] &&
            tag_row[TAG_START+:OFF_W] == key_start;
        entry_match[way] = second_match[way] && !tag_row[TAG_SECOND] &&
            tag_row[TAG_PRIV+:2] == lk_priv &&
            req_le[tag_row[TAG_END+:OFF_W]] &&
            (cut_row & req_hot) == {HW{1'b0}};
        second_match[way] = second_match[way] && tag_row[TAG_SECOND];
        way_fits[way] = {1'b0, rd_data[way*DATA_W+DATA_UPTO+req_end*OFF_W+:OFF_W]} <= pair_room;
      end

      // Select both ways of the hit entry
      first_row  = {DATA_W{1'b0}};
      second_row = {DATA_W{1'b0}};
      tag_row    = {TAG_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        if (entry_match[way]) begin
          first_row = first_row | rd_data[way*DATA_W+:DATA_W];
          tag_row   = tag_row | rd_tags[way*TAG_W+:TAG_W];
        end
        if (second_match[way]) begin
          second_row = second_row | rd_data[way*DATA_W+:DATA_W];
        end
      end

      cmp_hit[compare] = entry_match != {WAYS{1'b0}};
      cmp_fits[compare] = (entry_match & way_fits) != {WAYS{1'b0}};
      cmp_spill[compare] = tag_row[TAG_SPILL] && req_hot[HW-1];
      cmp_first[compare*WAY_W+:WAY_W] = encode(entry_match);
      cmp_second[compare*WAY_W+:WAY_W] = encode(second_match);
      cmp_two[compare] = tag_row[TAG_TWO];
      cmp_count[compare*OFF_W+:OFF_W] = first_row[DATA_UPTO+req_end*OFF_W+:OFF_W];
      cmp_uops[compare*ENTRY_UOPS*UOP_W+:ENTRY_UOPS*UOP_W] = {
        second_row[0+:WAY_UOPS*UOP_W], first_row[0+:WAY_UOPS*UOP_W]
      };
    end
  end

  // Lookup 1 continues a spilling lookup 0 at key start 1
  wire follow_spill = lk_follow && lk_first_valid && cmp_hit[0] && cmp_spill[0];
  assign hit = {follow_spill ? cmp_hit[2] : cmp_hit[1], cmp_hit[0]};
  assign spill = {follow_spill ? cmp_spill[2] : cmp_spill[1], cmp_spill[0]};
  assign hit_two = {follow_spill ? cmp_two[2] : cmp_two[1], cmp_two[0]};
  assign hit_fits = {follow_spill ? cmp_fits[2] : cmp_fits[1], cmp_fits[0]};
  assign hit_first = {
    follow_spill ? cmp_first[2*WAY_W+:WAY_W] : cmp_first[WAY_W+:WAY_W], cmp_first[0+:WAY_W]
  };
  assign hit_second = {
    follow_spill ? cmp_second[2*WAY_W+:WAY_W] : cmp_second[WAY_W+:WAY_W], cmp_second[0+:WAY_W]
  };
  assign hit_count = {
    follow_spill ? cmp_count[2*OFF_W+:OFF_W] : cmp_count[OFF_W+:OFF_W], cmp_count[0+:OFF_W]
  };
  assign hit_uops = {
    follow_spill ? cmp_uops[2*ENTRY_UOPS*UOP_W+:ENTRY_UOPS*UOP_W] : cmp_uops[ENTRY_UOPS*UOP_W+:ENTRY_UOPS*UOP_W],
    cmp_uops[0+:ENTRY_UOPS*UOP_W]
  };
  assign lk_key_pc = {
    lk_pc[2*PC_W-1:PC_W+5], follow_spill ? 4'd1 : lk_pc[PC_W+1+:OFF_W], 1'b0, lk_pc[0+:PC_W]
  };


endmodule
