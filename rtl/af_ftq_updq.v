// FTQ update queue

`include "af_defines.vh"

module af_ftq_updq (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [               1:0] push_valid,
    input  wire [   2*`AF_UPD_W-1:0] push_rec,
    input  wire [               1:0] pop_count,
    output wire [               1:0] head_valid,
    output wire [   2*`AF_UPD_W-1:0] head_rec,
    output wire [`AF_UPDQ_CNT_W-1:0] count
);

  localparam W = `AF_UPD_W;
  localparam DEPTH = `AF_UPDQ_DEPTH;
  localparam CNT_W = `AF_UPDQ_CNT_W;
  localparam LAST = DEPTH - 1;

  reg [W-1:0] rec_reg[0:DEPTH-1];

  reg [CNT_W-1:0] wr_ptr_reg;
  reg [CNT_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] wr_ptr_next;
  reg [CNT_W-1:0] rd_ptr_next;
  reg [CNT_W-1:0] count_next_value;

  // Step the pointers, wrapping at the depth
  wire [CNT_W-1:0] wr_ptr_plus1 = (wr_ptr_reg == LAST[CNT_W-1:0]) ? {CNT_W{1'b0}} : wr_ptr_reg + 1'b1;
  wire [CNT_W-1:0] rd_ptr_plus1 = (rd_ptr_reg == LAST[CNT_W-1:0]) ? {CNT_W{1'b0}} : rd_ptr_reg + 1'b1;
  wire [CNT_W-1:0] wr_ptr_plus2 = (wr_ptr_plus1 == LAST[CNT_W-1:0]) ? {CNT_W{1'b0}} : wr_ptr_plus1 + 1'b1;
  wire [CNT_W-1:0] rd_ptr_plus2 = (rd_ptr_plus1 == LAST[CNT_W-1:0]) ? {CNT_W{1'b0}} : rd_ptr_plus1 + 1'b1;

  wire [1:0] push_count = {1'b0, push_valid[0]} + {1'b0, push_valid[1]};

  // Move the pointers and count
  always @* begin
    case (push_count)
      2'd1:    wr_ptr_next = wr_ptr_plus1;
      2'd2:    wr_ptr_next = wr_ptr_plus2;
      default: wr_ptr_next = wr_ptr_reg;
    endcase

    case (pop_count)
      2'd1:    rd_ptr_next = rd_ptr_plus1;
      2'd2:    rd_ptr_next = rd_ptr_plus2;
      default: rd_ptr_next = rd_ptr_reg;
    endcase

    count_next_value = count_reg + {{(CNT_W - 2) {1'b0}}, push_count} - {{(CNT_W - 2) {1'b0}}, pop_count};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {CNT_W{1'b0}};
      rd_ptr_reg <= {CNT_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next_value;
    end
  end

  // Store records
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (push_valid[0] && wr_ptr_reg == i[CNT_W-1:0]) begin
        rec_reg[i] <= push_rec[W-1:0];
      end else if (push_valid[1] && wr_ptr_plus1 == i[CNT_W-1:0]) begin
        rec_reg[i] <= push_rec[2*W-1:W];
      end
    end
  end

  // Offer the two oldest records, the read never leaves the 40 slots
  reg [W-1:0] head_rec0;
  reg [W-1:0] head_rec1;
  integer r;
  always @* begin
    head_rec0 = {W{1'b0}};
    head_rec1 = {W{1'b0}};
    for (r = 0; r < DEPTH; r = r + 1) begin
      if (rd_ptr_reg == r[CNT_W-1:0]) head_rec0 = rec_reg[r];
      if (rd_ptr_plus1 == r[CNT_W-1:0]) head_rec1 = rec_reg[r];
    end
  end

  assign head_valid[0] = (count_reg != {CNT_W{1'b0}});
  assign head_valid[1] = (count_reg > {{(CNT_W - 1) {1'b0}}, 1'b1});
  assign head_rec      = {head_rec1, head_rec0};
  assign count         = count_reg;

endmodule
