// Micro-op queue lane control

`include "af_defines.vh"

module af_uop_queue_lanes #(
    parameter LANES = 2 * `AF_DEC_LANES
) (
    input  wire [          LANES-1:0] lane_valid,
    input  wire [LANES*`AF_UOP_W-1:0] lane_uop,
    input  wire [          LANES-1:0] lane_ent,
    input  wire [LANES*`AF_OFF_W-1:0] lane_end_off,
    input  wire [          LANES-1:0] lane_taken,
    output wire [          LANES-1:0] keep_align,
    output wire [          LANES-1:0] keep_last,
    output wire [          LANES-1:0] keep_taken,
    output wire                       keep_exc,
    output wire                       first_keep_exc,
    output reg  [          LANES-1:0] lane_end,
    output reg  [          LANES-1:0] last_lane,
    output reg  [          LANES-1:0] first_last_lane,
    output reg  [      `AF_OFF_W-1:0] last_pc_off,
    output reg  [                2:0] last_hw_len,
    output reg                        last_ent,
    output reg  [      `AF_OFF_W-1:0] first_last_pc_off,
    output reg  [                2:0] first_last_hw_len,
    output reg  [      `AF_OFF_W-1:0] pair_pc_off,
    output reg  [                2:0] pair_hw_len
);

  localparam UOP_W = `AF_UOP_W;
  localparam OFF_W = `AF_OFF_W;
  localparam EXC_W = `AF_EXC_W;

  integer                   lane;

  // Split the lanes into the fields alignment needs
  reg     [LANES*OFF_W-1:0] lane_pc_off;
  reg     [    LANES*3-1:0] lane_hw_len;
  reg     [      LANES-1:0] lane_last;
  reg     [LANES*EXC_W-1:0] lane_exc;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      UOP_W-1:0] uop;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      uop                            = lane_uop[lane*UOP_W+:UOP_W];
      lane_pc_off[lane*OFF_W+:OFF_W] = uop[`AF_UOP_PCOFF];
      lane_hw_len[lane*3+:3]         = uop[`AF_UOP_HWLEN];
      lane_last[lane]                = uop[`AF_UOP_LAST];
      lane_exc[lane*EXC_W+:EXC_W]    = uop[`AF_UOP_EXC];
    end
  end

  // Trim each entry to its current range
  wire [LANES-1:0] exc_align;

  af_uop_queue_align #(
      .LANES(LANES)
  ) u_align (
      .lane_valid  (lane_valid),
      .lane_pc_off (lane_pc_off),
      .lane_hw_len (lane_hw_len),
      .lane_last   (lane_last),
      .lane_exc    (lane_exc),
      .lane_end_off(lane_end_off),
      .lane_taken  (lane_taken),
      .keep        (keep_align),
      .keep_last   (keep_last),
      .keep_taken  (keep_taken),
      .keep_exc    (exc_align)
  );

  // Work out every result for the whole pair and for entry 0 alone, so the
  // late pair check only picks between them
  wire [LANES-1:0] first_keep = keep_align & ~lane_ent;
  assign keep_exc       = |exc_align;
  assign first_keep_exc = |(exc_align & ~lane_ent);

  // Mark the lanes that end their entry, apart from the keep mask
  reg [OFF_W:0] reach;
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      reach          = {1'b0, lane_pc_off[lane*OFF_W+:OFF_W]} + {{(OFF_W - 2) {1'b0}}, lane_hw_len[lane*3+:3]};
      lane_end[lane] = lane_last[lane] && (reach > {1'b0, lane_end_off[lane*OFF_W+:OFF_W]});
    end
  end

  // Find the last kept micro-op, of the pair and of entry 0, and the last
  // micro-op of entry 0
  reg [LANES-1:0] last_lane0;
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane == LANES - 1) begin
        last_lane[lane]       = keep_align[lane];
        first_last_lane[lane] = first_keep[lane];
        last_lane0[lane]      = lane_valid[lane] && !lane_ent[lane];
      end else begin
        last_lane[lane] = keep_align[lane] && !keep_align[lane+1];
        first_last_lane[lane] = first_keep[lane] && !first_keep[lane+1];
        last_lane0[lane]      = lane_valid[lane] && !lane_ent[lane] && (lane_ent[lane+1] || !lane_valid[lane+1]);
      end
    end
  end

  // Read the fields of the last kept lanes. Alignment keeps a prefix of the
  // lanes, so each last lane is one-hot or zero.
  always @* begin
    last_pc_off       = {OFF_W{1'b0}};
    last_hw_len       = 3'd0;
    last_ent          = 1'b0;
    first_last_pc_off = {OFF_W{1'b0}};
    first_last_hw_len = 3'd0;
    pair_pc_off       = {OFF_W{1'b0}};
    pair_hw_len       = 3'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      last_pc_off = last_pc_off | ({OFF_W{last_lane[lane]}} & lane_pc_off[lane*OFF_W+:OFF_W]);
      last_hw_len = last_hw_len | ({3{last_lane[lane]}} & lane_hw_len[lane*3+:3]);
      last_ent = last_ent | (last_lane[lane] && lane_ent[lane]);
      first_last_pc_off = first_last_pc_off | ({OFF_W{first_last_lane[lane]}} & lane_pc_off[lane*OFF_W+:OFF_W]);
      first_last_hw_len = first_last_hw_len | ({3{first_last_lane[lane]}} & lane_hw_len[lane*3+:3]);
      pair_pc_off = pair_pc_off | ({OFF_W{last_lane0[lane]}} & lane_pc_off[lane*OFF_W+:OFF_W]);
      pair_hw_len = pair_hw_len | ({3{last_lane0[lane]}} & lane_hw_len[lane*3+:3]);
    end
  end

endmodule
