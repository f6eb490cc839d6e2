// Instruction cache output and skid registers

`include "af_defines.vh"

module af_icache_out (
    input wire clk,
    input wire rst_n,

    // Restart bus and kill
    input wire rs_valid,
    input wire fetch_ic_kill,

    // Block leaving stage 3
    input  wire                      s3_deq,
    input  wire [`AF_BLOCK_BITS-1:0] s3_out_data,
    input  wire [      `AF_PC_W-1:0] s3_out_pc,
    input  wire [     `AF_OFF_W-1:0] s3_out_start,
    input  wire [     `AF_OFF_W-1:0] s3_out_end,
    input  wire [ `AF_FTQ_PTR_W-1:0] s3_out_ftq,
    input  wire                      s3_out_tail,
    input  wire                      s3_out_first,
    input  wire [   `AF_FAULT_W-1:0] s3_out_fault,
    input  wire [  `AF_IC_WAY_W-1:0] s3_out_way,
    input  wire                      s3_out_evicted,
    output wire                      skid_valid,

    // Blocks to predecode
    output wire                      ic_pd_valid,
    input  wire                      pd_ic_ready,
    output wire [`AF_BLOCK_BITS-1:0] ic_pd_data,
    output wire [      `AF_PC_W-1:0] ic_pd_pc,
    output wire [     `AF_OFF_W-1:0] ic_pd_start_off,
    output wire [     `AF_OFF_W-1:0] ic_pd_end_off,
    output wire [ `AF_FTQ_PTR_W-1:0] ic_pd_ftq_idx,
    output wire                      ic_pd_tail,
    output wire                      ic_pd_first,
    output wire [   `AF_FAULT_W-1:0] ic_pd_fault,
    output wire [  `AF_IC_WAY_W-1:0] ic_pd_way,
    output wire                      ic_pd_evicted,

    // Eviction notices
    input wire                    inv_valid,
    input wire [`AF_IC_SET_W-1:0] inv_set,
    input wire [`AF_IC_WAY_W-1:0] inv_way
);

  localparam PC_W = `AF_PC_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam OFF_W = `AF_OFF_W;
  localparam WAY_W = `AF_IC_WAY_W;
  localparam BLK = `AF_BLOCK_BITS;

  // Output register
  reg out_valid_reg;
  reg out_valid_next;
  reg [BLK-1:0] out_data_reg;
  reg [BLK-1:0] out_data_next;
  reg [PC_W-1:0] out_pc_reg;
  reg [PC_W-1:0] out_pc_next;
  reg [OFF_W-1:0] out_start_reg;
  reg [OFF_W-1:0] out_start_next;
  reg [OFF_W-1:0] out_end_reg;
  reg [OFF_W-1:0] out_end_next;
  reg [PTR_W-1:0] out_ftq_reg;
  reg [PTR_W-1:0] out_ftq_next;
  reg out_tail_reg;
  reg out_tail_next;
  reg out_first_reg;
  reg out_first_next;
  reg [`AF_FAULT_W-1:0] out_fault_reg;
  reg [`AF_FAULT_W-1:0] out_fault_next;
  reg [WAY_W-1:0] out_way_reg;
  reg [WAY_W-1:0] out_way_next;

  // Skid register behind the output register
  reg skid_valid_reg;
  reg skid_valid_next;
  reg [BLK-1:0] skid_data_reg;
  reg [BLK-1:0] skid_data_next;
  reg [PC_W-1:0] skid_pc_reg;
  reg [PC_W-1:0] skid_pc_next;
  reg [OFF_W-1:0] skid_start_reg;
  reg [OFF_W-1:0] skid_start_next;
  reg [OFF_W-1:0] skid_end_reg;
  reg [OFF_W-1:0] skid_end_next;
  reg [PTR_W-1:0] skid_ftq_reg;
  reg [PTR_W-1:0] skid_ftq_next;
  reg skid_tail_reg;
  reg skid_tail_next;
  reg skid_first_reg;
  reg skid_first_next;
  reg [`AF_FAULT_W-1:0] skid_fault_reg;
  reg [`AF_FAULT_W-1:0] skid_fault_next;
  reg [WAY_W-1:0] skid_way_reg;
  reg [WAY_W-1:0] skid_way_next;

  // Mark a held block whose line an eviction notice names
  reg out_evicted_reg;
  reg out_evicted_next;
  reg skid_evicted_reg;
  reg skid_evicted_next;
  wire out_evicted = out_evicted_reg |
      (inv_valid & (out_pc_reg[6+:`AF_IC_SET_W] == inv_set) & (out_way_reg == inv_way));
  wire skid_evicted = skid_evicted_reg |
      (inv_valid & (skid_pc_reg[6+:`AF_IC_SET_W] == inv_set) & (skid_way_reg == inv_way));

  // The output register takes new content when it is empty, taken or dropped
  // A kill drops the first entry's blocks
  wire out_kill = fetch_ic_kill & out_first_reg;
  wire skid_kill = fetch_ic_kill & skid_first_reg;
  wire out_take = ~out_valid_reg | pd_ic_ready | out_kill;

  always @* begin
    out_valid_next    = out_valid_reg;
    out_data_next     = out_data_reg;
    out_pc_next       = out_pc_reg;
    out_start_next    = out_start_reg;
    out_end_next      = out_end_reg;
    out_ftq_next      = out_ftq_reg;
    out_tail_next     = out_tail_reg;
    out_first_next    = out_first_reg;
    out_fault_next    = out_fault_reg;
    out_way_next      = out_way_reg;
    skid_valid_next   = skid_valid_reg;
    skid_data_next    = skid_data_reg;
    skid_pc_next      = skid_pc_reg;
    skid_start_next   = skid_start_reg;
    skid_end_next     = skid_end_reg;
    skid_ftq_next     = skid_ftq_reg;
    skid_tail_next    = skid_tail_reg;
    skid_first_next   = skid_first_reg;
    skid_fault_next   = skid_fault_reg;
    skid_way_next     = skid_way_reg;
    out_evicted_next  = out_evicted;
    skid_evicted_next = skid_evicted;

    if (skid_valid_reg) begin
      // Move the skid block up
      if (out_take) begin
        out_valid_next   = ~skid_kill;
        out_data_next    = skid_data_reg;
        out_pc_next      = skid_pc_reg;
        out_start_next   = skid_start_reg;
        out_end_next     = skid_end_reg;
        out_ftq_next     = skid_ftq_reg;
        out_tail_next    = skid_tail_reg;
        out_first_next   = skid_first_reg;
        out_fault_next   = skid_fault_reg;
        out_way_next     = skid_way_reg;
        out_evicted_next = skid_evicted;
        skid_valid_next  = 1'b0;
      end else if (skid_kill) begin
        skid_valid_next = 1'b0;
      end
    end else begin
      // Load stage 3 into the output register, else into the skid register
      if (out_take) begin
        out_valid_next = 1'b0;
      end
      if (s3_deq && out_take) begin
        out_valid_next = 1'b1;
        out_data_next  = s3_out_data;
        out_pc_next    = s3_out_pc;
        out_start_next = s3_out_start;
        out_end_next   = s3_out_end;
        out_ftq_next   = s3_out_ftq;
        out_tail_next  = s3_out_tail;
        out_first_next = s3_out_first;
        out_fault_next = s3_out_fault;
        out_way_next   = s3_out_way;
        out_evicted_next = s3_out_evicted;
      end
      if (s3_deq && !out_take) begin
        skid_valid_next = 1'b1;
        skid_data_next  = s3_out_data;
        skid_pc_next    = s3_out_pc;
        skid_start_next = s3_out_start;
        skid_end_next   = s3_out_end;
        skid_ftq_next   = s3_out_ftq;
        skid_tail_next  = s3_out_tail;
        skid_first_next = s3_out_first;
        skid_fault_next = s3_out_fault;
        skid_way_next   = s3_out_way;
        skid_evicted_next = s3_out_evicted;
      end
    end

    if (rs_valid) begin
      out_valid_next  = 1'b0;
      skid_valid_next = 1'b0;
    end
  end

  // Gate the valid with reset, because the register clears only at the edge
  assign ic_pd_valid     = rst_n & out_valid_reg;
  assign ic_pd_data      = out_data_reg;
  assign ic_pd_pc        = out_pc_reg;
  assign ic_pd_start_off = out_start_reg;
  assign ic_pd_end_off   = out_end_reg;
  assign ic_pd_ftq_idx   = out_ftq_reg;
  assign ic_pd_tail      = out_tail_reg;
  assign ic_pd_first     = out_first_reg;
  assign ic_pd_fault     = out_fault_reg;
  assign ic_pd_way       = out_way_reg;
  assign ic_pd_evicted   = out_evicted;
  assign skid_valid      = skid_valid_reg;

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_ftq_reg    <= {PTR_W{1'b0}};
      out_fault_reg  <= `AF_FAULT_NONE;
      skid_valid_reg <= 1'b0;
      skid_ftq_reg   <= {PTR_W{1'b0}};
      skid_fault_reg <= `AF_FAULT_NONE;
    end else begin
      out_valid_reg  <= out_valid_next;
      out_ftq_reg    <= out_ftq_next;
      out_fault_reg  <= out_fault_next;
      skid_valid_reg <= skid_valid_next;
      skid_ftq_reg   <= skid_ftq_next;
      skid_fault_reg <= skid_fault_next;
    end
  end

  // Datapath registers without reset
  always @(posedge clk) begin
    out_data_reg  <= out_data_next;
    out_pc_reg    <= out_pc_next;
    out_start_reg <= out_start_next;
    out_end_reg   <= out_end_next;
    out_tail_reg  <= out_tail_next;
    out_first_reg <= out_first_next;
    out_way_reg   <= out_way_next;
    out_evicted_reg <= out_evicted_next;
    skid_data_reg  <= skid_data_next;
    skid_pc_reg    <= skid_pc_next;
    skid_start_reg <= skid_start_next;
    skid_end_reg   <= skid_end_next;
    skid_tail_reg  <= skid_tail_next;
    skid_first_reg <= skid_first_next;
    skid_way_reg   <= skid_way_next;
    skid_evicted_reg <= skid_evicted_next;
  end

endmodule
