// Micro-op cache escape-point controller

`include "af_defines.vh"

module af_uc_escape #(
    parameter EPOCH_FILLS = 256,
    parameter HOLD_EPOCHS = 8
) (
    input wire clk,
    input wire rst_n,

    // Hits and fill of this cycle
    input wire [1:0] hit_count,
    input wire       fill,

    output wire [`AF_UC_ESC_W-1:0] escape,
    output wire                    escape_turn,
    output wire                    epoch_last,
    output wire                    train,
    output wire [             7:0] epoch
);

  localparam FILL_W = $clog2(EPOCH_FILLS);
  localparam COUNT_W = 16;
  localparam POSITIONS = 8;
  localparam ESC_W = `AF_UC_ESC_W;
  localparam [31:0] HOLD_LIMIT = HOLD_EPOCHS - 1;
  localparam [7:0] TRAIN_LAST = POSITIONS - 1;
  localparam [7:0] HOLD_LAST = HOLD_LIMIT[7:0];

  // Registered events, so that the counters sit off the hit path
  reg [1:0] hits_reg;
  reg fill_reg;

  reg [FILL_W-1:0] fills_reg;
  reg [7:0] epoch_reg;
  reg train_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] best_count_reg;
  reg [ESC_W-1:0] best_pos_reg;

  reg [FILL_W-1:0] fills_next;
  reg [7:0] epoch_next;
  reg train_next;
  reg [COUNT_W-1:0] count_next;
  reg [COUNT_W-1:0] best_count_next;
  reg [ESC_W-1:0] best_pos_next;

  // Count hits once three quarters of the epoch's fills are in
  wire window = &fills_reg[FILL_W-1-:2];
  wire [COUNT_W:0] count_sum = {1'b0, count_reg} + {{COUNT_W - 1{1'b0}}, hits_reg};
  wire [COUNT_W-1:0] count_now = !(train_reg && window) ? count_reg :
      count_sum[COUNT_W] ? {COUNT_W{1'b1}} : count_sum[COUNT_W-1:0];
  wire epoch_end = fill_reg && (&fills_reg);

  always @(*) begin
    fills_next      = fills_reg;
    epoch_next      = epoch_reg;
    train_next      = train_reg;
    count_next      = count_now;
    best_count_next = best_count_reg;
    best_pos_next   = best_pos_reg;

    if (fill_reg) begin
      fills_next = fills_reg + 1'b1;
    end

    // Close a training epoch
    if (epoch_end && train_reg) begin
      count_next = {COUNT_W{1'b0}};
      if (count_now > best_count_reg) begin
        best_count_next = count_now;
        best_pos_next   = epoch_reg[ESC_W-1:0];
      end
      if (epoch_reg == TRAIN_LAST) begin
        train_next = 1'b0;
        epoch_next = 8'd0;
      end else begin
        epoch_next = epoch_reg + 1'b1;
      end
    end

    // Close a holding epoch
    if (epoch_end && !train_reg) begin
      if (epoch_reg == HOLD_LAST) begin
        train_next      = 1'b1;
        epoch_next      = 8'd0;
        best_count_next = {COUNT_W{1'b0}};
        best_pos_next   = {ESC_W{1'b0}};
      end else begin
        epoch_next = epoch_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hits_reg       <= 2'd0;
      fill_reg       <= 1'b0;
      fills_reg      <= {FILL_W{1'b0}};
      epoch_reg      <= 8'd0;
      train_reg      <= 1'b1;
      count_reg      <= {COUNT_W{1'b0}};
      best_count_reg <= {COUNT_W{1'b0}};
      best_pos_reg   <= {ESC_W{1'b0}};
    end else begin
      hits_reg       <= hit_count;
      fill_reg       <= fill;
      fills_reg      <= fills_next;
      epoch_reg      <= epoch_next;
      train_reg      <= train_next;
      count_reg      <= count_next;
      best_count_reg <= best_count_next;
      best_pos_reg   <= best_pos_next;
    end
  end

  // The escape point changes at the end of a cycle that closes an epoch, and
  // the next fill written closes one when it brings the count to the end
  localparam [31:0] LAST_BUT_ONE = EPOCH_FILLS - 2;
  assign escape_turn = epoch_end;
  assign epoch_last = fill_reg ? fills_reg == LAST_BUT_ONE[FILL_W-1:0] : &fills_reg;
  assign escape = train_reg ? epoch_reg[ESC_W-1:0] : best_pos_reg;
  assign train = train_reg;
  assign epoch = epoch_reg;

endmodule
