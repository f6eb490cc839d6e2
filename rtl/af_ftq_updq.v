// FTQ update queue

`include "af_defines.vh"

module af_ftq_updq #(
    parameter UPD_W = `AF_UPD_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [               1:0] push_valid,
    input  wire [       2*UPD_W-1:0] push_rec,
    input  wire [               1:0] pop_count,
    output wire [               1:0] head_valid,
    output wire [       2*UPD_W-1:0] head_rec,
    output wire [`AF_UPDQ_CNT_W-1:0] count
);

  localparam DEPTH = `AF_UPDQ_DEPTH;
  localparam CNT_W = `AF_UPDQ_CNT_W;
  localparam LAST = DEPTH - 1;

  reg [UPD_W-1:0] rec_reg[0:DEPTH-1];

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
  wire [CNT_W-1:0] count_pushed = count_reg + {{(CNT_W - 2) {1'b0}}, push_count};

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

    // The pop count comes late, so it only picks among the sums
    case (pop_count)
      2'd1:    count_next_value = count_pushed - {{(CNT_W - 1) {1'b0}}, 1'b1};
      2'd2:    count_next_value = count_pushed - {{(CNT_W - 2) {1'b0}}, 2'd2};
      default: count_next_value = count_pushed;
    endcase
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

  // Store both records whatever the push valids say, so the late commit
  // valids reach only the pointers. The two slots from the write pointer are
  // never read as live before a push moves the pointer over them. Even a
  // full queue puts them at the head pair, which is held in head0_reg and
  // head1_reg and never read from the array again.
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (wr_ptr_reg == i[CNT_W-1:0]) begin
        rec_reg[i] <= push_rec[UPD_W-1:0];
      end else if (wr_ptr_plus1 == i[CNT_W-1:0]) begin
        rec_reg[i] <= push_rec[2*UPD_W-1:UPD_W];
      end
    end
  end

  // Hold the two oldest records in registers, so that the update port reads
  // from flip-flops. The records at rd+2 and rd+3 are read ahead from the
  // registered pointer, and the late pop count only picks among them.
  wire [CNT_W-1:0] rd_ptr_plus3 = (rd_ptr_plus2 == LAST[CNT_W-1:0]) ? {CNT_W{1'b0}} : rd_ptr_plus2 + 1'b1;

  reg [UPD_W-1:0] ahead_rec2;
  reg [UPD_W-1:0] ahead_rec3;
  integer r;
  always @* begin
    ahead_rec2 = {UPD_W{1'b0}};
    ahead_rec3 = {UPD_W{1'b0}};
    for (r = 0; r < DEPTH; r = r + 1) begin
      if (rd_ptr_plus2 == r[CNT_W-1:0]) ahead_rec2 = rec_reg[r];
      if (rd_ptr_plus3 == r[CNT_W-1:0]) ahead_rec3 = rec_reg[r];
    end
  end

  reg [UPD_W-1:0] head0_reg;
  reg [UPD_W-1:0] head1_reg;

  // Record at distance q from the current head after this cycle's pushes: a
  // held one while q is below the count, else the push that lands there
  function [UPD_W-1:0] record_at;
    input [1:0] q;
    input [CNT_W-1:0] held;
    input [UPD_W-1:0] held0;
    input [UPD_W-1:0] held1;
    input [UPD_W-1:0] held2;
    input [UPD_W-1:0] held3;
    input [2*UPD_W-1:0] pushed;
    reg [CNT_W-1:0] q_wide;
    begin
      q_wide = {{(CNT_W - 2) {1'b0}}, q};
      if (q_wide < held) begin
        case (q)
          2'd0: record_at = held0;
          2'd1: record_at = held1;
          2'd2: record_at = held2;
          default: record_at = held3;
        endcase
      end else if (q_wide == held) begin
        record_at = pushed[UPD_W-1:0];
      end else begin
        record_at = pushed[2*UPD_W-1:UPD_W];
      end
    end
  endfunction

  wire [UPD_W-1:0] elem0 = record_at(
      2'd0, count_reg, head0_reg, head1_reg, ahead_rec2, ahead_rec3, push_rec
  );
  wire [UPD_W-1:0] elem1 = record_at(
      2'd1, count_reg, head0_reg, head1_reg, ahead_rec2, ahead_rec3, push_rec
  );
  wire [UPD_W-1:0] elem2 = record_at(
      2'd2, count_reg, head0_reg, head1_reg, ahead_rec2, ahead_rec3, push_rec
  );
  wire [UPD_W-1:0] elem3 = record_at(
      2'd3, count_reg, head0_reg, head1_reg, ahead_rec2, ahead_rec3, push_rec
  );

  // Pick the new head pair by the pop count last
  always @(posedge clk) begin
    case (pop_count)
      2'd1: begin
        head0_reg <= elem1;
        head1_reg <= elem2;
      end
      2'd2: begin
        head0_reg <= elem2;
        head1_reg <= elem3;
      end
      default: begin
        head0_reg <= elem0;
        head1_reg <= elem1;
      end
    endcase
  end

  assign head_valid[0] = (count_reg != {CNT_W{1'b0}});
  assign head_valid[1] = (count_reg > {{(CNT_W - 1) {1'b0}}, 1'b1});
  assign head_rec      = {head1_reg, head0_reg};
  assign count         = count_reg;

endmodule
