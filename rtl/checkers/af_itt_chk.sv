// Indirect target table checker

`include "af_defines.vh"

module af_itt_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] tbl_rd_en,
    input logic       walk_valid,
    input logic       walk_high,
    input logic       trn_valid,
    input logic       trn_bank,
    input logic       trn_wr,
    input logic       itt_wr_need,
    input logic [1:0] itt_wr_en
);

  // Track the last read of each bank and the row held for a write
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

  // Every antecedent also samples rst_n, because disable iff sees the current
  // value of rst_n and misses a one-cycle reset that ends at the sampling edge.

  // One port per bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_rd_wr_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> !(tbl_rd_en[bank] && itt_wr_en[bank]))
    else $error("af_itt_chk: bank %0d read and written in one cycle", bank);
  end

  // The walk owns every bank and writes the table's 128 rows alone
  a_walk_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && walk_valid |-> tbl_rd_en == 2'b00)
  else $error("af_itt_chk: lookup during the clear walk");

  a_walk_no_train :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_valid |-> !trn_valid && !trn_wr)
  else $error("af_itt_chk: training during the clear walk");

  a_walk_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && walk_valid |-> itt_wr_en == {2{!walk_high}})
  else $error("af_itt_chk: clear walk write outside the table's rows");

  // Training steps come in order: lookup, held row, write
  a_trn_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trn_valid |-> read_last[trn_bank])
  else $error("af_itt_chk: training row without a lookup of bank %0d", trn_bank);

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trn_wr |-> held && !trn_valid)
  else $error("af_itt_chk: training write without a held row");

  a_wr_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trn_wr |-> trn_bank == held_bank)
  else $error("af_itt_chk: training write names another bank than its lookup");

  a_need_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && itt_wr_need |-> held)
  else $error("af_itt_chk: write need without a held row");

  a_need_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && trn_wr |=> !itt_wr_need)
  else $error("af_itt_chk: write need stays set after the write");

  a_wr_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !walk_valid |-> itt_wr_en != 2'b11)
  else $error("af_itt_chk: training write to both banks");

endmodule

bind af_itt af_itt_chk u_itt_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tbl_rd_en  (tbl_rd_en),
    .walk_valid (walk_valid),
    .walk_high  (walk_row[`AF_WALK_ROW_W-1]),
    .trn_valid  (trn_valid),
    .trn_bank   (trn_bank),
    .trn_wr     (trn_wr),
    .itt_wr_need(itt_wr_need),
    .itt_wr_en  (itt_wr_en)
);
