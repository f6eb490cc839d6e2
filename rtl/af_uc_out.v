// Micro-op cache output toward the queue

`include "af_defines.vh"

module af_uc_out (
    input wire clk,
    input wire rst_n,

    // Restart bus
    input wire rs_valid,

    // Hit entries of the result cycle, one per lookup
    input wire [                              1:0] hit_valid,
    input wire [2*`AF_UC_ENTRY_UOPS*`AF_UOP_W-1:0] hit_uops,
    input wire [                  2*`AF_OFF_W-1:0] hit_count,
    input wire [              2*`AF_FTQ_PTR_W-1:0] hit_ftq_idx,
    input wire [                   2*`AF_PC_W-1:0] hit_pc,

    // Each hit entry fits in the lanes that the skid's first entry leaves
    output wire [`AF_OFF_W:0] pair_room,
    input  wire [        1:0] hit_fits,

    // Entries held behind the offer
    output wire [2:0] skid_count,

    // Offer toward the queue
    output wire [                       1:0] uc_uq_valid,
    input  wire                              uq_uc_take,
    output wire [       2*`AF_FTQ_PTR_W-1:0] uc_uq_ftq_idx,
    output wire [            2*`AF_PC_W-1:0] uc_uq_pc,
    output wire [          `AF_UC_LANES-1:0] uc_uq_uop_valid,
    output wire [          `AF_UC_LANES-1:0] uc_uq_uop_ent,
    output wire [`AF_UC_LANES*`AF_UOP_W-1:0] uc_uq_uop
);

  localparam UOP_W = `AF_UOP_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam PC_W = `AF_PC_W;
  localparam LANES = `AF_UC_LANES;
  localparam ENTRY_UOPS = `AF_UC_ENTRY_UOPS;
  localparam COUNT_W = `AF_OFF_W;
  localparam DEPTH = 5;
  localparam ENTRY_W = ENTRY_UOPS * UOP_W + COUNT_W + PTR_W + PC_W;

  // Entry fields from the bottom: pc, index, count, micro-ops
  localparam IDX_LSB = PC_W;
  localparam COUNT_LSB = PC_W + PTR_W;
  localparam UOPS_LSB = PC_W + PTR_W + COUNT_W;

  integer i;
  integer j;

  function [2:0] wrap_add;
    input [2:0] ptr;
    input [2:0] step;
    reg [3:0] sum;
    begin
      sum      = {1'b0, ptr} + {1'b0, step};
      wrap_add = sum >= DEPTH ? sum[2:0] - DEPTH[2:0] : sum[2:0];
    end
  endfunction

  // ---------------------------------------------------------------------
  // Arrivals, in lookup order
  // ---------------------------------------------------------------------

  // Fields below the micro-ops, per lookup
  wire [UOPS_LSB-1:0] hit_fields0 = {hit_count[0+:COUNT_W], hit_ftq_idx[0+:PTR_W], hit_pc[0+:PC_W]};
  wire [ENTRY_W-1:0] hit_entry1 = {
    hit_uops[ENTRY_UOPS*UOP_W+:ENTRY_UOPS*UOP_W],
    hit_count[COUNT_W+:COUNT_W],
    hit_ftq_idx[PTR_W+:PTR_W],
    hit_pc[PC_W+:PC_W]
  };

  // The lookup has already put the micro-ops of the first hit in port 0
  wire [ENTRY_W-1:0] arrive0 = {
    hit_uops[0+:ENTRY_UOPS*UOP_W], hit_valid[0] ? hit_fields0 : hit_entry1[0+:UOPS_LSB]
  };
  wire [ENTRY_W-1:0] arrive1 = hit_entry1;
  wire [1:0] arrive_count = {1'b0, hit_valid[0]} + {1'b0, hit_valid[1]};

  // ---------------------------------------------------------------------
  // Skid and offer state
  // ---------------------------------------------------------------------

  reg [DEPTH*ENTRY_W-1:0] skid_reg;
  reg [2:0] skid_head_reg;
  reg [2:0] skid_count_reg;

  reg [1:0] offer_valid_reg;
  reg [2*PTR_W-1:0] offer_idx_reg;
  reg [2*PC_W-1:0] offer_pc_reg;
  reg [LANES-1:0] offer_uop_valid_reg;
  reg [LANES-1:0] offer_ent_reg;
  reg [LANES*UOP_W-1:0] offer_uop_reg;

  reg [DEPTH*ENTRY_W-1:0] skid_next;
  reg [2:0] skid_head_next;
  reg [2:0] skid_count_next;

  reg [1:0] offer_valid_next;
  reg [2*PTR_W-1:0] offer_idx_next;
  reg [2*PC_W-1:0] offer_pc_next;
  reg [LANES-1:0] offer_uop_valid_next;
  reg [LANES-1:0] offer_ent_next;
  reg [LANES*UOP_W-1:0] offer_uop_next;

  // The first two entries of the skid. Slots are picked by compare so that
  // no index passes the last slot.
  reg [ENTRY_W-1:0] skid_first;
  reg [ENTRY_W-1:0] skid_second;
  always @(*) begin
    skid_first  = {ENTRY_W{1'b0}};
    skid_second = {ENTRY_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (skid_head_reg == i[2:0]) begin
        skid_first = skid_reg[i*ENTRY_W+:ENTRY_W];
      end
      if (wrap_add(skid_head_reg, 3'd1) == i[2:0]) begin
        skid_second = skid_reg[i*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // Arrivals join the skid behind its entries, and the offer takes the first
  // one or two of that order. An arrival never pairs with the other arrival
  // of its cycle, so no lane shift waits for a hit count.
  wire offer_free = !offer_valid_reg[0] || uq_uc_take;
  wire [2:0] avail = skid_count_reg + {1'b0, arrive_count};
  wire [ENTRY_W-1:0] lead = skid_count_reg != 3'd0 ? skid_first : arrive0;
  wire [ENTRY_W-1:0] follow = skid_count_reg >= 3'd2 ? skid_second : arrive0;

  // A pair of skid entries is decided from registers alone; a skid entry and
  // an arrival from the arrival's fit, found beside its compare
  wire [COUNT_W:0] skid_uops = {1'b0, skid_first[COUNT_LSB+:COUNT_W]} +
      {1'b0, skid_second[COUNT_LSB+:COUNT_W]};
  wire [PTR_W-1:0] skid_next_idx = skid_first[IDX_LSB+:PTR_W] + 1'b1;
  wire skid_pair = skid_uops <= LANES && skid_second[IDX_LSB+:PTR_W] == skid_next_idx;
  wire arrive_pair = (hit_valid[0] ? hit_fits[0] : hit_fits[1]) &&
      (hit_valid[0] ? hit_ftq_idx[0+:PTR_W] : hit_ftq_idx[PTR_W+:PTR_W]) == skid_next_idx;
  wire pair = skid_count_reg >= 3'd2 ? skid_pair :
      skid_count_reg == 3'd1 && arrive_count != 2'd0 && arrive_pair;

  assign pair_room = LANES[COUNT_W:0] - {1'b0, skid_first[COUNT_LSB+:COUNT_W]};
  wire [1:0] load_count = !offer_free || avail == 3'd0 ? 2'd0 : pair ? 2'd2 : 2'd1;

  // Pack the loaded entries into the lanes. The follower's micro-ops are
  // placed behind a skid entry's count whether or not the pair is taken, and
  // the pair sets only the valid bits, so no late term selects the data.
  wire [COUNT_W-1:0] lead_count = lead[COUNT_LSB+:COUNT_W];
  wire [COUNT_W-1:0] shift = skid_count_reg != 3'd0 ? skid_first[COUNT_LSB+:COUNT_W] :
      ENTRY_UOPS[COUNT_W-1:0];
  wire [COUNT_W-1:0] follow_count = follow[COUNT_LSB+:COUNT_W];

  always @(*) begin
    offer_valid_next     = offer_valid_reg;
    offer_idx_next       = offer_idx_reg;
    offer_pc_next        = offer_pc_reg;
    offer_uop_valid_next = offer_uop_valid_reg;
    offer_ent_next       = offer_ent_reg;
    offer_uop_next       = offer_uop_reg;

    if (offer_free) begin
      offer_valid_next     = load_count == 2'd2 ? 2'b11 : load_count == 2'd1 ? 2'b01 : 2'b00;
      offer_idx_next       = {follow[IDX_LSB+:PTR_W], lead[IDX_LSB+:PTR_W]};
      offer_pc_next        = {follow[0+:PC_W], lead[0+:PC_W]};
      offer_uop_valid_next = {LANES{1'b0}};
      offer_ent_next       = {LANES{1'b0}};
      offer_uop_next       = {LANES * UOP_W{1'b0}};
      for (i = 0; i < ENTRY_UOPS; i = i + 1) begin
        offer_uop_next[i*UOP_W+:UOP_W] = lead[UOPS_LSB+i*UOP_W+:UOP_W];
        if (load_count != 2'd0 && i < lead_count) begin
          offer_uop_valid_next[i] = 1'b1;
        end
      end
      for (i = 0; i < LANES; i = i + 1) begin
        for (j = 0; j < ENTRY_UOPS; j = j + 1) begin
          if (i[COUNT_W:0] == {1'b0, shift} + j[COUNT_W:0]) begin
            offer_uop_next[i*UOP_W+:UOP_W] = follow[UOPS_LSB+j*UOP_W+:UOP_W];
            if (pair && j < follow_count) begin
              offer_uop_valid_next[i] = 1'b1;
              offer_ent_next[i]       = 1'b1;
            end
          end
        end
      end
    end
  end

  // Write the arrivals behind the skid's entries and step over the loaded ones
  wire [2:0] tail = wrap_add(skid_head_reg, skid_count_reg);
  always @(*) begin
    skid_next       = skid_reg;
    skid_head_next  = wrap_add(skid_head_reg, {1'b0, load_count});
    skid_count_next = avail - {1'b0, load_count};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (tail == i[2:0] && arrive_count != 2'd0) begin
        skid_next[i*ENTRY_W+:ENTRY_W] = arrive0;
      end
      if (wrap_add(tail, 3'd1) == i[2:0] && arrive_count == 2'd2) begin
        skid_next[i*ENTRY_W+:ENTRY_W] = arrive1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      skid_head_reg       <= 3'd0;
      skid_count_reg      <= 3'd0;
      offer_valid_reg     <= 2'b00;
      offer_uop_valid_reg <= {LANES{1'b0}};
      offer_ent_reg       <= {LANES{1'b0}};
    end else begin
      skid_head_reg       <= skid_head_next;
      skid_count_reg      <= skid_count_next;
      offer_valid_reg     <= offer_valid_next;
      offer_uop_valid_reg <= offer_uop_valid_next;
      offer_ent_reg       <= offer_ent_next;
    end
  end

  always @(posedge clk) begin
    skid_reg      <= skid_next;
    offer_idx_reg <= offer_idx_next;
    offer_pc_reg  <= offer_pc_next;
    offer_uop_reg <= offer_uop_next;
  end

  assign skid_count      = skid_count_reg;
  assign uc_uq_valid     = offer_valid_reg;
  assign uc_uq_ftq_idx   = offer_idx_reg;
  assign uc_uq_pc        = offer_pc_reg;
  assign uc_uq_uop_valid = offer_uop_valid_reg;
  assign uc_uq_uop_ent   = offer_ent_reg;
  assign uc_uq_uop       = offer_uop_reg;

endmodule
