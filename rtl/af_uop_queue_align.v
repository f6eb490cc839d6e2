// Micro-op queue alignment

`include "af_defines.vh"

module af_uop_queue_align #(
    parameter LANES = `AF_DEC_LANES
) (
    input  wire [          LANES-1:0] lane_valid,
    input  wire [LANES*`AF_OFF_W-1:0] lane_pc_off,
    input  wire [        LANES*3-1:0] lane_hw_len,
    input  wire [          LANES-1:0] lane_last,
    input  wire [LANES*`AF_EXC_W-1:0] lane_exc,
    input  wire [LANES*`AF_OFF_W-1:0] lane_end_off,
    input  wire [          LANES-1:0] lane_taken,
    output reg  [          LANES-1:0] keep,
    output reg  [          LANES-1:0] keep_last,
    output reg  [          LANES-1:0] keep_taken,
    output reg  [          LANES-1:0] keep_exc
);

  localparam OFF_W = `AF_OFF_W;
  localparam EXC_W = `AF_EXC_W;

  reg     [OFF_W-1:0] pc_off;
  reg     [      2:0] hw_len;
  reg     [  OFF_W:0] next_off;
  reg     [OFF_W-1:0] end_off;
  reg                 taken;
  reg                 in_range;
  reg                 faulted;
  reg                 exc;
  integer             lane;

  always @* begin
    keep       = {LANES{1'b0}};
    keep_last  = {LANES{1'b0}};
    keep_taken = {LANES{1'b0}};
    keep_exc   = {LANES{1'b0}};
    faulted    = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pc_off           = lane_pc_off[lane*OFF_W+:OFF_W];
      hw_len           = lane_hw_len[lane*3+:3];
      end_off          = lane_end_off[lane*OFF_W+:OFF_W];
      taken            = lane_taken[lane];
      next_off         = {1'b0, pc_off} + {{(OFF_W - 2) {1'b0}}, hw_len};
      in_range         = lane_valid[lane] && (pc_off <= end_off);
      exc              = |lane_exc[lane*EXC_W+:EXC_W];

      // Keep up to the entry end, and nothing after a kept exception
      keep[lane]       = in_range && !faulted;
      keep_last[lane]  = keep[lane] && lane_last[lane] && (next_off > {1'b0, end_off});
      keep_taken[lane] = keep_last[lane] && taken;
      keep_exc[lane]   = keep[lane] && exc;
      if (keep_exc[lane]) begin
        faulted = 1'b1;
      end
    end
  end

endmodule
