// Micro-op cache

`include "af_defines.vh"

module af_uop_cache #(
    parameter COARSE_REPLACE_EN = 1,
    parameter EPOCH_FILLS       = 256,
    parameter HOLD_EPOCHS       = 8
) (
    input wire clk,
    input wire rst_n,

    // Restart bus and override
    input wire                     rs_valid,
    input wire                     rs_flush,
    input wire [              1:0] rs_flush_kind,
    input wire                     bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,

    // Privilege and control
    input wire [1:0] cur_priv,
    input wire       ctrl_uc_dis,
    input wire       ctrl_coarse_dis,

    // Lookups from fetch control
    input  wire [                1:0] fetch_uc_valid,
    output wire                       uc_fetch_ready,
    input  wire [     2*`AF_PC_W-1:0] fetch_uc_pc,
    input  wire [                7:0] fetch_uc_end_off,
    input  wire [2*`AF_FTQ_PTR_W-1:0] fetch_uc_ftq_idx,
    input  wire                       fetch_uc_first,
    output wire [                1:0] uc_fetch_hit,
    output wire [                1:0] uc_fetch_spill,

    // Hit entries toward the queue
    output wire [                1:0] uc_uq_valid,
    input  wire                       uq_uc_take,
    output wire [2*`AF_FTQ_PTR_W-1:0] uc_uq_ftq_idx,
    output wire [     2*`AF_PC_W-1:0] uc_uq_pc,
    output wire [               15:0] uc_uq_uop_valid,
    output wire [               15:0] uc_uq_uop_ent,
    output wire [   16*`AF_UOP_W-1:0] uc_uq_uop,

    // Decode-path groups for fills
    input wire dec_uq_valid,
    input wire [7:0] dec_uq_uop_valid,
    input wire [8*`AF_UOP_W-1:0] dec_uq_uop,
    input wire [`AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    input wire [`AF_PC_W-1:0] dec_uq_pc,
    input wire dec_uq_done,
    input wire dec_uq_entry_done,
    input wire [2:0] dec_uq_way,
    input wire dec_uq_first,
    input wire dec_uq_evicted,
    input wire uq_dec_take,
    input wire [11:0] ftq_align_end_off,  // port 0 (bits 3:0) is the decode-path group's entry

    // Line evictions from the instruction cache
    input wire       ic_uc_inv_valid,
    input wire [5:0] ic_uc_inv_set,
    input wire [2:0] ic_uc_inv_way,

    // Escape-point status
    output wire [2:0] uc_status_escape,
    output wire       uc_status_train,
    output wire [7:0] uc_status_epoch
);

  localparam PC_W = `AF_PC_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam UOP_W = `AF_UOP_W;
  localparam WAYS = `AF_UC_WAYS;
  localparam WAY_W = `AF_UC_WAY_W;
  localparam SETS = `AF_UC_SETS;
  localparam SET_W = `AF_UC_SET_W;
  localparam TAG_W = `AF_UC_TAG_W;
  localparam OFF_W = `AF_OFF_W;
  localparam HW = `AF_BLOCK_HW;
  localparam WAY_UOPS = `AF_UC_WAY_UOPS;
  localparam ENTRY_UOPS = `AF_UC_ENTRY_UOPS;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam IC_WAY_W = `AF_IC_WAY_W;
  localparam SKID_DEPTH = 5;

  // Tag row fields
  localparam ADDR_W = 28;
  localparam TAG_START = 28;
  localparam TAG_TWO = 43;
  localparam TAG_SECOND = 44;

  // Data row fields: six micro-ops, then for a first way the cut and
  // count tables indexed by the requested end
  localparam DATA_W = 768;
  localparam DATA_CUT = WAY_UOPS * UOP_W;
  localparam DATA_UPTO = DATA_CUT + HW;
  localparam DATA_USED = DATA_UPTO + HW * OFF_W;

  integer row_bank;
  integer row_set;
  integer row_way;
  integer probe_way;
  integer partner_way;
  integer end_row;
  integer uop_index;

  function [WAY_W-1:0] encode;
    input [WAYS-1:0] onehot;
    integer i;
    begin
      encode = {WAY_W{1'b0}};
      for (i = 0; i < WAYS; i = i + 1) begin
        if (onehot[i]) begin
          encode = encode | i[WAY_W-1:0];
        end
      end
    end
  endfunction

  // Flushes that clear the cache
  wire clear = rs_valid && rs_flush &&
      (rs_flush_kind == `AF_FLUSH_FENCEI || rs_flush_kind == `AF_FLUSH_XLATE);

  // ---------------------------------------------------------------------
  // Entry state in flops
  // ---------------------------------------------------------------------

  reg [2*SETS*WAYS-1:0] valid_reg;
  reg [2*SETS*WAYS*IC_WAY_W-1:0] ic_way_reg;
  reg [2*SETS*WAYS-1:0] line_hi_reg;

  // ---------------------------------------------------------------------
  // Fill buffer
  // ---------------------------------------------------------------------

  wire [BLOCK_W-1:0] head_block;
  wire [OFF_W-1:0] head_start;
  wire [OFF_W-1:0] head_end;
  wire head_spill;
  wire [1:0] head_priv;
  wire [IC_WAY_W-1:0] head_ic_way;
  wire [OFF_W-1:0] head_count;
  wire [ENTRY_UOPS*UOP_W-1:0] head_uops;
  wire [1:0] issue_index;
  wire issue_valid;
  wire issue_drop;
  wire [BLOCK_W-1:0] issue_block;
  wire [OFF_W-1:0] issue_start;
  wire [OFF_W-1:0] issue_count;
  wire [HW-1:0] issue_cut;
  wire [HW*ENTRY_UOPS-1:0] issue_below;
  wire [3:0] slot_drop;
  wire [1:0] urgent_banks;
  wire fill_write;
  wire fill_due;
  wire fill_drop;

  reg inv_valid_reg;
  reg [5:0] inv_set_reg;
  reg [2:0] inv_way_reg;

  af_uc_fill u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .rs_valid         (rs_valid),
      .clear            (clear),
      .bpu_ovr_valid    (bpu_ovr_valid),
      .bpu_ovr_idx      (bpu_ovr_idx),
      .ctrl_uc_dis      (ctrl_uc_dis),
      .cur_priv         (cur_priv),
      .dec_uq_valid     (dec_uq_valid),
      .dec_uq_uop_valid (dec_uq_uop_valid),
      .dec_uq_uop       (dec_uq_uop),
      .dec_uq_ftq_idx   (dec_uq_ftq_idx),
      .dec_uq_block     (dec_uq_pc[PC_W-1:5]),
      .dec_uq_entry_done(dec_uq_entry_done),
      .dec_uq_way       (dec_uq_way),
      .dec_uq_first     (dec_uq_first),
      .dec_uq_evicted   (dec_uq_evicted),
      .uq_dec_take      (uq_dec_take),
      .align_end_off    (ftq_align_end_off[3:0]),
      .inv_valid        (ic_uc_inv_valid),
      .inv_set          (ic_uc_inv_set),
      .inv_way          (ic_uc_inv_way),
      .head_write       (fill_write),
      .head_due         (fill_due),
      .head_block       (head_block),
      .head_start       (head_start),
      .head_end         (head_end),
      .head_spill       (head_spill),
      .head_priv        (head_priv),
      .head_ic_way      (head_ic_way),
      .head_count       (head_count),
      .head_uops        (head_uops),
      .issue_index      (issue_index),
      .issue_valid      (issue_valid),
      .issue_drop       (issue_drop),
      .issue_block      (issue_block),
      .issue_start      (issue_start),
      .issue_count      (issue_count),
      .issue_cut        (issue_cut),
      .issue_below      (issue_below),
      .slot_drop        (slot_drop),
      .urgent_banks     (urgent_banks),
      .fill_drop        (fill_drop)
  );

  wire head_line_hi = head_block[SET_W+1];
  wire [ADDR_W-1:0] head_addr = head_block[BLOCK_W-1:SET_W+1];
  wire issue_bank = issue_block[0];
  wire [SET_W-1:0] issue_set = issue_block[SET_W:1];
  wire [ADDR_W-1:0] issue_addr = issue_block[BLOCK_W-1:SET_W+1];
  wire issue_two = issue_count > WAY_UOPS;

  // ---------------------------------------------------------------------
  // Lookup cycle
  // ---------------------------------------------------------------------

  wire [2:0] skid_count;
  wire [OFF_W:0] pair_room;
  reg [1:0] lk_valid_reg;
  reg write_reg;
  reg w_bank_reg;

  wire [1:0] lk_bank = {fetch_uc_pc[PC_W+5], fetch_uc_pc[5]};
  wire [2*SET_W-1:0] lk_set = {fetch_uc_pc[PC_W+6+:SET_W], fetch_uc_pc[6+:SET_W]};

  // A fill that has waited four cycles holds its bank against lookups, and
  // so does a fill in its write cycle, which a lookup would otherwise send
  // back to its probe after three cycles of work
  wire [1:0] fill_hold = urgent_banks | ({2{write_reg}} & {w_bank_reg, !w_bank_reg});
  wire [3:0] in_flight = {1'b0, skid_count} + {2'b00, lk_valid_reg[0]} +
      {2'b00, lk_valid_reg[1]} + 4'd2;
  wire space_ok = in_flight <= SKID_DEPTH;
  wire bank_held = (fetch_uc_valid[0] && fill_hold[lk_bank[0]]) ||
      (fetch_uc_valid[1] && fill_hold[lk_bank[1]]);

  assign uc_fetch_ready = rst_n && (fetch_uc_first || (space_ok && !bank_held));

  wire lk_accept = fetch_uc_valid[0] && uc_fetch_ready && !rs_valid;
  wire [1:0] lk_live = fetch_uc_valid & {2{lk_accept}};
  wire [1:0] bank_read;
  assign bank_read[0] = lk_accept && ((fetch_uc_valid[0] && !lk_bank[0]) ||
                                      (fetch_uc_valid[1] && !lk_bank[1]));
  assign bank_read[1] = lk_accept && ((fetch_uc_valid[0] && lk_bank[0]) ||
                                      (fetch_uc_valid[1] && lk_bank[1]));

  // Two lookups in one bank are of one block, so lookup 0's set serves both.
  // A bank is read only with lookup 0 valid, so the late valid bit stays off
  // the RAM address.
  wire [2*SET_W-1:0] read_set;
  assign read_set[0+:SET_W] = !lk_bank[0] ? lk_set[0+:SET_W] : lk_set[SET_W+:SET_W];
  assign read_set[SET_W+:SET_W] = lk_bank[0] ? lk_set[0+:SET_W] : lk_set[SET_W+:SET_W];

  // ---------------------------------------------------------------------
  // Fill sequence
  // ---------------------------------------------------------------------

  // A fill probes its set's tags, compares them, chooses its ways and is
  // written, in four cycles in which its bank takes no lookup. Hits of a
  // lookup before the probe reach the replacement state by the choice, and
  // no later hit of the bank can land before the write. Fills move through
  // these stages in order, one behind the other, and a fill of a set that an
  // older fill in flight holds waits for that fill's write.
  reg c_valid_reg;
  reg v_valid_reg;
  reg coarse_dis_reg;
  reg coarse_dis_q;
  reg c_bank_reg;
  reg [SET_W-1:0] c_set_reg;
  reg [ADDR_W-1:0] c_addr_reg;
  reg [OFF_W-1:0] c_start_reg;
  reg c_two_reg;
  reg [HW-1:0] c_cut_reg;
  reg v_bank_reg;
  reg [SET_W-1:0] v_set_reg;
  reg v_two_reg;
  reg [HW-1:0] v_cut_reg;
  reg [HW*OFF_W-1:0] v_upto_reg;
  reg [SET_W-1:0] w_set_reg;
  reg w_two_reg;
  reg [HW-1:0] w_cut_reg;
  reg [HW*OFF_W-1:0] w_upto_reg;
  wire escape_turn;
  wire epoch_last;
  reg restart_wait_reg;

  // Write: the oldest fill. Only a first lookup can take its bank.
  wire first_in_bank = fetch_uc_first && fetch_uc_valid[0] && !rs_valid &&
      (lk_bank[0] == w_bank_reg || (fetch_uc_valid[1] && lk_bank[1] == w_bank_reg));
  assign fill_write = write_reg && !slot_drop[0] && !first_in_bank &&
      ctrl_coarse_dis == coarse_dis_reg;
  wire w_abort = write_reg && !fill_write;
  assign fill_due = write_reg && ctrl_coarse_dis == coarse_dis_reg;

  // Choice: waits while an epoch closes, so that it sees the new escape
  // point, and from a restart until fetch presents a lookup
  wire [1:0] v_slot = {1'b0, write_reg};
  wire set_evicted = inv_valid_reg && inv_set_reg[SET_W-1:0] == v_set_reg;
  wire choose_go = v_valid_reg && !slot_drop[v_slot] && !bank_read[v_bank_reg] &&
      !set_evicted && !w_abort;
  wire choose_wait = escape_turn || (write_reg && epoch_last) || rs_valid || restart_wait_reg;
  wire choose_ok = choose_go && !choose_wait;
  wire choose_hold = choose_go && choose_wait;
  wire v_abort = v_valid_reg && !choose_go;

  // Compare
  wire [1:0] c_slot = {1'b0, write_reg} + {1'b0, v_valid_reg};
  wire compare_go = c_valid_reg && !slot_drop[c_slot] && !bank_read[c_bank_reg] &&
      !v_abort && !w_abort;
  wire compare_ok = compare_go && (!v_valid_reg || choose_ok);
  wire compare_hold = compare_go && !compare_ok;
  wire c_abort = c_valid_reg && !compare_go;

  // Probe: the oldest fill not in flight, unless an older one holds its set
  assign issue_index = c_slot + {1'b0, c_valid_reg};
  wire issue_same_set = (c_valid_reg && issue_bank == c_bank_reg && issue_set == c_set_reg) ||
      (v_valid_reg && issue_bank == v_bank_reg && issue_set == v_set_reg) ||
      (write_reg && issue_bank == w_bank_reg && issue_set == w_set_reg);
  wire probe = issue_valid && !issue_drop && !bank_read[issue_bank] &&
      !issue_same_set && (!c_valid_reg || compare_ok) && !c_abort && !v_abort && !w_abort;

  // CTRL bit 2 takes effect at the next choice
  always @(posedge clk) begin
    coarse_dis_q <= ctrl_coarse_dis;
  end

  // Hold the choice from a restart until fetch presents a lookup, so that
  // no write is due in the cycle of the first lookup, whose bank fetch does
  // not announce ahead
  always @(posedge clk) begin
    if (!rst_n) begin
      restart_wait_reg <= 1'b0;
    end else if (rs_valid) begin
      restart_wait_reg <= 1'b1;
    end else if (fetch_uc_valid[0]) begin
      restart_wait_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_valid_reg <= 2'b00;
      c_valid_reg  <= 1'b0;
      v_valid_reg  <= 1'b0;
      write_reg    <= 1'b0;
    end else begin
      lk_valid_reg <= lk_live;
      c_valid_reg  <= probe || compare_hold;
      v_valid_reg  <= compare_ok || choose_hold;
      write_reg    <= choose_ok;
    end
  end

  // Probe registers
  always @(posedge clk) begin
    if (probe) begin
      c_bank_reg  <= issue_bank;
      c_set_reg   <= issue_set;
      c_addr_reg  <= issue_addr;
      c_start_reg <= issue_start;
      c_two_reg   <= issue_two;
      c_cut_reg   <= issue_cut;
    end
  end

  // Lookup stage registers; the late end offset of a first lookup is used only from here
  reg [2*PC_W-1:0] lk_pc_reg;
  reg [2*OFF_W-1:0] lk_end_reg;
  reg [2*PTR_W-1:0] lk_idx_reg;
  reg [1:0] lk_priv_reg;
  reg lk_follow_reg;

  // Lookup 1 starts at 0 in the block after lookup 0's
  wire [BLOCK_W-1:0] lk_next_block = fetch_uc_pc[PC_W-1:5] + 1'b1;
  wire lk_follow = fetch_uc_valid[1] && fetch_uc_pc[PC_W+1+:OFF_W] == {OFF_W{1'b0}} &&
      fetch_uc_pc[2*PC_W-1:PC_W+5] == lk_next_block;

  // Decode each end offset for the hit compare. The hit takes its own copy,
  // so the count and fit selects do not load the registers the hit path
  // starts from.
  reg [2*HW-1:0] lk_end_hot_reg;
  reg [2*HW-1:0] lk_end_le_reg;
  reg [2*HW-1:0] end_hot;
  reg [2*HW-1:0] end_le;
  integer end_port;
  integer end_bit;
  always @* begin
    for (end_port = 0; end_port < 2; end_port = end_port + 1) begin
      for (end_bit = 0; end_bit < HW; end_bit = end_bit + 1) begin
        end_hot[end_port*HW+end_bit] = fetch_uc_end_off[end_port*OFF_W+:OFF_W] == end_bit[OFF_W-1:0];
        end_le[end_port*HW+end_bit] = fetch_uc_end_off[end_port*OFF_W+:OFF_W] <= end_bit[OFF_W-1:0];
      end
    end
  end

  // Load these every cycle. They are read only in the cycle after an
  // accepted lookup, and an enable would bring the late restart to them.
  always @(posedge clk) begin
    lk_pc_reg <= fetch_uc_pc;
    lk_end_reg <= fetch_uc_end_off;
    lk_end_hot_reg <= end_hot;
    lk_end_le_reg <= end_le;
    lk_idx_reg <= fetch_uc_ftq_idx;
    lk_priv_reg <= cur_priv;
    lk_follow_reg <= lk_follow;
  end

  // ---------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------

  wire [2*WAYS*TAG_W-1:0] tag_rd_data;
  wire [2*WAYS*DATA_W-1:0] data_rd_data;
  wire [2*WAYS-1:0] tag_wr_en;
  wire [WAYS*TAG_W-1:0] tag_wr_data;
  wire [WAYS*DATA_W-1:0] data_wr_data;

  // Point the data RAM at the write set while a write is due in its bank.
  // No write is due when a first lookup comes, because no fill is chosen
  // from the restart before it until a lookup is presented (asserted). The
  // pick therefore uses registers alone, which keeps the restart and the
  // lookup valid off the data RAM address.
  wire [1:0] data_wr_pick = {2{write_reg}} & {w_bank_reg, !w_bank_reg};

  wire [1:0] tag_rd_en = bank_read | ({2{probe}} & {issue_bank, !issue_bank});
  wire [2*SET_W-1:0] tag_rd_set = {
    bank_read[1] ? read_set[SET_W+:SET_W] : issue_set, bank_read[0] ? read_set[0+:SET_W] : issue_set
  };

  af_uc_array #(
      .DATA_W(DATA_W)
  ) u_array (
      .clk         (clk),
      .tag_rd_en   (tag_rd_en),
      .tag_rd_set  (tag_rd_set),
      .tag_rd_data (tag_rd_data),
      .tag_wr_en   (tag_wr_en),
      .tag_wr_set  (w_set_reg),
      .tag_wr_data (tag_wr_data),
      .data_rd_en  (bank_read),
      .data_rd_set (read_set),
      .data_wr_pick(data_wr_pick),
      .data_rd_data(data_rd_data),
      .data_wr_en  (tag_wr_en),
      .data_wr_set (w_set_reg),
      .data_wr_data(data_wr_data)
  );

  // ---------------------------------------------------------------------
  // Result cycle: compare and select
  // ---------------------------------------------------------------------

  wire [1:0] hit;
  wire [1:0] spill;
  wire [2*WAY_W-1:0] hit_first;
  wire [2*WAY_W-1:0] hit_second;
  wire [1:0] hit_two;
  wire [1:0] hit_fits;
  wire [2*OFF_W-1:0] hit_count;
  wire [2*ENTRY_UOPS*UOP_W-1:0] hit_uops;
  wire [2*PC_W-1:0] lk_key_pc;

  // Valid bits of each lookup's set as they were before this cycle
  wire [2*WAYS-1:0] lk_row_valid = {
    valid_reg[{lk_pc_reg[PC_W+5], lk_pc_reg[PC_W+6+:SET_W]}*WAYS+:WAYS],
    valid_reg[{lk_pc_reg[5], lk_pc_reg[6+:SET_W]}*WAYS+:WAYS]
  };

  af_uc_lookup #(
      .DATA_W(DATA_W)
  ) u_lookup (
      .lk_first_valid(lk_valid_reg[0]),
      .lk_pc         (lk_pc_reg),
      .lk_end        (lk_end_reg),
      .lk_end_hot    (lk_end_hot_reg),
      .lk_end_le     (lk_end_le_reg),
      .lk_priv       (lk_priv_reg),
      .lk_follow     (lk_follow_reg),
      .tag_rd_data   (tag_rd_data),
      .data_rd_data  (data_rd_data),
      .lk_row_valid  (lk_row_valid),
      .pair_room     (pair_room),
      .hit           (hit),
      .spill         (spill),
      .hit_first     (hit_first),
      .hit_second    (hit_second),
      .hit_two       (hit_two),
      .hit_fits      (hit_fits),
      .hit_count     (hit_count),
      .hit_uops      (hit_uops),
      .lk_key_pc     (lk_key_pc)
  );

  wire [1:0] lk_hit = lk_valid_reg & hit;

  assign uc_fetch_hit   = lk_hit;
  assign uc_fetch_spill = lk_hit & spill;

  // ---------------------------------------------------------------------
  // Output toward the queue
  // ---------------------------------------------------------------------

  af_uc_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .rs_valid       (rs_valid),
      .hit_valid      (lk_hit),
      .hit_uops       (hit_uops),
      .hit_count      (hit_count),
      .hit_ftq_idx    (lk_idx_reg),
      .hit_pc         (lk_key_pc),
      .pair_room      (pair_room),
      .hit_fits       (hit_fits),
      .skid_count     (skid_count),
      .uc_uq_valid    (uc_uq_valid),
      .uq_uc_take     (uq_uc_take),
      .uc_uq_ftq_idx  (uc_uq_ftq_idx),
      .uc_uq_pc       (uc_uq_pc),
      .uc_uq_uop_valid(uc_uq_uop_valid),
      .uc_uq_uop_ent  (uc_uq_uop_ent),
      .uc_uq_uop      (uc_uq_uop)
  );

  // ---------------------------------------------------------------------
  // Replacement
  // ---------------------------------------------------------------------

  // Hits are applied in the cycle after their result cycle
  reg [1:0] rep_hit_reg;
  reg [1:0] rep_bank_reg;
  reg [2*SET_W-1:0] rep_bank_set_reg;
  reg [2*WAY_W-1:0] rep_first_reg;
  reg [2*WAY_W-1:0] rep_second_reg;
  reg [1:0] rep_two_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rep_hit_reg <= 2'b00;
    end else begin
      rep_hit_reg <= lk_hit;
    end
  end

  always @(posedge clk) begin
    rep_bank_reg <= {lk_pc_reg[PC_W+5], lk_pc_reg[5]};
  end

  // Pick each bank's hit set a cycle early. Two lookups in one bank are of
  // one block, so lookup 0's set serves a bank that it reads, and lookup 1's
  // set the other, whatever the hits.
  wire [2*SET_W-1:0] rep_bank_set_next = lk_pc_reg[5] ?
      {lk_pc_reg[6+:SET_W], lk_pc_reg[PC_W+6+:SET_W]} :
      {lk_pc_reg[PC_W+6+:SET_W], lk_pc_reg[6+:SET_W]};

  always @(posedge clk) begin
    rep_bank_set_reg <= rep_bank_set_next;
    rep_first_reg <= hit_first;
    rep_second_reg <= hit_second;
    rep_two_reg <= hit_two;
  end

  // Count the micro-ops at or below each requested end over two cycles; the
  // masks are prefixes, because pc_off never decreases along the entry
  reg [HW*ENTRY_UOPS-1:0] fill_below_reg;
  reg [HW*OFF_W-1:0] upto;

  always @(posedge clk) begin
    if (probe) begin
      fill_below_reg <= issue_below;
    end
  end

  always @(*) begin
    upto = {HW * OFF_W{1'b0}};
    for (end_row = 0; end_row < HW; end_row = end_row + 1) begin
      for (uop_index = 0; uop_index < ENTRY_UOPS; uop_index = uop_index + 1) begin
        if (fill_below_reg[end_row*ENTRY_UOPS+uop_index]) begin
          upto[end_row*OFF_W+:OFF_W] = uop_index[OFF_W-1:0] + 1'b1;
        end
      end
    end
  end

  // Compare stage: the probed tags of the fill's set
  wire [WAYS*TAG_W-1:0] probe_tags = tag_rd_data[c_bank_reg*WAYS*TAG_W+:WAYS*TAG_W];
  wire [WAYS-1:0] probe_valid = valid_reg[{c_bank_reg, c_set_reg}*WAYS+:WAYS];

  // Find a present entry of the same key, and the other way of each two-way entry
  reg [WAYS-1:0] key_match;
  reg [WAYS*WAYS-1:0] same_entry;
  always @(*) begin
    for (probe_way = 0; probe_way < WAYS; probe_way = probe_way + 1) begin
      key_match[probe_way] = probe_valid[probe_way] &&
          probe_tags[probe_way*TAG_W+:ADDR_W] == c_addr_reg &&
          probe_tags[probe_way*TAG_W+TAG_START+:OFF_W] == c_start_reg;
      for (partner_way = 0; partner_way < WAYS; partner_way = partner_way + 1) begin
        same_entry[probe_way*WAYS+partner_way] = probe_way != partner_way &&
            probe_tags[probe_way*TAG_W+TAG_TWO] &&
            probe_tags[probe_way*TAG_W+:ADDR_W+OFF_W] ==
            probe_tags[partner_way*TAG_W+:ADDR_W+OFF_W];
      end
    end
  end

  // Ways of the set that an invalidation clears at the end of this cycle
  reg [WAYS-1:0] probe_evicted;
  always @(*) begin
    for (probe_way = 0; probe_way < WAYS; probe_way = probe_way + 1) begin
      probe_evicted[probe_way] = inv_valid_reg && inv_set_reg[SET_W-1:0] == c_set_reg &&
          line_hi_reg[{c_bank_reg, c_set_reg}*WAYS+probe_way] == inv_set_reg[SET_W] &&
          ic_way_reg[({c_bank_reg, c_set_reg}*WAYS+probe_way)*IC_WAY_W+:IC_WAY_W] == inv_way_reg;
    end
  end

  reg [WAYS-1:0] row_valid_reg;
  reg [WAYS-1:0] key_match_reg;
  reg [WAYS*WAYS-1:0] same_entry_reg;

  always @(posedge clk) begin
    if (compare_ok) begin
      row_valid_reg  <= probe_valid & ~probe_evicted;
      key_match_reg  <= key_match;
      same_entry_reg <= same_entry;
      v_bank_reg     <= c_bank_reg;
      v_set_reg      <= c_set_reg;
      v_two_reg      <= c_two_reg;
      v_cut_reg      <= c_cut_reg;
      v_upto_reg     <= upto;
    end
  end

  // Choice stage: a present entry of the key is invalidated first
  wire [WAYS-1:0] fill_row_valid = row_valid_reg & ~key_match_reg;
  reg [WAYS*WAYS-1:0] fill_partner;
  always @(*) begin
    for (probe_way = 0; probe_way < WAYS; probe_way = probe_way + 1) begin
      fill_partner[probe_way*WAYS+:WAYS] = same_entry_reg[probe_way*WAYS+:WAYS] &
          fill_row_valid & {WAYS{fill_row_valid[probe_way]}};
    end
  end

  wire [WAY_W-1:0] escape;
  wire coarse_en;
  wire [2*WAYS-1:0] victim_first;
  wire [2*WAYS-1:0] victim_second;
  wire [2*WAYS-1:0] victim_freed;
  reg [WAY_W-1:0] way_a_reg;
  reg [WAY_W-1:0] way_b_reg;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < 2; bank_index = bank_index + 1) begin : g_replace
      wire [1:0] hit_here = rep_hit_reg & {
        rep_bank_reg[1] == bank_index[0], rep_bank_reg[0] == bank_index[0]
      };

      af_uc_replace u_replace (
          .clk           (clk),
          .rst_n         (rst_n),
          .hit_valid     (hit_here),
          .hit_set       (rep_bank_set_reg[bank_index*SET_W+:SET_W]),
          .hit_set_next  (rep_bank_set_next[bank_index*SET_W+:SET_W]),
          .hit_first     (rep_first_reg),
          .hit_two       (rep_two_reg),
          .hit_second    (rep_second_reg),
          .fill_capture  (compare_ok),
          .fill_set      (c_set_reg),
          .choice_two    (v_two_reg),
          .fill_row_valid(fill_row_valid),
          .fill_partner  (fill_partner),
          .escape        (escape),
          .coarse_en     (coarse_en),
          .victim_first  (victim_first[bank_index*WAYS+:WAYS]),
          .victim_second (victim_second[bank_index*WAYS+:WAYS]),
          .victim_freed  (victim_freed[bank_index*WAYS+:WAYS]),
          .fill_advance  (choose_ok),
          .fill_valid    (fill_write && w_bank_reg == bank_index[0]),
          .fill_two      (w_two_reg),
          .fill_first    (way_a_reg),
          .fill_second   (way_b_reg)
      );
    end
  endgenerate

  wire [ WAYS-1:0] choice_first = victim_first[v_bank_reg*WAYS+:WAYS];
  wire [ WAYS-1:0] choice_second = victim_second[v_bank_reg*WAYS+:WAYS];
  wire [ WAYS-1:0] choice_ways = choice_first | (v_two_reg ? choice_second : {WAYS{1'b0}});
  wire [WAY_W-1:0] choice_a = encode(choice_first);
  wire [WAY_W-1:0] choice_b = encode(choice_second);

  reg  [ WAYS-1:0] fill_ways;
  reg  [ WAYS-1:0] fill_new_valid;

  always @(posedge clk) begin
    if (choose_ok) begin
      way_a_reg      <= choice_a;
      way_b_reg      <= choice_b;
      fill_ways      <= choice_ways;
      fill_new_valid <= (fill_row_valid & ~victim_freed[v_bank_reg*WAYS+:WAYS]) | choice_ways;
      coarse_dis_reg <= coarse_dis_q;
      w_bank_reg     <= v_bank_reg;
      w_set_reg      <= v_set_reg;
      w_two_reg      <= v_two_reg;
      w_cut_reg      <= v_cut_reg;
      w_upto_reg     <= v_upto_reg;
    end
  end

  wire [WAY_W-1:0] way_a = way_a_reg;
  wire [WAY_W-1:0] way_b = way_b_reg;

  // Tag and data rows of the fill
  wire [TAG_SECOND-1:0] fill_tag = {
    w_two_reg, head_count, head_priv, head_spill, head_end, head_start, head_addr
  };
  wire [DATA_W-1:0] fill_first_row = {
    {DATA_W - DATA_USED{1'b0}}, w_upto_reg, w_cut_reg, head_uops[0+:WAY_UOPS*UOP_W]
  };
  wire [DATA_W-1:0] fill_second_row = {
    {DATA_W - WAY_UOPS * UOP_W{1'b0}}, head_uops[WAY_UOPS*UOP_W+:WAY_UOPS*UOP_W]
  };

  genvar way_index;
  generate
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_fill_way
      wire is_first = way_a == way_index;
      assign tag_wr_data[way_index*TAG_W+:TAG_W] = {1'b0, !is_first, fill_tag};
      assign data_wr_data[way_index*DATA_W+:DATA_W] = is_first ? fill_first_row : fill_second_row;
      assign tag_wr_en[way_index] = fill_write && !w_bank_reg && fill_ways[way_index];
      assign tag_wr_en[WAYS+way_index] = fill_write && w_bank_reg && fill_ways[way_index];
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Valid bits, invalidation and clear
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      inv_valid_reg <= 1'b0;
    end else begin
      inv_valid_reg <= ic_uc_inv_valid;
    end
  end

  always @(posedge clk) begin
    inv_set_reg <= ic_uc_inv_set;
    inv_way_reg <= ic_uc_inv_way;
  end

  reg [2*SETS*WAYS-1:0] valid_next;
  reg [2*SETS*WAYS*IC_WAY_W-1:0] ic_way_next;
  reg [2*SETS*WAYS-1:0] line_hi_next;
  reg fill_here;
  reg evicted;
  integer slot;

  // A fill's new ways win over a notice that matched their old line
  always @(*) begin
    valid_next   = valid_reg;
    ic_way_next  = ic_way_reg;
    line_hi_next = line_hi_reg;
    for (row_bank = 0; row_bank < 2; row_bank = row_bank + 1) begin
      for (row_set = 0; row_set < SETS; row_set = row_set + 1) begin
        fill_here = fill_write && w_bank_reg == row_bank[0] && w_set_reg == row_set[SET_W-1:0];
        for (row_way = 0; row_way < WAYS; row_way = row_way + 1) begin
          slot = (row_bank * SETS + row_set) * WAYS + row_way;
          evicted = inv_valid_reg && inv_set_reg[SET_W-1:0] == row_set[SET_W-1:0] &&
              line_hi_reg[slot] == inv_set_reg[SET_W] &&
              ic_way_reg[slot*IC_WAY_W+:IC_WAY_W] == inv_way_reg;
          if (fill_here) begin
            valid_next[slot] = fill_ways[row_way] || (fill_new_valid[row_way] && !evicted);
          end else begin
            valid_next[slot] = valid_reg[slot] && !evicted;
          end
          if (fill_here && fill_ways[row_way]) begin
            ic_way_next[slot*IC_WAY_W+:IC_WAY_W] = head_ic_way;
            line_hi_next[slot] = head_line_hi;
          end
        end
      end
    end
    if (clear) begin
      valid_next = {2 * SETS * WAYS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {2 * SETS * WAYS{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    ic_way_reg  <= ic_way_next;
    line_hi_reg <= line_hi_next;
  end

  // ---------------------------------------------------------------------
  // Escape-point controller
  // ---------------------------------------------------------------------

  generate
    if (COARSE_REPLACE_EN != 0) begin : g_escape
      wire [1:0] hit_events = {1'b0, lk_hit[0]} + {1'b0, lk_hit[1]};
      wire [2:0] escape_point;
      wire train;
      wire [7:0] epoch;

      af_uc_escape #(
          .EPOCH_FILLS(EPOCH_FILLS),
          .HOLD_EPOCHS(HOLD_EPOCHS)
      ) u_escape (
          .clk        (clk),
          .rst_n      (rst_n),
          .hit_count  (hit_events),
          .fill       (fill_write),
          .escape     (escape_point),
          .escape_turn(escape_turn),
          .epoch_last (epoch_last),
          .train      (train),
          .epoch      (epoch)
      );

      assign escape           = escape_point;
      assign coarse_en        = !coarse_dis_q;
      assign uc_status_escape = escape_point;
      assign uc_status_train  = train;
      assign uc_status_epoch  = epoch;
    end else begin : g_lru
      assign escape           = {WAY_W{1'b0}};
      assign escape_turn      = 1'b0;
      assign epoch_last       = 1'b0;
      assign coarse_en        = 1'b0;
      assign uc_status_escape = 3'd0;
      assign uc_status_train  = 1'b0;
      assign uc_status_epoch  = 8'd0;
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Trace points
  // ---------------------------------------------------------------------

  wire [1:0] uc_lk_valid = lk_valid_reg;
  wire [2*PC_W-1:0] uc_lk_pc = lk_key_pc;
  wire [2*OFF_W-1:0] uc_lk_end_off = lk_end_reg;
  wire [1:0] uc_lk_priv = lk_priv_reg;
  wire [1:0] uc_lk_hit = lk_hit;
  wire [2*WAY_W-1:0] uc_lk_way = hit_first;
  wire uc_fill_valid = fill_write;
  wire [PC_W-1:0] uc_fill_pc = {head_block, head_start, 1'b0};
  wire [OFF_W-1:0] uc_fill_end_off = head_end;
  wire [OFF_W-1:0] uc_fill_count = head_count;
  wire [1:0] uc_fill_priv = head_priv;
  wire [IC_WAY_W-1:0] uc_fill_ic_way = head_ic_way;
  wire [2*WAY_W-1:0] uc_fill_way = {w_two_reg ? way_b : {WAY_W{1'b0}}, way_a};
  wire uc_fill_drop = fill_drop;

endmodule
