// Micro-op queue

`include "af_defines.vh"

module af_uop_queue (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     rs_valid,
    input  wire [                `AF_FTQ_PTR_W-1:0] ftq_tail,
    input  wire                                     bpu_ovr_valid,
    input  wire [                `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input  wire                                     dec_uq_valid,
    output wire                                     uq_dec_ready,
    input  wire [                `AF_DEC_LANES-1:0] dec_uq_uop_valid,
    input  wire [      `AF_DEC_LANES*`AF_UOP_W-1:0] dec_uq_uop,
    input  wire [                `AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    input  wire [                     `AF_PC_W-1:0] dec_uq_pc,
    input  wire                                     dec_uq_done,
    input  wire                                     dec_uq_entry_done,
    input  wire [                 `AF_IC_WAY_W-1:0] dec_uq_way,
    input  wire                                     dec_uq_first,
    output wire [                `AF_FTQ_PTR_W-1:0] uq_align_idx,
    input  wire [                    `AF_OFF_W-1:0] ftq_align_end_off,
    input  wire                                     ftq_align_taken,
    output reg  [`AF_GRP_ENTRIES*`AF_FTQ_PTR_W-1:0] uq_grp_idx,
    input  wire [     `AF_GRP_ENTRIES*`AF_PC_W-1:0] ftq_grp_start_pc,
    input  wire [     `AF_GRP_ENTRIES*`AF_PC_W-1:0] ftq_grp_target,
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

  localparam L = `AF_DEC_LANES;
  localparam U = `AF_UOP_W;
  localparam I = `AF_FTQ_PTR_W;
  localparam X = `AF_FTQ_IDX_W;
  localparam G = `AF_GRP_ENTRIES;
  localparam P = `AF_PC_W;
  localparam OFF_W = `AF_OFF_W;
  localparam EXC_W = `AF_EXC_W;
  localparam DEPTH = `AF_UQ_DEPTH;
  localparam ROWS = `AF_UQ_DEPTH / `AF_DEC_LANES;
  localparam CNT_W = `AF_UQ_CNT_W;
  localparam [2:0] LAST_ROW = ROWS[2:0] - 3'd1;

  // Slot layout: payload, FTQ index, first slot of its entry, last, taken
  localparam SLOT_IDX = U;
  localparam SLOT_START = U + I;
  localparam SLOT_LAST = U + I + 1;
  localparam SLOT_TAKEN = U + I + 2;
  localparam SLOT_W = U + I + 3;

  // Head window: FTQ index and entry start of the eight slots at the head
  localparam WIN_W = I + 1;
  localparam WIN_START = SLOT_START - SLOT_IDX;

  // Position of a slot as {row, bank}
  localparam POS_W = 6;

  // These ports carry what the micro-op cache fill will need. The fill
  // buffer is not built yet, so the queue leaves them unconnected.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fill_unused = ^{dec_uq_pc, dec_uq_done, dec_uq_way, dec_uq_first};
  /* verilator lint_on UNUSEDSIGNAL */

  // Younger means (p - ref) mod 64 in 1..32
  function younger;
    input [I-1:0] p;
    input [I-1:0] ref_idx;
    reg [I-1:0] diff;
    begin
      diff    = p - ref_idx;
      younger = (diff != {I{1'b0}}) && (diff <= (1 << (I - 1)));
    end
  endfunction

  function [3:0] count_ones;
    input [L-1:0] bits;
    integer n;
    begin
      count_ones = 4'd0;
      for (n = 0; n < L; n = n + 1) begin
        count_ones = count_ones + {3'd0, bits[n]};
      end
    end
  endfunction

  // Step a {row, bank} position forward by 0 to 8 slots
  function [POS_W-1:0] advance;
    input [POS_W-1:0] pos;
    input [3:0] step;
    reg [3:0] bank_sum;
    reg [2:0] row;
    begin
      bank_sum = {1'b0, pos[2:0]} + step;
      row      = pos[5:3];
      if (bank_sum[3]) begin
        row = (row == LAST_ROW) ? 3'd0 : row + 3'd1;
      end
      advance = {row, bank_sum[2:0]};
    end
  endfunction

  // State
  reg  [  POS_W-1:0] head_reg;
  reg  [  POS_W-1:0] head_next;
  reg  [  POS_W-1:0] tail_reg;
  reg  [  POS_W-1:0] tail_next;
  reg  [  CNT_W-1:0] count_reg;
  reg  [  CNT_W-1:0] count_next;
  reg                ready_reg;
  reg                ready_next;
  reg  [      I-1:0] last_write_reg;
  reg  [      I-1:0] last_write_next;
  reg  [      I-1:0] expect_reg;
  reg  [      I-1:0] expect_next;
  reg                sync_reg;
  reg                sync_next;
  reg                stop_reg;
  reg                stop_next;
  reg  [      L-1:0] out_valid_reg;
  reg  [      L-1:0] out_valid_next;
  reg  [      G-1:0] out_grp_valid_reg;
  reg  [      G-1:0] out_grp_valid_next;
  reg  [L*WIN_W-1:0] window_reg;
  reg  [L*WIN_W-1:0] window_next;

  // Output data registers, loaded whenever the lanes are free
  reg  [    L*U-1:0] out_uop_reg;
  reg  [    L*X-1:0] out_idx_reg;
  reg  [      L-1:0] out_last_reg;
  reg  [      L-1:0] out_taken_reg;
  reg  [    G*X-1:0] out_grp_idx_reg;
  reg  [    G*P-1:0] out_grp_start_pc_reg;
  reg  [    G*P-1:0] out_grp_target_reg;

  // Group acceptance
  wire [      I-1:0] expect_idx = sync_reg ? ftq_tail : expect_reg;
  wire               dec_fire = dec_uq_valid && uq_dec_ready;
  wire               in_order = (dec_uq_ftq_idx == expect_idx);
  wire               ovr_drop = bpu_ovr_valid && younger(dec_uq_ftq_idx, bpu_ovr_idx);
  wire               grp_write = dec_fire && !rs_valid && !stop_reg && !ovr_drop && in_order;

  assign uq_align_idx = dec_uq_ftq_idx;

  // Split the lanes into the fields alignment needs
  reg     [L*OFF_W-1:0] lane_pc_off;
  reg     [    L*3-1:0] lane_hw_len;
  reg     [      L-1:0] lane_last;
  reg     [L*EXC_W-1:0] lane_exc;
  // Only the alignment fields of this copy are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      U-1:0] lane_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  integer               lane;

  always @* begin
    for (lane = 0; lane < L; lane = lane + 1) begin
      lane_uop                       = dec_uq_uop[lane*U+:U];
      lane_pc_off[lane*OFF_W+:OFF_W] = lane_uop[`AF_UOP_PCOFF];
      lane_hw_len[lane*3+:3]         = lane_uop[`AF_UOP_HWLEN];
      lane_last[lane]                = lane_uop[`AF_UOP_LAST];
      lane_exc[lane*EXC_W+:EXC_W]    = lane_uop[`AF_UOP_EXC];
    end
  end

  // Trim the group to the entry's current range
  wire [L-1:0] keep;
  wire [L-1:0] keep_last;
  wire [L-1:0] keep_taken;
  wire         keep_exc;

  af_uop_queue_align u_align (
      .lane_valid (dec_uq_uop_valid),
      .lane_pc_off(lane_pc_off),
      .lane_hw_len(lane_hw_len),
      .lane_last  (lane_last),
      .lane_exc   (lane_exc),
      .end_off    (ftq_align_end_off),
      .taken      (ftq_align_taken),
      .keep       (keep),
      .keep_last  (keep_last),
      .keep_taken (keep_taken),
      .keep_exc   (keep_exc)
  );

  wire [         3:0] keep_count = count_ones(keep);

  // Decide where the group goes
  wire                queue_empty = (count_reg == {CNT_W{1'b0}});
  wire                out_free = !out_valid_reg[0] || m_uop_ready;
  wire                bypass = queue_empty && out_free;
  wire                store_write = grp_write && !bypass;

  // Decode write port. The entry boundary is marked on write, which keeps
  // the index compare off the path from the head pointer to the FTQ read.
  wire                start_entry = (dec_uq_ftq_idx != last_write_reg);
  reg  [L*SLOT_W-1:0] wr_data;
  always @* begin
    for (lane = 0; lane < L; lane = lane + 1) begin
      wr_data[lane*SLOT_W+:SLOT_W] = {
        keep_taken[lane],
        keep_last[lane],
        (lane == 0) && start_entry,
        dec_uq_ftq_idx,
        dec_uq_uop[lane*U+:U]
      };
    end
  end

  wire [L*SLOT_W-1:0] rd_data;
  wire [L*WIN_W-1:0] window_read;
  wire [POS_W-1:0] head_step;

  af_uop_queue_store #(
      .SLOT_W (SLOT_W),
      .WIN_LSB(SLOT_IDX),
      .WIN_W  (WIN_W)
  ) u_store (
      .clk          (clk),
      .wr_lane_valid(keep & {L{store_write}}),
      .wr_bank      (tail_reg[2:0]),
      .wr_row       (tail_reg[5:3]),
      .wr_data      (wr_data),
      .rd_bank      (head_reg[2:0]),
      .rd_row       (head_reg[5:3]),
      .rd_data      (rd_data),
      .win_forward  (ready_reg),
      .win_bank     (head_step[2:0]),
      .win_row      (head_step[5:3]),
      .win_data     (window_read)
  );

  // Form a group of up to four entries from the registered head window, so
  // the FTQ reads behind uq_grp_idx start from a register
  reg     [  L-1:0] store_take;
  reg     [  G-1:0] store_grp_valid;
  reg     [G*I-1:0] store_grp_idx;
  reg     [  I-1:0] slot_idx;
  reg               new_entry;
  integer           entries;

  always @* begin
    store_take      = {L{1'b0}};
    store_grp_valid = {G{1'b0}};
    store_grp_idx   = {G * I{1'b0}};
    entries         = 0;
    for (lane = 0; lane < L; lane = lane + 1) begin
      slot_idx  = window_reg[lane*WIN_W+:I];
      new_entry = (lane == 0) || window_reg[lane*WIN_W+WIN_START];
      if (new_entry) begin
        entries = entries + 1;
      end
      store_take[lane] = (lane < count_reg) && (entries <= G);
      if (new_entry && store_take[lane]) begin
        store_grp_valid[entries-1] = 1'b1;
        store_grp_idx[(entries-1)*I+:I] = slot_idx;
      end
    end
  end

  wire [3:0] take_count = count_ones(store_take);

  // Step the head past the group that leaves the store. The window is read at
  // the stepped head whether or not the lanes are free, because m_uop_ready
  // arrives late. It then only picks between the two windows.
  wire       head_moves = out_free && !queue_empty;
  assign head_step = advance(head_reg, take_count);

  // Load the window for the next head. A held head keeps its live lanes and
  // takes the lanes written at the tail, which follow the count.
  reg [L*WIN_W-1:0] window_hold;
  always @* begin
    for (lane = 0; lane < L; lane = lane + 1) begin
      if (ready_reg && (lane[CNT_W-1:0] >= count_reg)) begin
        window_hold[lane*WIN_W+:WIN_W] = {
          (lane[CNT_W-1:0] == count_reg) && start_entry, dec_uq_ftq_idx
        };
      end else begin
        window_hold[lane*WIN_W+:WIN_W] = window_reg[lane*WIN_W+:WIN_W];
      end
    end
    window_next = head_moves ? window_read : window_hold;
  end

  // Select the next output group
  reg [  L-1:0] form_valid;
  reg [L*U-1:0] form_uop;
  reg [L*X-1:0] form_idx;
  reg [  L-1:0] form_last;
  reg [  L-1:0] form_taken;
  reg [  G-1:0] form_grp_valid;

  always @* begin
    if (queue_empty) begin
      form_valid     = keep & {L{grp_write}};
      form_uop       = dec_uq_uop;
      form_idx       = {L{dec_uq_ftq_idx[X-1:0]}};
      form_last      = keep_last;
      form_taken     = keep_taken;
      form_grp_valid = {{(G - 1) {1'b0}}, grp_write && keep[0]};
      uq_grp_idx     = {G{dec_uq_ftq_idx}};
    end else begin
      form_valid     = store_take;
      form_grp_valid = store_grp_valid;
      uq_grp_idx     = store_grp_idx;
      for (lane = 0; lane < L; lane = lane + 1) begin
        form_uop[lane*U+:U] = rd_data[lane*SLOT_W+:U];
        form_idx[lane*X+:X] = rd_data[lane*SLOT_W+SLOT_IDX+:X];
        form_last[lane]     = rd_data[lane*SLOT_W+SLOT_LAST];
        form_taken[lane]    = rd_data[lane*SLOT_W+SLOT_TAKEN];
      end
    end
  end

  wire [CNT_W-1:0] room_bound = count_reg
                              + (store_write ? L[CNT_W-1:0] : {CNT_W{1'b0}})
                              - ((out_free && !queue_empty) ? {{(CNT_W - 4) {1'b0}}, take_count} : {CNT_W{1'b0}});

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

    if (rs_valid) begin
      // Empty everything at the end of the restart cycle
      head_next          = {POS_W{1'b0}};
      tail_next          = {POS_W{1'b0}};
      count_next         = {CNT_W{1'b0}};
      out_valid_next     = {L{1'b0}};
      out_grp_valid_next = {G{1'b0}};
      stop_next          = 1'b0;
      sync_next          = 1'b1;
    end else begin
      if (head_moves) begin
        head_next = head_step;
      end
      if (out_free) begin
        out_valid_next     = form_valid;
        out_grp_valid_next = form_grp_valid;
      end

      if (store_write) begin
        tail_next = advance(tail_reg, keep_count);
      end

      count_next = count_reg
                 + (store_write ? {{(CNT_W - 4) {1'b0}}, keep_count} : {CNT_W{1'b0}})
                 - ((out_free && !queue_empty) ? {{(CNT_W - 4) {1'b0}}, take_count} : {CNT_W{1'b0}});

      if (grp_write && keep[0]) begin
        last_write_next = dec_uq_ftq_idx;
      end

      if (grp_write && keep_exc) begin
        stop_next = 1'b1;
      end

      // Track the entry expected next
      if (grp_write && dec_uq_entry_done) begin
        expect_next = dec_uq_ftq_idx + 1'b1;
      end else if (bpu_ovr_valid && younger(expect_idx, bpu_ovr_idx)) begin
        expect_next = bpu_ovr_idx + 1'b1;
      end
    end

    // Count a stored group as a full eight, so the alignment result stays
    // off the path into the ready register
    ready_next = rs_valid || (room_bound <= DEPTH - L);
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg          <= {POS_W{1'b0}};
      tail_reg          <= {POS_W{1'b0}};
      count_reg         <= {CNT_W{1'b0}};
      ready_reg         <= 1'b0;
      expect_reg        <= {I{1'b0}};
      last_write_reg    <= {I{1'b0}};
      sync_reg          <= 1'b1;
      stop_reg          <= 1'b0;
      out_valid_reg     <= {L{1'b0}};
      out_grp_valid_reg <= {G{1'b0}};
      window_reg        <= {L * WIN_W{1'b0}};
    end else begin
      head_reg          <= head_next;
      tail_reg          <= tail_next;
      count_reg         <= count_next;
      ready_reg         <= ready_next;
      expect_reg        <= expect_next;
      last_write_reg    <= last_write_next;
      sync_reg          <= sync_next;
      stop_reg          <= stop_next;
      out_valid_reg     <= out_valid_next;
      out_grp_valid_reg <= out_grp_valid_next;
      window_reg        <= window_next;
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
      out_grp_target_reg   <= ftq_grp_target;
    end
  end

  integer slot;
  always @(posedge clk) begin
    if (out_free) begin
      for (slot = 0; slot < G; slot = slot + 1) begin
        out_grp_idx_reg[slot*X+:X] <= uq_grp_idx[slot*I+:X];
      end
    end
  end

  // Lanes
  assign uq_dec_ready   = rst_n && ready_reg;
  assign m_uop_valid    = out_valid_reg & {L{rst_n}};
  assign m_uop_data     = out_uop_reg;
  assign m_uop_ftq_idx  = out_idx_reg;
  assign m_uop_last     = out_last_reg & out_valid_reg;
  assign m_uop_taken    = out_taken_reg & out_valid_reg;
  assign m_grp_valid    = out_grp_valid_reg & {G{rst_n}};
  assign m_grp_ftq_idx  = out_grp_idx_reg;
  assign m_grp_start_pc = out_grp_start_pc_reg;
  assign m_grp_target   = out_grp_target_reg;

endmodule
