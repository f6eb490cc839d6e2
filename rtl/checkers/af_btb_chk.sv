// Main BTB checker

`include "af_defines.vh"

module af_btb_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                1:0] tbl_rd_en,
    input logic                       walk_valid,
    input logic                       trn_valid,
    input logic                       trn_bank,
    input logic [                2:0] trn_len,
    input logic                       trn_taken,
    input logic                       trn_wr,
    input logic                       btb_wr_need,
    input logic [                1:0] btb_wr_en,
    input logic [2*`AF_BTB_ROW_W-1:0] rd_row
);

  localparam int WAYS = `AF_BTB_WAYS;
  localparam int WAY_BITS = `AF_BTB_WAY_BITS;
  localparam int ROW_W = `AF_BTB_ROW_W;

  // Track the last read of each bank and the rows held for a write
  logic [1:0] read_last;
  logic held;
  logic held_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_last <= 2'b00;
      held <= 1'b0;
      held_bank <= 1'b0;
    end else begin
      read_last <= tbl_rd_en;
      if (trn_valid) begin
        held <= 1'b1;
        held_bank <= trn_bank;
      end else if (trn_wr) begin
        held <= 1'b0;
      end
    end
  end

  // Find two valid ways of one row with the same tag and off. Bits 28:0 of a
  // way hold its valid bit, tag and off.
  localparam int KEY_W = 29;

  function automatic logic duplicate(input logic [ROW_W-1:0] row);
    logic [KEY_W-1:0] first;
    logic [KEY_W-1:0] second;
    duplicate = 1'b0;
    for (int i = 0; i < WAYS; i++) begin
      for (int j = i + 1; j < WAYS; j++) begin
        first  = row[i*WAY_BITS+:KEY_W];
        second = row[j*WAY_BITS+:KEY_W];
        if (first[`AF_BTB_VALID] && first == second) duplicate = 1'b1;
      end
    end
  endfunction

  // Every antecedent also samples rst_n, because disable iff sees the current
  // value of rst_n and misses a one-cycle reset that ends at the sampling edge.

  // One port per bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_rd_wr_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> !(tbl_rd_en[bank] && btb_wr_en[bank]))
    else $error("af_btb_chk: bank %0d read and written in one cycle", bank);

    a_unique_ways :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && read_last[bank] |-> !duplicate(
        rd_row[bank*ROW_W+:ROW_W]
    ))
    else $error("af_btb_chk: bank %0d row holds two ways with one tag and off", bank);
  end

  // The walk owns every bank
  a_walk_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && walk_valid |-> tbl_rd_en == 2'b00)
  else $error("af_btb_chk: lookup during the clear walk");

  a_walk_no_train :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_valid |-> !trn_valid && !trn_wr)
  else $error("af_btb_chk: training during the clear walk");

  // Training steps come in order: lookup, held rows, write
  a_trn_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trn_valid |-> read_last[trn_bank])
  else $error("af_btb_chk: training rows without a lookup of bank %0d", trn_bank);

  a_trn_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && trn_valid && trn_taken |-> trn_len >= 3'd1 && trn_len <= 3'd4)
  else $error("af_btb_chk: taken record with length %0d", trn_len);

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trn_wr |-> held && !trn_valid)
  else $error("af_btb_chk: training write without held rows");

  a_wr_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trn_wr |-> trn_bank == held_bank)
  else $error("af_btb_chk: training write names another bank than its lookup");

  a_need_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && btb_wr_need |-> held)
  else $error("af_btb_chk: write need without held rows");

  a_need_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trn_wr |=> !btb_wr_need)
  else $error("af_btb_chk: write need stays set after the write");

  // A training write goes to one bank
  a_wr_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !walk_valid |-> btb_wr_en != 2'b11)
  else $error("af_btb_chk: training write to both banks");

endmodule

bind af_btb af_btb_chk u_btb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tbl_rd_en  (tbl_rd_en),
    .walk_valid (walk_valid),
    .trn_valid  (trn_valid),
    .trn_bank   (trn_bank),
    .trn_len    (trn_len),
    .trn_taken  (trn_taken),
    .trn_wr     (trn_wr),
    .btb_wr_need(btb_wr_need),
    .btb_wr_en  (btb_wr_en),
    .rd_row     (rd_row)
);
