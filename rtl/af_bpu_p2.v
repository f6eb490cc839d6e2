// Anoa-IFU P2 decision of one entry

`include "af_defines.vh"

module af_bpu_p2 (
    // Entry as P1 wrote it
    input wire [`AF_BLOCK_W-1:0] p2_block,
    input wire [`AF_OFF_W-1:0] p2_start_off,
    input wire [`AF_OFF_W-1:0] p2_end_off,
    input wire p2_taken,
    input wire [`AF_KIND_W-1:0] p2_kind,
    input wire [`AF_PC_W-1:0] p2_target,
    input wire [`AF_PC_W-1:0] p2_ras_top,

    // Rows of the entry's bank
    input wire [`AF_BTB_WAYS-1:0] btb_rd_hit,
    input wire [`AF_BTB_WAYS*`AF_OFF_W-1:0] btb_rd_off,
    input wire [`AF_BTB_WAYS*`AF_KIND_W-1:0] btb_rd_kind,
    input wire [`AF_BTB_WAYS*3-1:0] btb_rd_len,
    input wire [`AF_BTB_WAYS*`AF_PC_W-1:0] btb_rd_target,
    input wire [`AF_BLOCK_HW-1:0] tage_rd_taken,
    input wire [`AF_BLOCK_HW-1:0] tage_rd_quiet,
    input wire itt_rd_hit,
    input wire [`AF_PC_W-1:0] itt_rd_target,
    input wire [1:0] itt_rd_conf,

    // Result
    output wire p2_override,
    output wire p2_quiet,
    output wire [`AF_OFF_W-1:0] p2_new_end_off,
    output wire p2_new_taken,
    output wire [`AF_KIND_W-1:0] p2_new_kind,
    output wire [`AF_PC_W-1:0] p2_new_target,
    output wire [`AF_PC_W-1:0] p2_new_exit_pc,
    output wire [`AF_PC_W-1:0] p2_new_push_pc,

    // Decision for the L0
    output wire [`AF_OFF_W-1:0] p2_dec_end_off,
    output wire [2:0] p2_dec_hw_len,
    output wire [`AF_OFF_W-1:0] p2_dec_next_off,
    output wire p2_dec_taken,
    output wire [`AF_KIND_W-1:0] p2_dec_kind,
    output wire [`AF_PC_W-1:0] p2_dec_target
);

  localparam PC_W = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam KIND_W = `AF_KIND_W;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam BLOCK_LSB = PC_W - BLOCK_W;
  localparam WAYS = `AF_BTB_WAYS;
  localparam LEN_W = 3;
  localparam [OFF_W-1:0] LAST_OFF = {OFF_W{1'b1}};

  wire [PC_W-1:0] next_block_pc = {p2_block + 1'b1, {BLOCK_LSB{1'b0}}};

  // Compare the shared targets with the entry
  wire itt_eq = itt_rd_target == p2_target;
  wire ras_eq = p2_ras_top == p2_target;

  // Judge every way in parallel: candidacy, its end_off against the entry's,
  // and its target against the entry's
  reg [WAYS-1:0] cand;
  reg [WAYS-1:0] way_gt;
  reg [WAYS-1:0] way_same;
  reg [WAYS-1:0] way_quiet;
  reg [WAYS-1:0] way_itt;
  reg [WAYS*OFF_W-1:0] way_end;
  reg [WAYS*LEN_W-1:0] way_in_len;
  reg [WAYS*PC_W-1:0] way_push;
  reg [OFF_W-1:0] off;
  reg [KIND_W-1:0] kind;
  reg [LEN_W-1:0] len;
  reg [OFF_W:0] reach;
  reg [OFF_W-1:0] end_off;
  reg indirect;
  reg target_eq;
  integer w;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      off = btb_rd_off[w*OFF_W+:OFF_W];
      kind = btb_rd_kind[w*KIND_W+:KIND_W];
      len = btb_rd_len[w*LEN_W+:LEN_W];
      reach = {1'b0, off} + {{(OFF_W + 1 - LEN_W) {1'b0}}, len};
      end_off = reach[OFF_W] ? LAST_OFF : reach[OFF_W-1:0] - 1'b1;
      indirect = (kind == `AF_KIND_JUMP || kind == `AF_KIND_CALL || kind == `AF_KIND_IND) &&
          itt_rd_hit;
      cand[w] = btb_rd_hit[w] && off >= p2_start_off &&
          (kind != `AF_KIND_COND || tage_rd_taken[off]);
      way_itt[w] = indirect;
      way_end[w*OFF_W+:OFF_W] = end_off;
      way_in_len[w*LEN_W+:LEN_W] = end_off[LEN_W-1:0] - off[LEN_W-1:0] + 1'b1;
      way_push[w*PC_W+:PC_W] = reach[OFF_W] ? {p2_block + 1'b1, reach[OFF_W-1:0], 1'b0} :
          {p2_block, reach[OFF_W-1:0], 1'b0};
      way_gt[w] = end_off > p2_end_off;
      target_eq = (kind == `AF_KIND_RET) ? ras_eq : indirect ? itt_eq :
          (btb_rd_target[w*PC_W+:PC_W] == p2_target);
      way_same[w] = end_off == p2_end_off && p2_taken && kind == p2_kind && target_eq;
      if (kind == `AF_KIND_COND) way_quiet[w] = tage_rd_quiet[off];
      else if (indirect)
        way_quiet[w] = itt_rd_conf == 2'd3 && btb_rd_target[w*PC_W+:PC_W] == itt_rd_target;
      else way_quiet[w] = 1'b1;
    end
  end

  // Pick the candidate with the lowest offset, the lower way on a tie
  reg [WAYS-1:0] pick;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < WAYS; i = i + 1) begin
      pick[i] = cand[i];
      for (j = 0; j < WAYS; j = j + 1) begin
        if (j < i && cand[j] && btb_rd_off[j*OFF_W+:OFF_W] <= btb_rd_off[i*OFF_W+:OFF_W])
          pick[i] = 1'b0;
        if (j > i && cand[j] && btb_rd_off[j*OFF_W+:OFF_W] < btb_rd_off[i*OFF_W+:OFF_W])
          pick[i] = 1'b0;
      end
    end
  end

  // Select the exit's fields with the one-hot pick
  reg [OFF_W-1:0] exit_off;
  reg [OFF_W-1:0] exit_end;
  reg [LEN_W-1:0] exit_in_len;
  reg [KIND_W-1:0] exit_kind;
  reg [PC_W-1:0] exit_btb_target;
  reg [PC_W-1:0] exit_push;
  reg exit_itt;
  reg exit_gt;
  reg exit_same;
  reg exit_quiet;

  always @* begin
    exit_off = {OFF_W{1'b0}};
    exit_end = {OFF_W{1'b0}};
    exit_in_len = {LEN_W{1'b0}};
    exit_kind = {KIND_W{1'b0}};
    exit_btb_target = {PC_W{1'b0}};
    exit_push = {PC_W{1'b0}};
    exit_itt = 1'b0;
    exit_gt = 1'b0;
    exit_same = 1'b0;
    exit_quiet = 1'b0;
    for (w = 0; w < WAYS; w = w + 1) begin
      exit_off = exit_off | ({OFF_W{pick[w]}} & btb_rd_off[w*OFF_W+:OFF_W]);
      exit_end = exit_end | ({OFF_W{pick[w]}} & way_end[w*OFF_W+:OFF_W]);
      exit_in_len = exit_in_len | ({LEN_W{pick[w]}} & way_in_len[w*LEN_W+:LEN_W]);
      exit_kind = exit_kind | ({KIND_W{pick[w]}} & btb_rd_kind[w*KIND_W+:KIND_W]);
      exit_btb_target = exit_btb_target | ({PC_W{pick[w]}} & btb_rd_target[w*PC_W+:PC_W]);
      exit_push = exit_push | ({PC_W{pick[w]}} & way_push[w*PC_W+:PC_W]);
      exit_itt = exit_itt | (pick[w] & way_itt[w]);
      exit_gt = exit_gt | (pick[w] & way_gt[w]);
      exit_same = exit_same | (pick[w] & way_same[w]);
      exit_quiet = exit_quiet | (pick[w] & way_quiet[w]);
    end
  end

  wire has_exit = |cand;
  wire [PC_W-1:0] exit_target = (exit_kind == `AF_KIND_RET) ? p2_ras_top :
      exit_itt ? itt_rd_target : exit_btb_target;

  // Compare with the entry. Without an exit the decision ends at offset 15 not
  // taken, which passes a not-taken entry ending there.
  wire pass = has_exit ? exit_same : !p2_taken && p2_end_off == LAST_OFF;
  wire above = has_exit ? exit_gt : p2_end_off != LAST_OFF;

  // Keep end_off e when the decision has no exit up to it, and continue at
  // halfword e + 1
  wire [OFF_W-1:0] next_off = p2_end_off + 1'b1;

  assign p2_override = !pass;
  assign p2_quiet = !has_exit || above || exit_quiet;
  assign p2_new_end_off = above ? p2_end_off : exit_end | {OFF_W{!has_exit}};
  assign p2_new_taken = !above && has_exit;
  assign p2_new_kind = (above || !has_exit) ? `AF_KIND_NONE : exit_kind;
  assign p2_new_target = above ? {p2_block, next_off, 1'b0} : has_exit ? exit_target : next_block_pc;
  assign p2_new_exit_pc = {p2_block, exit_off, 1'b0};
  assign p2_new_push_pc = exit_push;

  assign p2_dec_end_off = has_exit ? exit_end : LAST_OFF;
  assign p2_dec_hw_len = has_exit ? exit_in_len : 3'd1;
  assign p2_dec_next_off = has_exit ? exit_push[BLOCK_LSB-1:1] : {OFF_W{1'b0}};
  assign p2_dec_taken = has_exit;
  assign p2_dec_kind = has_exit ? exit_kind : `AF_KIND_NONE;
  assign p2_dec_target = has_exit ? exit_target : next_block_pc;

endmodule
