// Direction predictor checker

`include "af_defines.vh"

module af_tage_chk (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                     1:0] tbl_rd_en,
    input logic                            walk_valid,
    input logic                            trn_valid,
    input logic                            trn_bank,
    input logic [          `AF_KIND_W-1:0] trn_kind,
    input logic                            trn_wr,
    input logic                            tage_wr_need,
    input logic [                     1:0] bim_wr_en,
    input logic [   2*`AF_TAGE_TABLES-1:0] tag_wr_en,
    input logic [   2*`AF_TAGE_TABLES-1:0] useful_wr_en,
    input logic                            useful_clear,
    input logic                            hold_bank,
    input logic [                     1:0] p2,
    input logic [2*`AF_TAGE_TABLES*32-1:0] tag_data
);

  localparam int TABLES = `AF_TAGE_TABLES;
  localparam int SLOT_BITS = `AF_TAGE_SLOT_BITS;
  localparam logic [`AF_KIND_W-1:0] KIND_COND = `AF_KIND_COND;

  // RAM writes of each bank, the walk aside
  logic [1:0] bank_write;
  assign bank_write[0] = bim_wr_en[0] || |tag_wr_en[TABLES-1:0] || |useful_wr_en[TABLES-1:0];
  assign bank_write[1] = bim_wr_en[1] || |tag_wr_en[2*TABLES-1:TABLES] ||
      |useful_wr_en[2*TABLES-1:TABLES];

  // Two valid slots of one row never share tag and offset, because a slot is
  // allocated only in a table with no hit at its offset
  function automatic logic twin_slots(input logic [2*TABLES*32-1:0] data, input int bank);
    logic [12:0] slot0;
    logic [12:0] slot1;
    twin_slots = 1'b0;
    for (int t = 0; t < TABLES; t++) begin
      slot0 = data[(bank*TABLES+t)*32+:13];
      slot1 = data[(bank*TABLES+t)*32+SLOT_BITS+:13];
      if (slot0[`AF_TAGE_VALID] && slot1[`AF_TAGE_VALID] &&
          slot0[`AF_TAGE_TAG] == slot1[`AF_TAGE_TAG] && slot0[`AF_TAGE_OFF] == slot1[`AF_TAGE_OFF])
        twin_slots = 1'b1;
    end
  endfunction

  // Single port per bank
  a_read_write_bank0 :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_rd_en[0] && bank_write[0]))
  else $error("af_tage_chk: read and write of bank 0 in one cycle");

  a_read_write_bank1 :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_rd_en[1] && bank_write[1]))
  else $error("af_tage_chk: read and write of bank 1 in one cycle");

  a_write_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) trn_wr |-> !tbl_rd_en[trn_bank])
  else $error("af_tage_chk: training write in the bank of a lookup");

  // Nothing is written in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> bank_write == 2'b00 && !useful_clear)
  else $error("af_tage_chk: table write while in reset");

  // Clear walk alone
  a_walk_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> tbl_rd_en == 2'b00 && !trn_valid && !trn_wr)
  else $error("af_tage_chk: lookup or training during the clear walk");

  // Training order
  logic [1:0] rd_en_last;
  logic cond_trn_last;
  logic need_last;

  always_ff @(posedge clk) begin
    rd_en_last <= tbl_rd_en;
    cond_trn_last <= trn_valid && trn_kind == KIND_COND;
    need_last <= tage_wr_need;
  end

  a_trn_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) trn_valid |-> rd_en_last[trn_bank])
  else $error("af_tage_chk: training without a lookup of its bank in the cycle before");

  a_need_after_trn :
  assert property (@(posedge clk) disable iff (!rst_n) tage_wr_need && !need_last |-> cond_trn_last)
  else $error("af_tage_chk: tage_wr_need without a conditional training in the cycle before");

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) trn_valid |-> !tage_wr_need)
  else $error("af_tage_chk: training lookup while the last record's rows wait for their write");

  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n) trn_wr && tage_wr_need |-> trn_bank == hold_bank)
  else $error("af_tage_chk: training write names another bank than its lookup");

  // Writes come from the walk or a training write, one bank at a time
  a_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write != 2'b00 || useful_clear |-> walk_valid || trn_wr)
  else $error("af_tage_chk: table write without the walk or trn_wr");

  a_write_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_valid |-> bank_write != 2'b11)
  else $error("af_tage_chk: training write into both banks");

  a_useful_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> useful_wr_en == '0 && !useful_clear)
  else $error("af_tage_chk: useful-bit write during the clear walk");

  // Row contents
  a_twin_slots0 :
  assert property (@(posedge clk) disable iff (!rst_n) p2[0] |-> !twin_slots(tag_data, 0))
  else $error("af_tage_chk: two slots of a bank 0 row with the same tag and offset");

  a_twin_slots1 :
  assert property (@(posedge clk) disable iff (!rst_n) p2[1] |-> !twin_slots(tag_data, 1))
  else $error("af_tage_chk: two slots of a bank 1 row with the same tag and offset");

  // Cover points
  c_useful_clear :
  cover property (@(posedge clk) disable iff (!rst_n) useful_clear);

  c_allocate :
  cover property (@(posedge clk) disable iff (!rst_n) trn_wr && tag_wr_en != '0);

endmodule

bind af_tage af_tage_chk u_tage_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tbl_rd_en   (tbl_rd_en),
    .walk_valid  (walk_valid),
    .trn_valid   (trn_valid),
    .trn_bank    (trn_bank),
    .trn_kind    (trn_kind),
    .trn_wr      (trn_wr),
    .tage_wr_need(tage_wr_need),
    .bim_wr_en   (bim_wr_en),
    .tag_wr_en   (tag_wr_en),
    .useful_wr_en(useful_wr_en),
    .useful_clear(useful_clear),
    .hold_bank   (hold_bank_reg),
    .p2          ({g_bank[1].u_bank.p2_reg, g_bank[0].u_bank.p2_reg}),
    .tag_data    (bank_tag_data)
);
