// Micro-op queue storage

`include "af_defines.vh"

module af_uop_queue_store #(
    parameter SLOT_W   = `AF_UOP_W,
    parameter WIN_LSB  = 0,
    parameter WIN_W    = 1,
    parameter WR_LANES = 2 * `AF_DEC_LANES
) (
    input  wire                             clk,
    input  wire [             WR_LANES-1:0] wr_lane_valid,
    input  wire [                      2:0] wr_bank,
    input  wire [                      2:0] wr_row,
    input  wire [      WR_LANES*SLOT_W-1:0] wr_data,
    input  wire [                      2:0] rd_bank,
    input  wire [                      2:0] rd_row,
    output reg  [ `AF_DEC_LANES*SLOT_W-1:0] rd_data,
    output reg  [2*`AF_DEC_LANES*WIN_W-1:0] span_data
);

  localparam LANES = `AF_DEC_LANES;
  localparam ROWS = `AF_UQ_DEPTH / `AF_DEC_LANES;
  localparam [2:0] LAST_ROW = ROWS[2:0] - 3'd1;

  wire [2:0] wr_row_next = (wr_row == LAST_ROW) ? 3'd0 : wr_row + 3'd1;
  wire [2:0] rd_row_next = (rd_row == LAST_ROW) ? 3'd0 : rd_row + 3'd1;

  wire [LANES*SLOT_W-1:0] bank_rd_data;
  wire [LANES*WIN_W-1:0] bank_span_low;
  wire [LANES*WIN_W-1:0] bank_span_high;

  // Slot s sits in bank s mod 8, row s / 8. Eight consecutive slots touch
  // every bank once, so each lane needs a six-way read and an eight-way
  // rotate instead of a 48-way mux. A write of sixteen lanes touches every
  // bank twice, in two rows, so each bank then has a low and a high write
  // port.
  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      localparam [2:0] BANK_ID = bank;

      reg  [SLOT_W-1:0] mem                                                  [0:ROWS-1];

      // Banks below the start bank hold the lanes that wrapped to the next row
      wire [       2:0] wr_lane = BANK_ID - wr_bank;
      wire [       2:0] rd_lane = BANK_ID - rd_bank;
      wire [       2:0] row_w = (wr_lane > ~wr_bank) ? wr_row_next : wr_row;
      wire [       2:0] row_r = (rd_lane > ~rd_bank) ? rd_row_next : rd_row;
      wire [       2:0] row_s = (row_r == LAST_ROW) ? 3'd0 : row_r + 3'd1;
      wire [       2:0] row_high = (row_w == LAST_ROW) ? 3'd0 : row_w + 3'd1;
      wire              low_valid;
      wire [SLOT_W-1:0] low_data;
      wire              high_valid;
      wire [SLOT_W-1:0] high_data;

      // Pick the low lane, and the high lane when a write can reach it
      if (WR_LANES > LANES) begin : g_high
        wire [3:0] low_lane = {1'b0, wr_lane};
        wire [3:0] high_lane = {1'b1, wr_lane};
        assign low_valid  = wr_lane_valid[low_lane];
        assign low_data   = wr_data[low_lane*SLOT_W+:SLOT_W];
        assign high_valid = wr_lane_valid[high_lane];
        assign high_data  = wr_data[high_lane*SLOT_W+:SLOT_W];
      end else begin : g_low_only
        assign low_valid  = wr_lane_valid[wr_lane];
        assign low_data   = wr_data[wr_lane*SLOT_W+:SLOT_W];
        assign high_valid = 1'b0;
        assign high_data  = {SLOT_W{1'b0}};
      end

      // Write the low and the high lane that land in this bank
      always @(posedge clk) begin
        if (low_valid) begin
          mem[row_w] <= low_data;
        end
        if (high_valid) begin
          mem[row_high] <= high_data;
        end
      end

      // Read with an AND-OR mux, so rows past the last one read as zero.
      // The span takes this bank's slot among the eight from the head and
      // the slot one row further on.
      reg     [SLOT_W-1:0] row_data;
      reg     [ WIN_W-1:0] span_low;
      reg     [ WIN_W-1:0] span_high;
      integer              row;
      always @* begin
        row_data  = {SLOT_W{1'b0}};
        span_high = {WIN_W{1'b0}};
        for (row = 0; row < ROWS; row = row + 1) begin
          row_data  = row_data | ({SLOT_W{row_r == row[2:0]}} & mem[row]);
          span_high = span_high | ({WIN_W{row_s == row[2:0]}} & mem[row][WIN_LSB+:WIN_W]);
        end
        span_low = row_data[WIN_LSB+:WIN_W];
      end

      assign bank_rd_data[bank*SLOT_W+:SLOT_W] = row_data;
      assign bank_span_low[bank*WIN_W+:WIN_W]  = span_low;
      assign bank_span_high[bank*WIN_W+:WIN_W] = span_high;
    end
  endgenerate

  // Rotate banks into lane order
  integer lane;
  reg [2:0] lane_bank;
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_bank = rd_bank + lane[2:0];
      rd_data[lane*SLOT_W+:SLOT_W] = bank_rd_data[lane_bank*SLOT_W+:SLOT_W];
      span_data[lane*WIN_W+:WIN_W] = bank_span_low[lane_bank*WIN_W+:WIN_W];
      span_data[(lane+LANES)*WIN_W+:WIN_W] = bank_span_high[lane_bank*WIN_W+:WIN_W];
    end
  end

endmodule
