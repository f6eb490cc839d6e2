// Micro-op queue

`include "af_defines.vh"

module af_uop_queue #(
    parameter UOP_CACHE_EN = 1
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     rs_valid,
    input wire                     rs_internal,
    input wire [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input wire                     bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire [    `AF_OFF_W-1:0] bpu_ovr_end_off,
    input wire                     bpu_ovr_taken,
    input wire [     `AF_PC_W-1:0] bpu_ovr_target,

    // Decode path
    input  wire                               dec_uq_valid,
    output wire                               uq_dec_ready,
    output wire                               uq_dec_take,
    input  wire [          `AF_DEC_LANES-1:0] dec_uq_uop_valid,
    input  wire [`AF_DEC_LANES*`AF_UOP_W-1:0] dec_uq_uop,
    input  wire [          `AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    input  wire [               `AF_PC_W-1:0] dec_uq_pc,
    input  wire                               dec_uq_done,
    input  wire                               dec_uq_entry_done,
    input  wire [           `AF_IC_WAY_W-1:0] dec_uq_way,
    input  wire                               dec_uq_first,

    // Micro-op cache path
    input  wire [                          1:0] uc_uq_valid,
    output wire                                 uq_uc_take,
    input  wire [          2*`AF_FTQ_PTR_W-1:0] uc_uq_ftq_idx,
    input  wire [               2*`AF_PC_W-1:0] uc_uq_pc,
    input  wire [          2*`AF_DEC_LANES-1:0] uc_uq_uop_valid,
    input  wire [          2*`AF_DEC_LANES-1:0] uc_uq_uop_ent,
    input  wire [2*`AF_DEC_LANES*`AF_UOP_W-1:0] uc_uq_uop,

    // FTQ reads
    output wire [              3*`AF_FTQ_PTR_W-1:0] uq_align_idx,
    input  wire [                  3*`AF_OFF_W-1:0] ftq_align_end_off,
    input  wire [                              2:0] ftq_align_taken,
    output reg  [`AF_GRP_ENTRIES*`AF_FTQ_PTR_W-1:0] uq_grp_idx,
    input  wire [     `AF_GRP_ENTRIES*`AF_PC_W-1:0] ftq_grp_start_pc,
    input  wire [     `AF_GRP_ENTRIES*`AF_PC_W-1:0] ftq_grp_target,

    // Internal restart
    output wire                     uq_bnd_valid,
    output wire [`AF_FTQ_IDX_W-1:0] uq_bnd_ftq_idx,
    output wire [     `AF_PC_W-1:0] uq_bnd_target,

    // Rename lanes
    output wire [                `AF_DEC_LANES-1:0] m_uop_valid,
    input  wire                                     m_uop_ready,
    output wire [      `AF_DEC_LANES*`AF_UOP_W-1:0] m_uop_data,
    output wire [  `AF_DEC_LANES*`AF_FTQ_IDX_W-1:0] m_uop_ftq_idx,
    output wire [                `AF_DEC_LANES-1:0] m_uop_last,
    output wire [                `AF_DEC_LANES-1:0] m_uop_taken,
    output wire [              `AF_GRP_ENTRIES-1:0] m_grp_valid,
    output wire [`AF_GRP_ENTRIES*`AF_FTQ_IDX_W-1:0] m_grp_ftq_idx,
    output wire [     `AF_GRP_ENTRIES*`AF_PC_W-1:0] m_grp_start_pc,
    output wire [     `AF_GRP_ENTRIES*`AF_PC_W-1:0] m_grp_target
);

  localparam LANES = `AF_DEC_LANES;
  localparam WIDE = (UOP_CACHE_EN != 0) ? 2 * `AF_DEC_LANES : `AF_DEC_LANES;
  localparam UOP_W = `AF_UOP_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam IDX_W = `AF_FTQ_IDX_W;
  localparam ENTRIES = `AF_GRP_ENTRIES;
  localparam PC_W = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam DEPTH = `AF_UQ_DEPTH;
  localparam ROWS = `AF_UQ_DEPTH / `AF_DEC_LANES;
  localparam CNT_W = `AF_UQ_CNT_W;
  localparam [2:0] LAST_ROW = ROWS[2:0] - 3'd1;
  localparam BLOCK_LSB = 5;
  localparam BLOCK_W = PC_W - BLOCK_LSB;
  localparam HW_W = PC_W - 1;

  // Slot layout: payload, FTQ index, first slot of its entry, last, taken
  localparam SLOT_IDX = UOP_W;
  localparam SLOT_START = UOP_W + PTR_W;
  localparam SLOT_LAST = UOP_W + PTR_W + 1;
  localparam SLOT_TAKEN = UOP_W + PTR_W + 2;
  localparam SLOT_W = UOP_W + PTR_W + 3;

  // Head window: FTQ index and entry start of the eight slots at the head
  localparam WIN_W = PTR_W + 1;
  localparam WIN_START = SLOT_START - SLOT_IDX;

  // Position of a slot as {row, bank}
  localparam POS_W = 6;
  localparam WIDE_SEL_W = (WIDE > LANES) ? 4 : 3;

  // These ports carry what the micro-op cache fill needs, which watches them
  // beside the queue. Bit 0 of a PC is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fill_unused = ^{dec_uq_done, dec_uq_way, dec_uq_first, dec_uq_pc[0], uc_uq_pc[PC_W], uc_uq_pc[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Younger means (p - ref) mod 64 in 1..32
  function younger;
    input [PTR_W-1:0] p;
    input [PTR_W-1:0] ref_idx;
    reg [PTR_W-1:0] diff;
    begin
      diff    = p - ref_idx;
      younger = (diff != {PTR_W{1'b0}}) && (diff <= (1 << (PTR_W - 1)));
    end
  endfunction

  function [3:0] count_group;
    input [LANES-1:0] bits;
    integer n;
    begin
      count_group = 4'd0;
      for (n = 0; n < LANES; n = n + 1) begin
        count_group = count_group + {3'd0, bits[n]};
      end
    end
  endfunction

  function [2:0] row_after;
    input [2:0] row;
    begin
      row_after = (row == LAST_ROW) ? 3'd0 : row + 3'd1;
    end
  endfunction

  // Step a {row, bank} position forward by 0 to 16 slots
  function [POS_W-1:0] advance;
    input [POS_W-1:0] pos;
    input [4:0] step;
    reg [4:0] bank_sum;
    reg [2:0] row;
    begin
      bank_sum = {2'd0, pos[2:0]} + step;
      row      = pos[5:3];
      if (bank_sum[4]) begin
        row = row_after(row_after(row));
      end else if (bank_sum[3]) begin
        row = row_after(row);
      end
      advance = {row, bank_sum[2:0]};
    end
  endfunction

  // Test next == block + 1 without the carry chain of an adder. Each bit of
  // block ^ next must equal the carry into it, which is one at bit 0 and
  // block & ~next from the bit below elsewhere.
  function block_follows;
    input [BLOCK_W-1:0] block;
    input [BLOCK_W-1:0] next;
    reg [BLOCK_W-1:0] carry;
    begin
      carry         = {block[BLOCK_W-2:0] & ~next[BLOCK_W-2:0], 1'b1};
      block_follows = ((block ^ next) == carry);
    end
  endfunction

  // The address after a micro-op, in halfwords
  function [HW_W-1:0] after_uop;
    input [BLOCK_W-1:0] block;
    input [BLOCK_W-1:0] block_next;
    input [OFF_W-1:0] pc_off;
    input [2:0] hw_len;
    reg [OFF_W:0] reach;
    begin
      reach     = {1'b0, pc_off} + {2'd0, hw_len};
      after_uop = {reach[OFF_W] ? block_next : block, reach[OFF_W-1:0]};
    end
  endfunction

  // An entry continues the previous one when it starts at the address after
  // the previous entry's last micro-op, or at halfword 0 of the block whose
  // halfword 1 that is
  function continues;
    input [HW_W-1:0] after;
    input [HW_W-1:0] start;
    begin
      continues = (start == after) ||
                  ((after[OFF_W-1:0] == 4'd1) && (start[OFF_W-1:0] == 4'd0) &&
                   (start[HW_W-1:OFF_W] == after[HW_W-1:OFF_W]));
    end
  endfunction

  // An entry delivers no micro-op when its end offset is below its first
  // halfword, which is halfword 1 for the successor of a straddler. Such an
  // entry can never get a last micro-op, so it fails the boundary check.
  function empty_range;
    input [HW_W-1:0] after;
    input [HW_W-1:0] start;
    input [OFF_W-1:0] end_off;
    reg straddle_next;
    begin
      straddle_next = (after[OFF_W-1:0] == 4'd1) && (start[OFF_W-1:0] == 4'd0) &&
                      (start[HW_W-1:OFF_W] == after[HW_W-1:OFF_W]);
      empty_range = straddle_next ? (end_off == 4'd0) : (end_off < start[OFF_W-1:0]);
    end
  endfunction

  // State
  reg  [        POS_W-1:0] head_reg;
  reg  [        POS_W-1:0] head_next;
  reg  [        POS_W-1:0] tail_reg;
  reg  [        POS_W-1:0] tail_next;
  reg  [        CNT_W-1:0] count_reg;
  reg  [        CNT_W-1:0] count_next;
  reg                      ready_reg;
  reg                      ready_next;
  reg                      ready_wide_reg;
  reg                      ready_wide_next;
  reg  [        PTR_W-1:0] last_write_reg;
  reg  [        PTR_W-1:0] last_write_next;
  reg  [        PTR_W-1:0] last_write_pass;
  reg  [        PTR_W-1:0] expect_reg;
  reg  [        PTR_W-1:0] expect_next;
  reg                      sync_reg;
  reg                      sync_next;
  reg                      stop_reg;
  reg                      stop_next;
  reg  [        LANES-1:0] out_valid_reg;
  reg  [        LANES-1:0] out_valid_next;
  reg  [      ENTRIES-1:0] out_grp_valid_reg;
  reg  [      ENTRIES-1:0] out_grp_valid_next;
  reg  [  LANES*WIN_W-1:0] window_reg;
  reg  [  LANES*WIN_W-1:0] window_next;

  // Boundary check state: the last micro-op written and the entry it ended
  reg                      check_reg;
  reg                      check_next;
  reg                      open_any_reg;
  reg                      open_any_next;
  reg  [         HW_W-1:0] after_reg;
  reg  [         HW_W-1:0] after_next;

  // Internal restart
  reg                      bnd_valid_reg;
  reg                      bnd_valid_next;
  reg  [        IDX_W-1:0] bnd_idx_reg;
  reg  [        IDX_W-1:0] bnd_idx_next;
  reg  [         HW_W-1:0] bnd_target_reg;
  reg  [         HW_W-1:0] bnd_target_next;

  // Output data registers, loaded whenever the lanes are free
  reg  [  LANES*UOP_W-1:0] out_uop_reg;
  reg  [  LANES*IDX_W-1:0] out_idx_reg;
  reg  [        LANES-1:0] out_last_reg;
  reg  [        LANES-1:0] out_taken_reg;
  reg  [ENTRIES*IDX_W-1:0] out_grp_idx_reg;
  reg  [ ENTRIES*PC_W-1:0] out_grp_start_pc_reg;
  reg  [ ENTRIES*PC_W-1:0] out_grp_target_reg;

  // A port restart empties the queue and the lanes. The internal restart
  // keeps both, because everything queued is older than the failing entry
  // and a group at the lanes must hold until it is taken.
  wire                     rs_empty = rs_valid && !rs_internal;

  // Pick the entry expected next
  wire [        PTR_W-1:0] expect_idx = sync_reg ? ftq_tail : expect_reg;

  wire [        PTR_W-1:0] uc_idx0 = uc_uq_ftq_idx[PTR_W-1:0];
  wire [        PTR_W-1:0] uc_idx1 = uc_uq_ftq_idx[2*PTR_W-1:PTR_W];
  wire [         HW_W-1:0] dec_start_hw = dec_uq_pc[PC_W-1:1];
  wire [         HW_W-1:0] uc_start_hw0 = uc_uq_pc[PC_W-1:1];
  wire [         HW_W-1:0] uc_start_hw1 = uc_uq_pc[2*PC_W-1:PC_W+1];

  assign uq_align_idx = {uc_idx1, uc_idx0, dec_uq_ftq_idx};

  // A group that arrives in the cycle of its entry's override is trimmed to
  // the new end. The FTQ read shows the old fields until the cycle after.
  wire dec_ovr = bpu_ovr_valid && (bpu_ovr_idx == dec_uq_ftq_idx);
  wire [OFF_W-1:0] dec_end = dec_ovr ? bpu_ovr_end_off : ftq_align_end_off[OFF_W-1:0];
  wire [OFF_W-1:0] uc_end0 = ftq_align_end_off[2*OFF_W-1:OFF_W];
  wire [OFF_W-1:0] uc_end1 = ftq_align_end_off[3*OFF_W-1:2*OFF_W];
  wire dec_taken = dec_ovr ? bpu_ovr_taken : ftq_align_taken[0];
  wire uc_taken0 = ftq_align_taken[1];
  wire uc_taken1 = ftq_align_taken[2];

  // Check the order of both paths. A group or entry that is not the one
  // expected waits on its path, unless the queue has stopped.
  wire dec_in_order = (dec_uq_ftq_idx == expect_idx);
  wire uc_in_order = (uc_idx0 == expect_idx);
  wire dec_ovr_drop = bpu_ovr_valid && younger(dec_uq_ftq_idx, bpu_ovr_idx);
  wire start_entry = (dec_uq_ftq_idx != last_write_reg);
  wire uc_start = (uc_idx0 != last_write_reg);

  // Check the first group or entry that continues the previous entry
  wire dec_bnd_fail = check_reg && start_entry && (!continues(
      after_reg, dec_start_hw
  ) || empty_range(
      after_reg, dec_start_hw, dec_end
  ));
  wire uc_bnd_fail = check_reg && uc_start && (!continues(
      after_reg, uc_start_hw0
  ) || empty_range(
      after_reg, uc_start_hw0, uc_end0
  ));

  wire dec_offer = dec_uq_valid && ready_reg && dec_in_order && !stop_reg && !dec_ovr_drop;
  wire uc_offer = (UOP_CACHE_EN != 0) && uc_uq_valid[0] && ready_wide_reg && uc_in_order && !stop_reg &&
                  !bpu_ovr_valid;
  wire grp_pass = dec_offer && !dec_bnd_fail;
  wire uc_pass = uc_offer && !uc_bnd_fail;
  wire any_pass = grp_pass || uc_pass;
  wire grp_write = grp_pass && !rs_valid;
  wire uc_write = uc_pass && !rs_valid;
  wire any_write = grp_write || uc_write;
  wire uc_select = (UOP_CACHE_EN != 0) && uc_uq_valid[0] && uc_in_order;

  assign uq_dec_ready = rst_n && ready_reg && (dec_in_order || stop_reg);
  assign uq_dec_take = rst_n && grp_write;
  assign uq_uc_take = rst_n && (uc_write || ((UOP_CACHE_EN != 0) && uc_uq_valid[0] && stop_reg && !rs_valid));

  // Merge the two paths into one write of up to sixteen lanes
  wire [      WIDE-1:0] dec_valid_wide;
  wire [WIDE*UOP_W-1:0] dec_uop_wide;
  wire [      WIDE-1:0] ent_before = {uc_uq_uop_ent[WIDE-2:0], 1'b0};

  // Without the micro-op cache the write is eight lanes wide, and the upper
  // lanes of its ports are left unread
  generate
    if (WIDE > LANES) begin : g_wide
      assign dec_valid_wide = {{(WIDE - LANES) {1'b0}}, dec_uq_uop_valid};
      assign dec_uop_wide   = {{(WIDE - LANES) * UOP_W{1'b0}}, dec_uq_uop};
    end else begin : g_narrow
      assign dec_valid_wide = dec_uq_uop_valid;
      assign dec_uop_wide   = dec_uq_uop;
      /* verilator lint_off UNUSEDSIGNAL */
      wire uc_unused = ^{uc_uq_uop_valid[2*LANES-1:WIDE], uc_uq_uop_ent[2*LANES-1:WIDE],
                         uc_uq_uop[2*LANES*UOP_W-1:WIDE*UOP_W]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate
  reg     [WIDE*UOP_W-1:0] in_uop;
  reg     [WIDE*PTR_W-1:0] in_idx;
  reg     [      WIDE-1:0] in_start;
  integer                  lane;

  always @* begin
    for (lane = 0; lane < WIDE; lane = lane + 1) begin
      if (uc_select) begin
        in_uop[lane*UOP_W+:UOP_W] = uc_uq_uop[lane*UOP_W+:UOP_W];
        in_idx[lane*PTR_W+:PTR_W] = uc_uq_uop_ent[lane] ? uc_idx1 : uc_idx0;
        in_start[lane] = ((lane == 0) && uc_start) || (uc_uq_uop_ent[lane] && !ent_before[lane]);
      end else begin
        in_uop[lane*UOP_W+:UOP_W] = dec_uop_wide[lane*UOP_W+:UOP_W];
        in_idx[lane*PTR_W+:PTR_W] = dec_uq_ftq_idx;
        in_start[lane]            = (lane == 0) && start_entry;
      end
    end
  end

  // Work out the lane control of each path apart, so the order check picks
  // between finished results instead of steering the alignment
  wire [ WIDE-1:0] dec_keep;
  wire [ WIDE-1:0] dec_keep_last;
  wire [ WIDE-1:0] dec_keep_taken;
  wire             dec_keep_exc;
  wire [ WIDE-1:0] dec_lane_end;
  wire [OFF_W-1:0] dec_last_pc_off;
  wire [      2:0] dec_last_hw_len;
  wire [ WIDE-1:0] uc_keep_align;
  wire [ WIDE-1:0] uc_keep_last;
  wire [ WIDE-1:0] uc_keep_taken;
  wire             uc_pair_exc;
  wire             uc_first_exc;
  wire [ WIDE-1:0] uc_lane_end;
  wire [ WIDE-1:0] dec_last_lane;
  wire [ WIDE-1:0] uc_pair_last_lane;
  wire [ WIDE-1:0] uc_first_last_lane;
  wire [OFF_W-1:0] uc_last_pc_off;
  wire [      2:0] uc_last_hw_len;
  wire             uc_last_ent;
  wire [OFF_W-1:0] uc_first_pc_off;
  wire [      2:0] uc_first_hw_len;
  wire [OFF_W-1:0] pair_pc_off;
  wire [      2:0] pair_hw_len;
  wire             pair_drop;

  // The decode path has no entry 1, so its entry 0 results and pair fields
  // are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire             dec_first_exc;
  wire [ WIDE-1:0] dec_first_last_lane;
  wire             dec_last_ent;
  wire [OFF_W-1:0] dec_first_pc_off;
  wire [      2:0] dec_first_hw_len;
  wire [OFF_W-1:0] dec_pair_pc_off;
  wire [      2:0] dec_pair_hw_len;
  /* verilator lint_on UNUSEDSIGNAL */

  af_uop_queue_lanes #(
      .LANES(WIDE)
  ) u_dec_lanes (
      .lane_valid       (dec_valid_wide),
      .lane_uop         (dec_uop_wide),
      .lane_ent         ({WIDE{1'b0}}),
      .lane_end_off     ({WIDE{dec_end}}),
      .lane_taken       ({WIDE{dec_taken}}),
      .keep_align       (dec_keep),
      .keep_last        (dec_keep_last),
      .keep_taken       (dec_keep_taken),
      .keep_exc         (dec_keep_exc),
      .first_keep_exc   (dec_first_exc),
      .lane_end         (dec_lane_end),
      .last_lane        (dec_last_lane),
      .first_last_lane  (dec_first_last_lane),
      .last_pc_off      (dec_last_pc_off),
      .last_hw_len      (dec_last_hw_len),
      .last_ent         (dec_last_ent),
      .first_last_pc_off(dec_first_pc_off),
      .first_last_hw_len(dec_first_hw_len),
      .pair_pc_off      (dec_pair_pc_off),
      .pair_hw_len      (dec_pair_hw_len)
  );

  generate
    if (UOP_CACHE_EN != 0) begin : g_uc_lanes
      reg [WIDE*OFF_W-1:0] uc_end_off;
      reg [      WIDE-1:0] uc_taken;
      always @* begin
        for (lane = 0; lane < WIDE; lane = lane + 1) begin
          uc_end_off[lane*OFF_W+:OFF_W] = uc_uq_uop_ent[lane] ? uc_end1 : uc_end0;
          uc_taken[lane]                = uc_uq_uop_ent[lane] ? uc_taken1 : uc_taken0;
        end
      end

      af_uop_queue_lanes #(
          .LANES(WIDE)
      ) u_uc_lanes (
          .lane_valid       (uc_uq_uop_valid[WIDE-1:0]),
          .lane_uop         (uc_uq_uop[WIDE*UOP_W-1:0]),
          .lane_ent         (uc_uq_uop_ent[WIDE-1:0]),
          .lane_end_off     (uc_end_off),
          .lane_taken       (uc_taken),
          .keep_align       (uc_keep_align),
          .keep_last        (uc_keep_last),
          .keep_taken       (uc_keep_taken),
          .keep_exc         (uc_pair_exc),
          .first_keep_exc   (uc_first_exc),
          .lane_end         (uc_lane_end),
          .last_lane        (uc_pair_last_lane),
          .first_last_lane  (uc_first_last_lane),
          .last_pc_off      (uc_last_pc_off),
          .last_hw_len      (uc_last_hw_len),
          .last_ent         (uc_last_ent),
          .first_last_pc_off(uc_first_pc_off),
          .first_last_hw_len(uc_first_hw_len),
          .pair_pc_off      (pair_pc_off),
          .pair_hw_len      (pair_hw_len)
      );
    end else begin : g_no_uc_lanes
      assign uc_keep_align      = {WIDE{1'b0}};
      assign uc_keep_last       = {WIDE{1'b0}};
      assign uc_keep_taken      = {WIDE{1'b0}};
      assign uc_pair_exc        = 1'b0;
      assign uc_first_exc       = 1'b0;
      assign uc_lane_end        = {WIDE{1'b0}};
      assign uc_pair_last_lane  = {WIDE{1'b0}};
      assign uc_first_last_lane = {WIDE{1'b0}};
      assign uc_last_pc_off     = {OFF_W{1'b0}};
      assign uc_last_hw_len     = 3'd0;
      assign uc_last_ent        = 1'b0;
      assign uc_first_pc_off    = {OFF_W{1'b0}};
      assign uc_first_hw_len    = 3'd0;
      assign pair_pc_off        = {OFF_W{1'b0}};
      assign pair_hw_len        = 3'd0;
    end
  endgenerate

  // Drop entry 1 from the write. The internal restart keeps the queue, so
  // entry 1 must not turn live in the store either.
  wire [WIDE-1:0] uc_keep = uc_keep_align & ~(uc_uq_uop_ent[WIDE-1:0] &{WIDE{pair_drop}});

  // Pick the path that passed the order check
  wire [WIDE-1:0] keep = uc_select ? uc_keep : dec_keep;
  wire [WIDE-1:0] keep_last = uc_select ? uc_keep_last : dec_keep_last;
  wire [WIDE-1:0] keep_taken = uc_select ? uc_keep_taken : dec_keep_taken;
  wire [WIDE-1:0] lane_end = uc_select ? uc_lane_end : dec_lane_end;
  wire keep_exc = !uc_select ? dec_keep_exc : pair_drop ? uc_first_exc : uc_pair_exc;
  wire last_ent = uc_select && !pair_drop && uc_last_ent;
  wire [WIDE-1:0] lane_taken = uc_select ? (uc_uq_uop_ent[WIDE-1:0] & {WIDE{uc_taken1}}) |
                                           (~uc_uq_uop_ent[WIDE-1:0] & {WIDE{uc_taken0}}) :
                                           {WIDE{dec_taken}};

  // The bypass reads the end flags of the first eight lanes alone
  generate
    if (WIDE > LANES) begin : g_align_high
      /* verilator lint_off UNUSEDSIGNAL */
      wire align_unused = ^{keep_last[WIDE-1:LANES], keep_taken[WIDE-1:LANES]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Step each block to its successor ahead of the late alignment result
  wire [BLOCK_W-1:0] dec_block = dec_start_hw[HW_W-1:OFF_W];
  wire [BLOCK_W-1:0] uc_block0 = uc_start_hw0[HW_W-1:OFF_W];
  wire [BLOCK_W-1:0] uc_block1 = uc_start_hw1[HW_W-1:OFF_W];
  wire [BLOCK_W-1:0] dec_block_next = dec_block + 1'b1;
  wire [BLOCK_W-1:0] uc_block0_next = uc_block0 + 1'b1;
  wire [BLOCK_W-1:0] uc_block1_next = uc_block1 + 1'b1;

  wire [HW_W-1:0] dec_after = after_uop(
      dec_block, dec_block_next, dec_last_pc_off, dec_last_hw_len
  );
  wire [HW_W-1:0] uc_pair_after = uc_last_ent ? after_uop(
      uc_block1, uc_block1_next, uc_last_pc_off, uc_last_hw_len
  ) : after_uop(
      uc_block0, uc_block0_next, uc_last_pc_off, uc_last_hw_len
  );
  wire [HW_W-1:0] uc_first_after = after_uop(
      uc_block0, uc_block0_next, uc_first_pc_off, uc_first_hw_len
  );
  wire [HW_W-1:0] uc_after = pair_drop ? uc_first_after : uc_pair_after;
  wire [HW_W-1:0] after_now = uc_select ? uc_after : dec_after;

  // Check entry 1 of a pair against entry 0. A failing entry 1 is taken with
  // its pair but not written, and the restart in the next cycle fetches it
  // again. So is entry 1 behind a trimmed entry 0, which would leave a gap
  // in the lanes written. Entry 0's last lane is also found when entry 1
  // has no micro-op. The blocks are compared ahead of that last lane, whose
  // carry then only picks between the two compares.
  wire [OFF_W:0] pair_reach = {1'b0, pair_pc_off} + {2'd0, pair_hw_len};
  wire [OFF_W-1:0] pair_after_off = pair_reach[OFF_W-1:0];
  wire [HW_W-1:0] pair_after = {pair_reach[OFF_W] ? uc_block0_next : uc_block0, pair_after_off};
  wire pair_same_block = pair_reach[OFF_W] ? block_follows(
      uc_block0, uc_block1
  ) : (uc_block1 == uc_block0);
  wire [OFF_W-1:0] uc_start_off1 = uc_start_hw1[OFF_W-1:0];
  wire pair_straddle = (pair_after_off == 4'd1) && (uc_start_off1 == 4'd0);
  wire pair_continues = pair_same_block && ((uc_start_off1 == pair_after_off) || pair_straddle);
  wire pair_empty = pair_straddle ? (uc_end1 == 4'd0) : (uc_end1 < uc_start_off1);
  wire pair_fail = uc_uq_valid[1] && !uc_taken0 && (!pair_continues || pair_empty);
  wire pair_cut = uc_uq_valid[1] &&
                  ((uc_uq_uop_valid[WIDE-1:0] & ~uc_uq_uop_ent[WIDE-1:0] & ~uc_keep_align) != {WIDE{1'b0}});
  assign pair_drop = pair_fail || pair_cut;
  wire [LANES-1:0] out_keep = keep[LANES-1:0];

  // Decide where the write goes. Into an empty queue, the first eight lanes
  // go straight to the output registers and the rest to the store. The store
  // then writes from one row back, so lanes 8 to 15 land at the tail and
  // lanes 0 to 7 in free slots, which keeps a shifter off the write.
  wire queue_empty = (count_reg == {CNT_W{1'b0}});
  wire out_free = !out_valid_reg[0] || m_uop_ready;
  wire bypass = queue_empty && out_free;

  // Write every lane whose slot is free, whatever the order check and the
  // alignment decide, and let only the pointers follow that decision. A slot
  // at or past the tail becomes live only through a write that moves the
  // tail over it in the same cycle. An empty queue has every slot free, so a
  // bypass may write its first eight lanes behind the tail.
  reg [WIDE-1:0] store_lanes;
  always @* begin
    for (lane = 0; lane < WIDE; lane = lane + 1) begin
      store_lanes[lane] = (lane < LANES) ? ready_reg : ready_wide_reg;
    end
  end
  wire [POS_W-1:0] write_pos = bypass ? {(tail_reg[5:3] == 3'd0) ? LAST_ROW : tail_reg[5:3] - 3'd1, tail_reg[2:0]} : tail_reg;

  // Write data. The entry boundary is marked on write, which keeps the
  // index compare off the path from the head pointer to the FTQ read. Every
  // slot that turns live was kept, so the end and taken flags are written
  // without the keep mask.
  reg [WIDE*SLOT_W-1:0] wr_data;
  reg [WIDE*WIN_W-1:0] wr_window;
  always @* begin
    for (lane = 0; lane < WIDE; lane = lane + 1) begin
      wr_data[lane*SLOT_W+:SLOT_W] = {
        lane_end[lane] && lane_taken[lane],
        lane_end[lane],
        in_start[lane],
        in_idx[lane*PTR_W+:PTR_W],
        in_uop[lane*UOP_W+:UOP_W]
      };
      wr_window[lane*WIN_W+:WIN_W] = {in_start[lane], in_idx[lane*PTR_W+:PTR_W]};
    end
  end

  wire [LANES*SLOT_W-1:0] rd_data;
  wire [2*LANES*WIN_W-1:0] store_span;
  wire [POS_W-1:0] head_step;

  af_uop_queue_store #(
      .SLOT_W  (SLOT_W),
      .WIN_LSB (SLOT_IDX),
      .WIN_W   (WIN_W),
      .WR_LANES(WIDE)
  ) u_store (
      .clk          (clk),
      .wr_lane_valid(store_lanes),
      .wr_bank      (write_pos[2:0]),
      .wr_row       (write_pos[5:3]),
      .wr_data      (wr_data),
      .rd_bank      (head_reg[2:0]),
      .rd_row       (head_reg[5:3]),
      .rd_data      (rd_data),
      .span_data    (store_span)
  );

  integer                     slot;

  // Form a group of up to four entries from the registered head window, so
  // the FTQ reads behind uq_grp_idx start from a register
  reg     [        LANES-1:0] store_take;
  reg     [      ENTRIES-1:0] store_grp_valid;
  reg     [ENTRIES*PTR_W-1:0] store_grp_idx;
  reg     [        PTR_W-1:0] slot_idx;
  reg                         new_entry;
  integer                     entries;

  always @* begin
    store_take      = {LANES{1'b0}};
    store_grp_valid = {ENTRIES{1'b0}};
    store_grp_idx   = {ENTRIES * PTR_W{1'b0}};
    entries         = 0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      slot_idx  = window_reg[lane*WIN_W+:PTR_W];
      new_entry = (lane == 0) || window_reg[lane*WIN_W+WIN_START];
      if (new_entry) begin
        entries = entries + 1;
      end
      store_take[lane] = (lane < count_reg) && (entries <= ENTRIES);
      if (new_entry && store_take[lane]) begin
        store_grp_valid[entries-1] = 1'b1;
        store_grp_idx[(entries-1)*PTR_W+:PTR_W] = slot_idx;
      end
    end
  end

  wire [4:0] take_count = {1'b0, count_group(store_take)};

  // Step the head past the group that leaves the store
  wire       head_moves = out_free && !queue_empty;
  assign head_step = advance(head_reg, take_count);

  // Form the sixteen slots from the head, from the store while live and
  // from this cycle's write beyond the count. After a bypass the store holds
  // the write from lane 8 on. A slot past the write is never counted live,
  // so its content does not matter.
  reg [2*LANES*WIN_W-1:0] span;
  reg [   WIDE_SEL_W-1:0] span_lane;
  always @* begin
    for (slot = 0; slot < 2 * LANES; slot = slot + 1) begin
      span_lane = slot[WIDE_SEL_W-1:0] - count_reg[WIDE_SEL_W-1:0] +
                  ((bypass && (WIDE > LANES)) ? LANES[WIDE_SEL_W-1:0] : {WIDE_SEL_W{1'b0}});
      if (slot[CNT_W-1:0] < count_reg) begin
        span[slot*WIN_W+:WIN_W] = store_span[slot*WIN_W+:WIN_W];
      end else begin
        span[slot*WIN_W+:WIN_W] = wr_window[span_lane*WIN_W+:WIN_W];
      end
    end
  end

  // Shift the span by the lanes that leave. The take is a prefix of the
  // lanes, so exactly one of its edges is set, and the shift needs no count.
  reg [LANES:0] take_edge;
  always @* begin
    for (lane = 0; lane <= LANES; lane = lane + 1) begin
      if (lane == 0) begin
        take_edge[lane] = !(head_moves && store_take[0]);
      end else if (lane == LANES) begin
        take_edge[lane] = head_moves && store_take[LANES-1];
      end else begin
        take_edge[lane] = head_moves && store_take[lane-1] && !store_take[lane];
      end
    end
    window_next = {LANES * WIN_W{1'b0}};
    for (slot = 0; slot <= LANES; slot = slot + 1) begin
      window_next = window_next | ({LANES * WIN_W{take_edge[slot]}} & span[slot*WIN_W+:LANES*WIN_W]);
    end
  end

  // Select the next output group
  reg  [      LANES-1:0] form_valid;
  reg  [LANES*UOP_W-1:0] form_uop;
  reg  [LANES*IDX_W-1:0] form_idx;
  reg  [      LANES-1:0] form_last;
  reg  [      LANES-1:0] form_taken;
  reg  [    ENTRIES-1:0] form_grp_valid;
  wire [      PTR_W-1:0] bypass_idx1 = uc_select ? uc_idx1 : dec_uq_ftq_idx;
  wire                   bypass_second = uc_select && |(out_keep & uc_uq_uop_ent[LANES-1:0]);

  always @* begin
    if (queue_empty) begin
      form_valid     = out_keep & {LANES{any_write}};
      form_uop       = in_uop[LANES*UOP_W-1:0];
      form_last      = keep_last[LANES-1:0];
      form_taken     = keep_taken[LANES-1:0];
      form_grp_valid = {{(ENTRIES - 2) {1'b0}}, any_write && bypass_second, any_write && keep[0]};
      uq_grp_idx     = {{(ENTRIES - 1) {bypass_idx1}}, in_idx[PTR_W-1:0]};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        form_idx[lane*IDX_W+:IDX_W] = in_idx[lane*PTR_W+:IDX_W];
      end
    end else begin
      form_valid     = store_take;
      form_grp_valid = store_grp_valid;
      uq_grp_idx     = store_grp_idx;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        form_uop[lane*UOP_W+:UOP_W] = rd_data[lane*SLOT_W+:UOP_W];
        form_idx[lane*IDX_W+:IDX_W] = rd_data[lane*SLOT_W+SLOT_IDX+:IDX_W];
        form_last[lane]             = rd_data[lane*SLOT_W+SLOT_LAST];
        form_taken[lane]            = rd_data[lane*SLOT_W+SLOT_TAKEN];
      end
    end
  end

  // Count a write as a full group of its path, so the alignment result stays
  // off the path into the ready registers. The bounds are formed for both
  // states of the lanes and picked by m_uop_ready last.
  wire [CNT_W:0] take_wide = {{(CNT_W - 4) {1'b0}}, take_count};
  wire [CNT_W:0] count_wide = {1'b0, count_reg};
  wire [CNT_W:0] grp_room = grp_pass ? LANES[CNT_W:0] : {(CNT_W + 1) {1'b0}};
  wire [CNT_W:0] uc_room = uc_pass ? WIDE[CNT_W:0] : {(CNT_W + 1) {1'b0}};
  wire [CNT_W:0] uc_bypass_room = uc_pass ? LANES[CNT_W:0] : {(CNT_W + 1) {1'b0}};
  wire [CNT_W:0] room_held = count_wide + grp_room + uc_room;
  wire [CNT_W:0] room_free = queue_empty ? uc_bypass_room : count_wide + grp_room + uc_room - take_wide;
  wire [CNT_W:0] room_kept_free = queue_empty ? {(CNT_W + 1) {1'b0}} : count_wide - take_wide;

  (* keep *) wire [3:0] ready_held = {
    room_held <= DEPTH - WIDE,
    count_wide <= DEPTH - WIDE,
    room_held <= DEPTH - LANES,
    count_wide <= DEPTH - LANES
  };
  (* keep *) wire [3:0] ready_free = {
    room_free <= DEPTH - WIDE,
    room_kept_free <= DEPTH - WIDE,
    room_free <= DEPTH - LANES,
    room_kept_free <= DEPTH - LANES
  };
  wire [3:0] ready_pick = out_free ? ready_free : ready_held;
  wire ready_written = ready_pick[1];
  wire ready_kept = ready_pick[0];
  wire ready_wide_written = ready_pick[3];
  wire ready_wide_kept = ready_pick[2];

  // Find how many lanes the write keeps, one-hot, from the last kept lane
  wire [WIDE-1:0] end_lane = !uc_select ? dec_last_lane : pair_drop ? uc_first_last_lane : uc_pair_last_lane;
  wire [WIDE:0] kept_at = any_pass ? {end_lane, end_lane == {WIDE{1'b0}}} : {{WIDE{1'b0}}, 1'b1};

  // Form the tail and the count for every number of lanes kept, with and
  // without the lanes taking a group, and pick them by the late results
  // last. They are kept as nets, because synthesis otherwise folds the
  // choice back into one sum behind the late count. A bypass stores only
  // the lanes past the eighth.
  (* keep *) reg [(WIDE+1)*POS_W-1:0] tail_held_at;
  (* keep *) reg [(WIDE+1)*POS_W-1:0] tail_free_at;
  (* keep *) reg [(WIDE+1)*CNT_W-1:0] count_held_at;
  (* keep *) reg [(WIDE+1)*CNT_W-1:0] count_free_at;
  reg [4:0] kept;
  reg [4:0] bypass_kept;
  integer lanes_kept;

  always @* begin
    for (lanes_kept = 0; lanes_kept <= WIDE; lanes_kept = lanes_kept + 1) begin
      kept = lanes_kept[4:0];
      bypass_kept = (lanes_kept > LANES) ? kept - LANES[4:0] : 5'd0;
      tail_held_at[lanes_kept*POS_W+:POS_W] = advance(tail_reg, kept);
      tail_free_at[lanes_kept*POS_W+:POS_W] = advance(tail_reg, queue_empty ? bypass_kept : kept);
      count_held_at[lanes_kept*CNT_W+:CNT_W] = count_reg + {1'b0, kept};
      count_free_at[lanes_kept*CNT_W+:CNT_W] = queue_empty ? {1'b0, bypass_kept} :
          count_reg + {1'b0, kept} - {1'b0, take_count};
    end
  end

  reg [POS_W-1:0] tail_held;
  reg [POS_W-1:0] tail_free;
  reg [CNT_W-1:0] count_held;
  reg [CNT_W-1:0] count_free;

  always @* begin
    tail_held  = {POS_W{1'b0}};
    tail_free  = {POS_W{1'b0}};
    count_held = {CNT_W{1'b0}};
    count_free = {CNT_W{1'b0}};
    for (lanes_kept = 0; lanes_kept <= WIDE; lanes_kept = lanes_kept + 1) begin
      tail_held  = tail_held | ({POS_W{kept_at[lanes_kept]}} & tail_held_at[lanes_kept*POS_W+:POS_W]);
      tail_free  = tail_free | ({POS_W{kept_at[lanes_kept]}} & tail_free_at[lanes_kept*POS_W+:POS_W]);
      count_held = count_held | ({CNT_W{kept_at[lanes_kept]}} & count_held_at[lanes_kept*CNT_W+:CNT_W]);
      count_free = count_free | ({CNT_W{kept_at[lanes_kept]}} & count_free_at[lanes_kept*CNT_W+:CNT_W]);
    end
  end

  // Step the pointers as if no restart came, and let the restart, which
  // arrives late from the ports, pick the held values last
  wire [POS_W-1:0] tail_written = out_free ? tail_free : tail_held;
  wire [CNT_W-1:0] count_written = out_free ? count_free : count_held;
  wire [CNT_W-1:0] count_kept = (out_free && !queue_empty) ? count_reg - {1'b0, take_count} : count_reg;

  // Next state
  always @* begin
    head_next          = head_reg;
    tail_next          = tail_reg;
    count_next         = count_reg;
    out_valid_next     = out_valid_reg;
    out_grp_valid_next = out_grp_valid_reg;
    stop_next          = stop_reg;
    sync_next          = 1'b0;
    expect_next        = expect_idx;
    last_write_next    = last_write_reg;
    last_write_pass    = last_write_reg;
    check_next         = check_reg;
    open_any_next      = open_any_reg;
    after_next         = after_reg;
    bnd_valid_next     = 1'b0;
    bnd_idx_next       = bnd_idx_reg;
    bnd_target_next    = bnd_target_reg;

    if (rs_empty) begin
      // Empty everything at the end of the restart cycle
      head_next          = {POS_W{1'b0}};
      tail_next          = {POS_W{1'b0}};
      count_next         = {CNT_W{1'b0}};
      out_valid_next     = {LANES{1'b0}};
      out_grp_valid_next = {ENTRIES{1'b0}};
      stop_next          = 1'b0;
      sync_next          = 1'b1;
      check_next         = 1'b0;
      open_any_next      = 1'b0;
    end else begin
      if (head_moves) begin
        head_next = head_step;
      end
      if (out_free) begin
        out_valid_next     = form_valid;
        out_grp_valid_next = form_grp_valid;
      end

      tail_next  = rs_valid ? tail_reg : tail_written;
      count_next = rs_valid ? count_kept : count_written;

      if (any_pass && keep[0]) begin
        last_write_pass = (uc_select && last_ent) ? uc_idx1 : in_idx[PTR_W-1:0];
      end
      if (!rs_valid) begin
        last_write_next = last_write_pass;
      end

      if (any_pass && keep_exc && !rs_valid) begin
        stop_next = 1'b1;
      end

      // Remember the last micro-op written for the boundary check. A restart
      // clears the check, so after_reg is not read again before the next
      // write and may take a write that the restart stopped.
      if (any_pass && (keep != {WIDE{1'b0}})) begin
        after_next = after_now;
      end

      // Track the entry expected next, and whether the one after the entry
      // just ended must be checked
      if (grp_pass && dec_uq_entry_done) begin
        expect_next   = dec_uq_ftq_idx + 1'b1;
        check_next    = (open_any_reg || keep[0]) && !dec_taken;
        open_any_next = 1'b0;
      end else if (grp_pass) begin
        open_any_next = open_any_reg || keep[0];
      end else if (uc_pass) begin
        expect_next   = (uc_uq_valid[1] ? uc_idx1 : uc_idx0) + 1'b1;
        check_next    = uc_uq_valid[1] ? (last_ent && !uc_taken1) : (keep[0] && !uc_taken0);
        open_any_next = 1'b0;
      end else if (bpu_ovr_valid && younger(expect_idx, bpu_ovr_idx)) begin
        expect_next = bpu_ovr_idx + 1'b1;
      end

      // An override of the entry before the next one changes its end
      if (bpu_ovr_valid && !younger(bpu_ovr_idx, last_write_pass)) begin
        check_next = 1'b0;
      end

      // Resynchronize to the entry of the internal restart, which is not
      // checked, or raise the internal restart for an entry that failed
      if (rs_valid) begin
        sync_next     = 1'b1;
        check_next    = 1'b0;
        open_any_next = 1'b0;
      end else if (uc_pass && pair_drop) begin
        bnd_valid_next  = 1'b1;
        bnd_idx_next    = uc_idx1[IDX_W-1:0];
        bnd_target_next = pair_cut ? uc_start_hw1 : pair_after;
      end else if (dec_offer && dec_bnd_fail) begin
        bnd_valid_next  = 1'b1;
        bnd_idx_next    = dec_uq_ftq_idx[IDX_W-1:0];
        bnd_target_next = after_reg;
      end else if (uc_offer && uc_bnd_fail) begin
        bnd_valid_next  = 1'b1;
        bnd_idx_next    = uc_idx0[IDX_W-1:0];
        bnd_target_next = after_reg;
      end
    end

    ready_next      = rs_empty || (rs_valid ? ready_kept : ready_written);
    ready_wide_next = rs_empty || (rs_valid ? ready_wide_kept : ready_wide_written);
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg          <= {POS_W{1'b0}};
      tail_reg          <= {POS_W{1'b0}};
      count_reg         <= {CNT_W{1'b0}};
      ready_reg         <= 1'b0;
      ready_wide_reg    <= 1'b0;
      expect_reg        <= {PTR_W{1'b0}};
      last_write_reg    <= {PTR_W{1'b0}};
      sync_reg          <= 1'b1;
      stop_reg          <= 1'b0;
      out_valid_reg     <= {LANES{1'b0}};
      out_grp_valid_reg <= {ENTRIES{1'b0}};
      window_reg        <= {LANES * WIN_W{1'b0}};
      check_reg         <= 1'b0;
      open_any_reg      <= 1'b0;
      bnd_valid_reg     <= 1'b0;
    end else begin
      head_reg          <= head_next;
      tail_reg          <= tail_next;
      count_reg         <= count_next;
      ready_reg         <= ready_next;
      ready_wide_reg    <= ready_wide_next;
      expect_reg        <= expect_next;
      last_write_reg    <= last_write_next;
      sync_reg          <= sync_next;
      stop_reg          <= stop_next;
      out_valid_reg     <= out_valid_next;
      out_grp_valid_reg <= out_grp_valid_next;
      window_reg        <= window_next;
      check_reg         <= check_next;
      open_any_reg      <= open_any_next;
      bnd_valid_reg     <= bnd_valid_next;
    end
  end

  // Boundary data registers, read only behind check_reg and bnd_valid_reg
  always @(posedge clk) begin
    after_reg      <= after_next;
    bnd_idx_reg    <= bnd_idx_next;
    bnd_target_reg <= bnd_target_next;
  end

  // Take an override's target for its entry in a group formed in the
  // override's cycle, because the FTQ read shows the old target then
  reg [ENTRIES*PC_W-1:0] grp_target;
  always @* begin
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      grp_target[slot*PC_W+:PC_W] = (bpu_ovr_valid && uq_grp_idx[slot*PTR_W+:PTR_W] == bpu_ovr_idx) ?
          bpu_ovr_target : ftq_grp_target[slot*PC_W+:PC_W];
    end
  end

  // Output data registers hold while the lanes stall
  always @(posedge clk) begin
    if (out_free) begin
      out_uop_reg          <= form_uop;
      out_idx_reg          <= form_idx;
      out_last_reg         <= form_last;
      out_taken_reg        <= form_taken;
      out_grp_start_pc_reg <= ftq_grp_start_pc;
      out_grp_target_reg   <= grp_target;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
        out_grp_idx_reg[slot*IDX_W+:IDX_W] <= uq_grp_idx[slot*PTR_W+:IDX_W];
      end
    end
  end

  // Lanes
  assign m_uop_valid    = out_valid_reg & {LANES{rst_n}};
  assign m_uop_data     = out_uop_reg;
  assign m_uop_ftq_idx  = out_idx_reg;
  assign m_uop_last     = out_last_reg & out_valid_reg;
  assign m_uop_taken    = out_taken_reg & out_valid_reg;
  assign m_grp_valid    = out_grp_valid_reg & {ENTRIES{rst_n}};
  assign m_grp_ftq_idx  = out_grp_idx_reg;
  assign m_grp_start_pc = out_grp_start_pc_reg;
  assign m_grp_target   = out_grp_target_reg;

  // Internal restart
  assign uq_bnd_valid   = bnd_valid_reg & rst_n;
  assign uq_bnd_ftq_idx = bnd_idx_reg;
  assign uq_bnd_target  = {bnd_target_reg, 1'b0};

endmodule
