// Anoa-IFU training of the L0 and the main tables

`include "af_defines.vh"

module af_bpu_train (
    input wire clk,
    input wire rst_n,
    input wire walk_done,
    input wire p1_must_run,

    // Update records
    input wire [1:0] ftq_upd_valid,
    input wire [1:0] ftq_upd_skip,
    input wire [2*`AF_UPD_W-1:0] ftq_upd_rec,
    output wire [1:0] bpu_upd_take,

    // L0 update requests 0 and 1
    // Only record 0's change decides the take of record 1
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [1:0] l0_upd_change,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [1:0] l0_upd_req,
    output wire [2*`AF_BLOCK_W-1:0] l0_upd_block,
    output wire [2*`AF_OFF_W-1:0] l0_upd_end_off,
    output wire [2*3-1:0] l0_upd_hw_len,
    output wire [2*`AF_OFF_W-1:0] l0_upd_next_off,
    output wire [2*`AF_KIND_W-1:0] l0_upd_kind,
    output wire [1:0] l0_upd_taken,
    output wire [2*`AF_PC_W-1:0] l0_upd_target,

    // Bank use by P1 and the training lookup and write
    input wire [1:0] p1_reads,
    output wire trn_force,
    output wire [1:0] trn_rd_en,
    output wire [`AF_BLOCK_W-1:0] trn_rd_block,
    output wire [`AF_HIST_W-1:0] trn_rd_hist,
    output wire trn_valid,
    output wire trn_bank,
    output wire [`AF_OFF_W-1:0] trn_off,
    output wire [2:0] trn_len,
    output wire [`AF_KIND_W-1:0] trn_kind,
    output wire trn_taken,
    output wire [`AF_PC_W-1:0] trn_target,
    input wire btb_wr_need,
    input wire tage_wr_need,
    input wire itt_wr_need,
    output wire trn_wr,

    // Committed return-stack operations
    output wire [2*2-1:0] ras_cmt_op,
    output wire [2*`AF_PC_W-1:0] ras_cmt_addr
);

  localparam PC_W = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam KIND_W = `AF_KIND_W;
  localparam HIST_W = `AF_HIST_W;
  localparam META_W = `AF_META_W;
  localparam UPD_W = `AF_UPD_W;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam BLOCK_LSB = PC_W - BLOCK_W;
  localparam HW_LEN_W = 3;
  localparam RECORDS = 2;
  localparam [OFF_W-1:0] LAST_OFF = {OFF_W{1'b1}};
  localparam [2:0] FORCE_WAIT = 3'd4;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_CALC = 2'd2;
  localparam [1:0] ST_WRITE = 2'd3;

  // Decode each record
  wire [1:0] l0_want;
  wire [1:0] need;
  wire [2*PC_W-1:0] push_pc;
  wire [1:0] is_call;
  wire [1:0] is_ret;

  genvar u;
  generate
    for (u = 0; u < RECORDS; u = u + 1) begin : g_rec
      // The history and the return-stack checkpoint are read for record 0 alone
      /* verilator lint_off UNUSEDSIGNAL */
      wire [UPD_W-1:0] rec = ftq_upd_rec[u*UPD_W+:UPD_W];
      wire [PC_W-1:0] start_pc = rec[`AF_UPD_START_PC];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [BLOCK_W-1:0] block = start_pc[PC_W-1:BLOCK_LSB];
      wire taken = rec[`AF_UPD_TAKEN];
      wire [OFF_W-1:0] off = rec[`AF_UPD_OFF];
      wire [HW_LEN_W-1:0] hw_len = rec[`AF_UPD_HWLEN];
      wire [KIND_W-1:0] kind = rec[`AF_UPD_KIND];
      wire [OFF_W:0] exit_end = {1'b0, off} + {{(OFF_W + 1 - HW_LEN_W) {1'b0}}, hw_len};
      wire reaches_end = exit_end[OFF_W];
      wire [OFF_W-1:0] last_hw = exit_end[OFF_W-1:0] - 1'b1;
      wire [OFF_W-1:0] taken_end = reaches_end ? LAST_OFF : last_hw;

      // Count a taken exit's halfwords up to end_off alone, so that the exit
      // PC that P1 derives from end_off and hw_len is the exit's own also for
      // a straddling exit. The count is at most four, so bit 3 stays clear.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [OFF_W-1:0] in_block = taken_end - off + 1'b1;
      /* verilator lint_on UNUSEDSIGNAL */

      // Form the L0 request
      assign l0_want[u] = ftq_upd_valid[u] && (taken || reaches_end);
      assign l0_upd_block[u*BLOCK_W+:BLOCK_W] = block;
      assign l0_upd_end_off[u*OFF_W+:OFF_W] = taken ? taken_end : LAST_OFF;
      assign l0_upd_hw_len[u*HW_LEN_W+:HW_LEN_W] = taken ? in_block[HW_LEN_W-1:0] : hw_len;
      assign l0_upd_next_off[u*OFF_W+:OFF_W] = taken ? exit_end[OFF_W-1:0] : {OFF_W{1'b0}};
      assign l0_upd_kind[u*KIND_W+:KIND_W] = taken ? kind : `AF_KIND_NONE;
      assign l0_upd_taken[u] = taken;
      assign l0_upd_target[u*PC_W+:PC_W] = taken ? rec[`AF_UPD_TARGET] :
          {block + 1'b1, {BLOCK_LSB{1'b0}}};

      // Train the main tables unless the FTQ marked the record skipped
      assign need[u] = !ftq_upd_skip[u];

      // Name the committed return-stack operation from the FTQ's exit, which
      // a redirect has set to the resolved one
      wire pred_taken = rec[`AF_UPD_PRED_TAKEN];
      wire [KIND_W-1:0] pred_kind = rec[`AF_UPD_PRED_KIND];
      assign is_call[u] = pred_taken && pred_kind == `AF_KIND_CALL;
      assign is_ret[u] = pred_taken && pred_kind == `AF_KIND_RET;
      assign push_pc[u*PC_W+:PC_W] = {block, off, 1'b0} + {{(PC_W - HW_LEN_W - 1) {1'b0}}, hw_len, 1'b0};
    end
  endgenerate

  // Hold the record in training
  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [2:0] wait_reg;
  reg [2:0] wait_next;
  reg [BLOCK_W-1:0] block_reg;
  reg [HIST_W-1:0] hist_reg;
  reg [OFF_W-1:0] off_reg;
  reg [HW_LEN_W-1:0] len_reg;
  reg [KIND_W-1:0] kind_reg;
  reg taken_reg;
  reg [PC_W-1:0] target_reg;

  // Take record 0 when the L0 takes it and, when it trains the main tables,
  // the trainer is free. Take record 1 with it only when neither trains the
  // main tables and record 0 changes nothing in the L0.
  wire free = state_reg == ST_IDLE;
  wire take0 = walk_done && ftq_upd_valid[0] && (!need[0] || free);
  wire take1 = take0 && ftq_upd_valid[1] && !need[0] && !need[1] && !l0_upd_change[0];
  wire start = take0 && need[0];

  assign bpu_upd_take  = take1 ? 2'd2 : take0 ? 2'd1 : 2'd0;

  // Request L0 writes only for records that can be taken. The L0 itself drops
  // request 1 when request 0 changes an entry, which is the rest of take1.
  assign l0_upd_req[0] = l0_want[0] && take0;
  assign l0_upd_req[1] = l0_want[1] && take0 && !need[0] && !need[1];

  // Push or pop the committed stack for every call and return taken
  wire [1:0] taken_recs = {take1, take0};
  genvar r;
  generate
    for (r = 0; r < RECORDS; r = r + 1) begin : g_cmt
      assign ras_cmt_op[r*2+:2] = !taken_recs[r] ? `AF_RAS_NONE : is_call[r] ? `AF_RAS_PUSH :
          is_ret[r] ? `AF_RAS_POP : `AF_RAS_NONE;
      assign ras_cmt_addr[r*PC_W+:PC_W] = push_pc[r*PC_W+:PC_W];
    end
  endgenerate

  // Claim the bank when P1 reads nothing in it, or after four cycles of
  // waiting, when P1 writes nothing
  wire need_any = btb_wr_need || tage_wr_need || itt_wr_need;
  wire waiting = state_reg == ST_READ || (state_reg == ST_WRITE && need_any);
  // Never force the first pair after a restart, because fetch control starts
  // that entry itself as soon as the FTQ has room, nor P1's pair in an
  // override's cycle
  assign trn_force = waiting && wait_reg >= FORCE_WAIT && !p1_must_run;
  wire bank_ok = trn_force || !p1_reads[block_reg[0]];
  wire read_go = state_reg == ST_READ && bank_ok;
  wire write_go = state_reg == ST_WRITE && need_any && bank_ok;

  assign trn_rd_en = {2{read_go}} & {block_reg[0], !block_reg[0]};
  assign trn_rd_block = block_reg;
  assign trn_rd_hist = hist_reg;
  assign trn_valid = state_reg == ST_CALC;
  assign trn_bank = block_reg[0];
  assign trn_off = off_reg;
  assign trn_len = len_reg;
  assign trn_kind = kind_reg;
  assign trn_taken = taken_reg;
  assign trn_target = target_reg;
  assign trn_wr = write_go;

  // Count the waiting cycles up to the forcing point
  wire [2:0] wait_step = wait_reg + {2'b00, wait_reg != FORCE_WAIT};

  // Step the trainer
  always @* begin
    state_next = state_reg;
    wait_next  = wait_reg;
    case (state_reg)
      ST_IDLE: begin
        wait_next = 3'd0;
        if (start) state_next = ST_READ;
      end
      ST_READ: begin
        if (read_go) begin
          state_next = ST_CALC;
          wait_next  = 3'd0;
        end else begin
          wait_next = wait_step;
        end
      end
      ST_CALC: state_next = ST_WRITE;
      default: begin
        if (!need_any || write_go) state_next = ST_IDLE;
        else wait_next = wait_step;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      wait_reg  <= 3'd0;
    end else begin
      state_reg <= state_next;
      wait_reg  <= wait_next;
    end
  end

  // Load the record at its start. The lookup history is the checkpoint,
  // shifted back by one exit for the second entry of a pair.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UPD_W-1:0] rec0 = ftq_upd_rec[UPD_W-1:0];
  wire [PC_W-1:0] rec0_start = rec0[`AF_UPD_START_PC];
  wire [META_W-1:0] rec0_meta = rec0[`AF_UPD_META];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HIST_W-1:0] rec0_hist = rec0[`AF_UPD_HIST];
  wire [HIST_W-1:0] rec0_lookup = rec0_meta[`AF_META_HIST_ADJ] ?
      {rec0_meta[`AF_META_HIST_TOP], rec0_hist[HIST_W-1:2]} : rec0_hist;

  always @(posedge clk) begin
    if (start) begin
      block_reg  <= rec0_start[PC_W-1:BLOCK_LSB];
      hist_reg   <= rec0_lookup;
      off_reg    <= rec0[`AF_UPD_OFF];
      len_reg    <= rec0[`AF_UPD_HWLEN];
      kind_reg   <= rec0[`AF_UPD_KIND];
      taken_reg  <= rec0[`AF_UPD_TAKEN];
      target_reg <= rec0[`AF_UPD_TARGET];
    end
  end

endmodule
