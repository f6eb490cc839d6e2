// Micro-op cache fill collection and fill buffer

`include "af_defines.vh"

module af_uc_fill (
    input wire clk,
    input wire rst_n,

    // Restart bus, clear, override and control
    input wire                     rs_valid,
    input wire                     clear,
    input wire                     bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire                     ctrl_uc_dis,
    input wire [   `AF_PRIV_W-1:0] cur_priv,

    // Decode-path groups taken by the queue, with their entry's end
    input wire                               dec_uq_valid,
    input wire [          `AF_DEC_LANES-1:0] dec_uq_uop_valid,
    input wire [`AF_DEC_LANES*`AF_UOP_W-1:0] dec_uq_uop,
    input wire [          `AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    input wire [            `AF_BLOCK_W-1:0] dec_uq_block,
    input wire                               dec_uq_entry_done,
    input wire [           `AF_IC_WAY_W-1:0] dec_uq_way,
    input wire                               dec_uq_first,
    input wire                               dec_uq_evicted,
    input wire                               uq_dec_take,
    input wire [              `AF_OFF_W-1:0] align_end_off,

    // Eviction notice, in the cycle in which it is presented
    input wire                    inv_valid,
    input wire [`AF_IC_SET_W-1:0] inv_set,
    input wire [`AF_IC_WAY_W-1:0] inv_way,

    // Oldest fill, written from the back of the fill sequence
    input  wire                                   head_write,
    input  wire                                   head_due,
    output wire [                `AF_BLOCK_W-1:0] head_block,
    output wire [                  `AF_OFF_W-1:0] head_start,
    output wire [                  `AF_OFF_W-1:0] head_end,
    output wire                                   head_spill,
    output wire [                 `AF_PRIV_W-1:0] head_priv,
    output wire [               `AF_IC_WAY_W-1:0] head_ic_way,
    output wire [                  `AF_OFF_W-1:0] head_count,
    output wire [`AF_UC_ENTRY_UOPS*`AF_UOP_W-1:0] head_uops,

    // Fill entering the sequence: the oldest fill not yet in it
    input  wire [                               1:0] issue_index,
    output wire                                      issue_valid,
    output wire                                      issue_drop,
    output wire [                   `AF_BLOCK_W-1:0] issue_block,
    output wire [                     `AF_OFF_W-1:0] issue_start,
    output wire [                     `AF_OFF_W-1:0] issue_count,
    output wire [                  `AF_BLOCK_HW-1:0] issue_cut,
    output wire [`AF_BLOCK_HW*`AF_UC_ENTRY_UOPS-1:0] issue_below,

    // Fills dropped in this cycle, and banks of fills that have waited
    output wire [3:0] slot_drop,
    output wire [1:0] urgent_banks,

    // A complete fill left without being written
    output wire fill_drop
);

  localparam UOP_W = `AF_UOP_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam LANES = `AF_DEC_LANES;
  localparam ENTRY_UOPS = `AF_UC_ENTRY_UOPS;
  localparam SLOTS = 4;
  localparam AGE_URGENT = 3'd3;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam OFF_W = `AF_OFF_W;
  localparam HW = `AF_BLOCK_HW;
  localparam COUNT_W = 4;
  localparam WAY_W = `AF_IC_WAY_W;
  localparam PRIV_W = `AF_PRIV_W;

  integer i;
  integer j;

  // Collection state, declared here for the notice compare of new groups
  reg collect_active_reg;
  reg [PTR_W-1:0] collect_idx_reg;
  reg [BLOCK_W-1:0] collect_block_reg;
  reg [WAY_W-1:0] collect_way_reg;

  // ---------------------------------------------------------------------
  // Group stage
  // ---------------------------------------------------------------------

  // Register the group first, because the end offset arrives late
  reg group_valid_reg;
  reg group_lost_reg;
  reg [LANES-1:0] group_uop_valid_reg;
  reg [LANES*UOP_W-1:0] group_uop_reg;
  reg [PTR_W-1:0] group_idx_reg;
  reg [BLOCK_W-1:0] group_block_reg;
  reg group_entry_done_reg;
  reg [WAY_W-1:0] group_way_reg;
  reg [OFF_W-1:0] group_end_reg;

  // A group that starts an entry is checked against a notice by its own line;
  // a later group belongs to the line of the entry's first group
  wire port_take = dec_uq_valid && uq_dec_take;
  wire port_new = !(group_valid_reg && group_idx_reg == dec_uq_ftq_idx) &&
      !(collect_active_reg && collect_idx_reg == dec_uq_ftq_idx);
  wire port_evicted = (inv_valid && port_new && dec_uq_block[6:1] == inv_set &&
      dec_uq_way == inv_way) || dec_uq_evicted;

  // Remember the first override after a restart. Only it can name the first
  // entry, whose groups then arrive, marked first, after the override, and
  // whose fill is dropped.
  reg ovr_seen_reg;
  reg first_ovr_reg;
  reg [PTR_W-1:0] first_ovr_idx_reg;

  always @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      ovr_seen_reg  <= 1'b0;
      first_ovr_reg <= 1'b0;
    end else if (bpu_ovr_valid && !ovr_seen_reg) begin
      ovr_seen_reg  <= 1'b1;
      first_ovr_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (bpu_ovr_valid && !ovr_seen_reg) begin
      first_ovr_idx_reg <= bpu_ovr_idx;
    end
  end

  wire port_first_ovr = dec_uq_first && first_ovr_reg && (dec_uq_ftq_idx == first_ovr_idx_reg);

  // Lose a group of the overridden entry or a younger one. An entry older
  // than the override is left as it is, so its groups still fill.
  wire [PTR_W-1:0] port_ovr_gap = bpu_ovr_idx - dec_uq_ftq_idx;
  wire port_ovr_older = port_ovr_gap != {PTR_W{1'b0}} && !port_ovr_gap[PTR_W-1];
  wire port_ovr_lost = bpu_ovr_valid && !port_ovr_older;

  // Keep a group that was taken while fills were off or dropped, so that
  // its entry is known and the rest of the entry is ignored
  always @(posedge clk) begin
    if (!rst_n) begin
      group_valid_reg <= 1'b0;
      group_lost_reg  <= 1'b0;
    end else begin
      group_valid_reg <= port_take && !rs_valid;
      group_lost_reg  <= ctrl_uc_dis || port_ovr_lost || port_evicted || port_first_ovr;
    end
  end

  // Capture every offered group so that the late take enables one flop only
  always @(posedge clk) begin
    if (dec_uq_valid) begin
      group_uop_valid_reg  <= dec_uq_uop_valid;
      group_uop_reg        <= dec_uq_uop;
      group_idx_reg        <= dec_uq_ftq_idx;
      group_block_reg      <= dec_uq_block;
      group_entry_done_reg <= dec_uq_entry_done;
      group_way_reg        <= dec_uq_way;
      group_end_reg        <= align_end_off;
    end
  end

  // ---------------------------------------------------------------------
  // Collector
  // ---------------------------------------------------------------------

  reg collect_bad_reg;
  reg [OFF_W-1:0] collect_start_reg;
  reg [COUNT_W-1:0] collect_count_reg;
  reg [ENTRY_UOPS*UOP_W-1:0] collect_uops_reg;
  reg [UOP_W-1:0] collect_last_reg;

  reg collect_active_next;
  reg collect_bad_next;
  reg [PTR_W-1:0] collect_idx_next;
  reg [BLOCK_W-1:0] collect_block_next;
  reg [WAY_W-1:0] collect_way_next;
  reg [OFF_W-1:0] collect_start_next;
  reg [COUNT_W-1:0] collect_count_next;
  reg [ENTRY_UOPS*UOP_W-1:0] collect_uops_next;
  reg [UOP_W-1:0] collect_last_next;

  // Micro-ops of the group at or below the entry's end, a prefix of the lanes
  reg [LANES-1:0] kept;
  reg [COUNT_W-1:0] kept_count;
  reg kept_exc;

  always @(*) begin
    kept_count = {COUNT_W{1'b0}};
    kept_exc   = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      kept[i] = group_uop_valid_reg[i] && (group_uop_reg[i*UOP_W+102+:OFF_W] <= group_end_reg);
      if (kept[i]) begin
        kept_count = kept_count + 1'b1;
        if (group_uop_reg[i*UOP_W+106+:2] != `AF_EXC_NONE) begin
          kept_exc = 1'b1;
        end
      end
    end
  end

  // Last micro-op checks at the end of the entry
  wire [OFF_W-1:0] last_pc_off = collect_last_next[102+:OFF_W];
  wire [2:0] last_hw_len = collect_last_next[99+:3];
  wire last_fused = collect_last_next[`AF_UOP_FUSED];
  wire [OFF_W+1:0] last_after = {2'b00, last_pc_off} + {3'b000, last_hw_len};
  wire last_past_end = last_after > {2'b00, group_end_reg} + 6'd1;
  wire last_cross = last_after > HW;

  wire group_new = !collect_active_reg || collect_idx_reg != group_idx_reg;
  wire group_evicted = inv_valid && group_block_reg[6:1] == inv_set && group_way_reg == inv_way;
  wire collect_evicted = inv_valid && collect_block_reg[6:1] == inv_set &&
      collect_way_reg == inv_way;

  reg fill_complete;
  reg fill_ready;
  reg fill_killed;
  reg drop_now;
  reg [PTR_W-1:0] collect_ovr_gap;
  reg collect_ovr_lost;
  reg [ENTRY_UOPS*UOP_W-1:0] append;
  reg [COUNT_W:0] total;

  always @(*) begin
    collect_active_next = collect_active_reg;
    collect_bad_next    = collect_bad_reg;
    collect_idx_next    = collect_idx_reg;
    collect_block_next  = collect_block_reg;
    collect_way_next    = collect_way_reg;
    collect_start_next  = collect_start_reg;
    collect_count_next  = collect_count_reg;
    collect_uops_next   = collect_uops_reg;
    collect_last_next   = collect_last_reg;
    fill_complete       = 1'b0;
    fill_ready          = 1'b0;
    fill_killed         = 1'b0;
    append              = collect_uops_reg;
    total               = {1'b0, collect_count_reg};

    // Drop the entry being collected on a notice of its line
    drop_now            = collect_active_reg && collect_evicted;

    if (group_valid_reg) begin
      // Start a new entry on a new index
      if (group_new) begin
        collect_bad_next   = group_lost_reg;
        collect_idx_next   = group_idx_reg;
        collect_block_next = group_block_reg;
        collect_way_next   = group_way_reg;
        collect_count_next = {COUNT_W{1'b0}};
        drop_now           = group_evicted;
      end
      collect_active_next = 1'b1;
      if (group_lost_reg) begin
        collect_bad_next = 1'b1;
      end

      // Append the kept micro-ops
      total = {1'b0, collect_count_next} + {1'b0, kept_count};
      if (collect_count_next == {COUNT_W{1'b0}} && kept[0]) begin
        collect_start_next = group_uop_reg[102+:OFF_W];
      end
      for (i = 0; i < ENTRY_UOPS; i = i + 1) begin
        for (j = 0; j < LANES; j = j + 1) begin
          if (kept[j] && i[4:0] == {1'b0, collect_count_next} + j[4:0]) begin
            append[i*UOP_W+:UOP_W] = group_uop_reg[j*UOP_W+:UOP_W];
          end
        end
      end
      for (j = 0; j < LANES; j = j + 1) begin
        if (kept[j]) begin
          collect_last_next = group_uop_reg[j*UOP_W+:UOP_W];
        end
      end
      collect_uops_next = append;
      if (total > ENTRY_UOPS || kept_exc) begin
        collect_bad_next = 1'b1;
      end
      collect_count_next = total > ENTRY_UOPS ? ENTRY_UOPS[COUNT_W-1:0] : total[COUNT_W-1:0];

      // Close the entry. A fill that completes in the cycle of a notice of
      // its line is a complete fill dropped, and is reported.
      if (group_entry_done_reg) begin
        collect_active_next = 1'b0;
        fill_complete = !collect_bad_next && collect_count_next != {COUNT_W{1'b0}} &&
            !(last_fused && last_past_end) && !(collect_block_next[0] && last_cross);
        fill_killed = fill_complete && drop_now;
        fill_complete = fill_complete && !drop_now;
      end
    end

    // An override spoils the entry still being collected when that entry is
    // the overridden one or younger, but not a fill that completes in its
    // cycle, whose last group came before it
    collect_ovr_gap = bpu_ovr_idx - collect_idx_next;
    collect_ovr_lost = bpu_ovr_valid &&
        !(collect_ovr_gap != {PTR_W{1'b0}} && !collect_ovr_gap[PTR_W-1]);
    if (drop_now || collect_ovr_lost) begin
      collect_bad_next = 1'b1;
    end

    // A restart ends the entry being collected and keeps a fill that
    // completes in its cycle
    fill_ready = fill_complete;
    if (rs_valid) begin
      collect_active_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      collect_active_reg <= 1'b0;
      collect_bad_reg    <= 1'b0;
      collect_count_reg  <= {COUNT_W{1'b0}};
    end else begin
      collect_active_reg <= collect_active_next;
      collect_bad_reg    <= collect_bad_next;
      collect_count_reg  <= collect_count_next;
    end
  end

  always @(posedge clk) begin
    collect_idx_reg   <= collect_idx_next;
    collect_block_reg <= collect_block_next;
    collect_way_reg   <= collect_way_next;
    collect_start_reg <= collect_start_next;
    collect_uops_reg  <= collect_uops_next;
    collect_last_reg  <= collect_last_next;
  end

  // ---------------------------------------------------------------------
  // Fill buffer
  // ---------------------------------------------------------------------

  localparam META_W = BLOCK_W + 3 * OFF_W + 1 + PRIV_W + WAY_W;

  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS*3-1:0] slot_age_reg;
  reg [SLOTS*META_W-1:0] slot_meta_reg;
  reg [SLOTS*ENTRY_UOPS*UOP_W-1:0] slot_uops_reg;

  reg [SLOTS-1:0] slot_valid_next;
  reg [SLOTS*3-1:0] slot_age_next;
  reg [SLOTS*META_W-1:0] slot_meta_next;
  reg [SLOTS*ENTRY_UOPS*UOP_W-1:0] slot_uops_next;

  // New fill: block, start, end, count, spill, priv, way
  wire [META_W-1:0] new_meta = {
    collect_block_next,
    collect_start_next,
    group_end_reg,
    collect_count_next,
    !collect_block_next[0] && last_cross,
    cur_priv,
    collect_way_next
  };

  // A slot matches the evicted line by set, line_hi and way
  reg [SLOTS-1:0] slot_inv;
  reg [SLOTS-1:0] slot_leave;
  reg [2:0] live_count;
  reg drop_any;
  reg head_leaves;
  integer version;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_inv[i] = inv_valid && slot_meta_reg[i*META_W+META_W-BLOCK_W+1+:6] == inv_set &&
          slot_meta_reg[i*META_W+:WAY_W] == inv_way;
    end
  end

  always @(*) begin
    drop_any = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_valid_reg[i] && (clear || slot_inv[i])) begin
        drop_any = 1'b1;
      end
    end
    if (fill_killed || (fill_complete && clear)) begin
      drop_any = 1'b1;
    end
    if (fill_complete && !clear && slot_valid_reg == {SLOTS{1'b1}} &&
        !(head_write || slot_inv != {SLOTS{1'b0}})) begin
      drop_any = 1'b1;
    end
  end

  // Build the next buffer twice, with and without the head written this
  // cycle, and pick one by the write that is due. The due write leaves out
  // the clear and the first lookup, which arrive late: a clear empties the
  // buffer, and a first lookup never meets a due write. So the slot select
  // waits for neither.
  reg [SLOTS-1:0] keep_valid[0:1];
  reg [SLOTS*3-1:0] keep_age[0:1];
  reg [SLOTS*META_W-1:0] keep_meta[0:1];
  reg [SLOTS*ENTRY_UOPS*UOP_W-1:0] keep_uops[0:1];

  always @(*) begin
    for (version = 0; version < 2; version = version + 1) begin
      keep_valid[version] = {SLOTS{1'b0}};
      keep_age[version]   = slot_age_reg;
      keep_meta[version]  = slot_meta_reg;
      keep_uops[version]  = slot_uops_reg;
      live_count          = 3'd0;

      // Keep the survivors in order
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_leave[i] = slot_inv[i] || (i == 0 && version == 1);
        if (slot_valid_reg[i] && !slot_leave[i]) begin
          keep_valid[version][live_count[1:0]] = 1'b1;
          keep_age[version][live_count[1:0]*3+:3] = slot_age_reg[i*3+:3] == AGE_URGENT ?
              AGE_URGENT : slot_age_reg[i*3+:3] + 3'd1;
          keep_meta[version][live_count[1:0]*META_W+:META_W] = slot_meta_reg[i*META_W+:META_W];
          keep_uops[version][live_count[1:0]*ENTRY_UOPS*UOP_W+:ENTRY_UOPS*UOP_W] =
              slot_uops_reg[i*ENTRY_UOPS*UOP_W+:ENTRY_UOPS*UOP_W];
          live_count = live_count + 3'd1;
        end
      end

      // Append a completed fill, which is lost when the buffer is full
      if (fill_ready && live_count < SLOTS) begin
        keep_valid[version][live_count[1:0]] = 1'b1;
        keep_age[version][live_count[1:0]*3+:3] = 3'd0;
        keep_meta[version][live_count[1:0]*META_W+:META_W] = new_meta;
        keep_uops[version][live_count[1:0]*ENTRY_UOPS*UOP_W+:ENTRY_UOPS*UOP_W] = collect_uops_next;
      end
    end

    head_leaves     = head_due && !slot_inv[0];
    slot_valid_next = keep_valid[head_leaves] & {SLOTS{!clear}};
    slot_age_next   = keep_age[head_leaves];
    slot_meta_next  = keep_meta[head_leaves];
    slot_uops_next  = keep_uops[head_leaves];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      slot_age_reg   <= {SLOTS * 3{1'b0}};
    end else begin
      slot_valid_reg <= slot_valid_next;
      slot_age_reg   <= slot_age_next;
    end
  end

  always @(posedge clk) begin
    slot_meta_reg <= slot_meta_next;
    slot_uops_reg <= slot_uops_next;
  end

  // ---------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------

  wire [META_W-1:0] head_meta = slot_meta_reg[0+:META_W];

  assign {head_block, head_start, head_end, head_count, head_spill, head_priv, head_ic_way} =
      head_meta;
  assign head_uops = slot_uops_reg[0+:ENTRY_UOPS*UOP_W];
  assign fill_drop = drop_any;

  // Fill entering the sequence
  wire [BLOCK_W+OFF_W-1:0] issue_key = slot_meta_reg[issue_index*META_W+META_W-BLOCK_W-OFF_W+:
      BLOCK_W+OFF_W];
  wire [ENTRY_UOPS*UOP_W-1:0] issue_uops = slot_uops_reg[issue_index*ENTRY_UOPS*UOP_W+:ENTRY_UOPS*UOP_W];

  assign slot_drop = slot_valid_reg & (slot_inv | {SLOTS{clear}});
  assign issue_valid = slot_valid_reg[issue_index];
  assign issue_drop = slot_drop[issue_index];
  assign {issue_block, issue_start} = issue_key;
  assign issue_count = slot_meta_reg[issue_index*META_W+META_W-BLOCK_W-3*OFF_W+:OFF_W];

  // Hold the bank of every fill that has waited, counting the cycle in which
  // it became complete as its first
  reg [1:0] urgent;
  always @(*) begin
    urgent = 2'b00;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_valid_reg[i] && slot_age_reg[i*3+:3] == AGE_URGENT) begin
        urgent[slot_meta_reg[i*META_W+META_W-BLOCK_W]] = 1'b1;
      end
    end
  end
  assign urgent_banks = urgent;

  // Cut table and micro-op masks of the fill at the front, one row per
  // requested end
  reg [HW-1:0] cut;
  reg [HW*ENTRY_UOPS-1:0] below;
  reg [OFF_W-1:0] uop_pc_off;
  reg [OFF_W+1:0] uop_after;

  always @(*) begin
    cut   = {HW{1'b0}};
    below = {HW * ENTRY_UOPS{1'b0}};
    for (i = 0; i < HW; i = i + 1) begin
      for (j = 0; j < ENTRY_UOPS; j = j + 1) begin
        uop_pc_off = issue_uops[j*UOP_W+102+:OFF_W];
        uop_after  = {2'b00, uop_pc_off} + {3'b000, issue_uops[j*UOP_W+99+:3]};
        if (j < issue_count && uop_pc_off <= i[OFF_W-1:0]) begin
          below[i*ENTRY_UOPS+j] = 1'b1;
          if (issue_uops[j*UOP_W+`AF_UOP_FUSED] && uop_after > i[OFF_W+1:0] + 6'd1) begin
            cut[i] = 1'b1;
          end
        end
      end
    end
  end

  assign issue_cut   = cut;
  assign issue_below = below;

endmodule
