// Predecode

`include "af_defines.vh"

module af_predecode (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 rs_valid,
    input  wire                                 bpu_ovr_valid,
    input  wire [            `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input  wire [                `AF_OFF_W-1:0] bpu_ovr_end_off,
    input  wire                                 ic_pd_valid,
    output wire                                 pd_ic_ready,
    input  wire [           `AF_BLOCK_BITS-1:0] ic_pd_data,
    input  wire [                 `AF_PC_W-1:0] ic_pd_pc,
    input  wire [                `AF_OFF_W-1:0] ic_pd_start_off,
    input  wire [                `AF_OFF_W-1:0] ic_pd_end_off,
    input  wire [            `AF_FTQ_PTR_W-1:0] ic_pd_ftq_idx,
    input  wire                                 ic_pd_tail,
    input  wire                                 ic_pd_first,
    input  wire [              `AF_FAULT_W-1:0] ic_pd_fault,
    input  wire [             `AF_IC_WAY_W-1:0] ic_pd_way,
    input  wire                                 ic_pd_evicted,
    input  wire [                `AF_OFF_W-1:0] fetch_first_end_off,
    output wire                                 pd_dec_valid,
    input  wire                                 dec_pd_ready,
    output wire [            `AF_DEC_LANES-1:0] pd_dec_inst_valid,
    output wire [         `AF_DEC_LANES*32-1:0] pd_dec_inst,
    output wire [  `AF_DEC_LANES*`AF_OFF_W-1:0] pd_dec_pc_off,
    output wire [            `AF_DEC_LANES-1:0] pd_dec_cross,
    output wire [`AF_DEC_LANES*`AF_FAULT_W-1:0] pd_dec_fault,
    output wire [            `AF_DEC_LANES-1:0] pd_dec_fault_hi,
    output wire [            `AF_FTQ_PTR_W-1:0] pd_dec_ftq_idx,
    output wire [                 `AF_PC_W-1:0] pd_dec_pc,
    output wire                                 pd_dec_done,
    output wire                                 pd_dec_entry_done,
    output wire [             `AF_IC_WAY_W-1:0] pd_dec_way,
    output wire                                 pd_dec_evicted,
    output wire                                 pd_dec_first,
    input  wire                                 ic_inv_valid,
    input  wire [             `AF_IC_SET_W-1:0] ic_inv_set,
    input  wire [             `AF_IC_WAY_W-1:0] ic_inv_way
);

  localparam LANES = `AF_DEC_LANES;
  localparam HW = `AF_BLOCK_HW;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam PC_W = `AF_PC_W;
  localparam OFF = `AF_OFF_W;
  localparam FAULT_W = `AF_FAULT_W;
  localparam BLOCK_W = PC_W - 5;
  localparam UOP_LIMIT = LANES;
  localparam COUNT_W = UOP_LIMIT + 1;
  localparam [OFF-1:0] LAST_OFF = {OFF{1'b1}};

  // Group kinds
  localparam [2:0] GRP_BLOCK = 3'd0;
  localparam [2:0] GRP_FAULT = 3'd1;
  localparam [2:0] GRP_TAIL = 3'd2;
  localparam [2:0] GRP_STRADDLE = 3'd3;
  localparam [2:0] GRP_CLOSE = 3'd4;
  localparam [2:0] GRP_LONE_TAIL = 3'd5;

  // Entries younger than the override are dropped
  function younger;
    input [PTR_W-1:0] idx;
    input [PTR_W-1:0] ovr_idx;
    reg [PTR_W-1:0] distance;
    begin
      distance = idx - ovr_idx;
      younger  = (distance != {PTR_W{1'b0}}) && (distance <= (1 << (PTR_W - 1)));
    end
  endfunction

  // Add two counts held as thermometer codes, saturating at COUNT_W
  // Bit n-1 of a code is set when the count is n or more.
  function [COUNT_W-1:0] count_add;
    input [COUNT_W-1:0] low;
    input [COUNT_W-1:0] high;
    reg [COUNT_W:0] low_ge;
    reg [COUNT_W:0] high_ge;
    integer total;
    integer part;
    begin
      low_ge  = {low, 1'b1};
      high_ge = {high, 1'b1};
      for (total = 1; total <= COUNT_W; total = total + 1) begin
        count_add[total-1] = 1'b0;
        for (part = 0; part <= total; part = part + 1) begin
          count_add[total-1] = count_add[total-1] | (low_ge[part] & high_ge[total-part]);
        end
      end
    end
  endfunction

  // Open entry, whose straddler waits for its second half
  reg open_valid_reg;
  reg [15:0] open_half_reg;
  reg [PTR_W-1:0] open_idx_reg;
  reg [PC_W-1:0] open_pc_reg;
  reg [BLOCK_W-1:0] open_next_block_reg;
  reg [`AF_IC_WAY_W-1:0] open_way_reg;
  reg open_first_reg;
  reg open_cut_reg;
  reg open_evicted_reg;

  // Successor of a straddler completed by a tail access
  reg skip_valid_reg;
  reg [PTR_W-1:0] skip_idx_reg;
  reg [BLOCK_W-1:0] skip_block_reg;

  // Second group of the current access
  reg resume_valid_reg;
  reg [OFF-1:0] resume_off_reg;

  // Output registers
  reg out_valid_reg;
  reg [LANES-1:0] out_inst_valid_reg;
  reg [LANES*32-1:0] out_inst_reg;
  reg [LANES*OFF-1:0] out_pc_off_reg;
  reg [LANES-1:0] out_cross_reg;
  reg [LANES*FAULT_W-1:0] out_fault_reg;
  reg [LANES-1:0] out_fault_hi_reg;
  reg [PTR_W-1:0] out_ftq_idx_reg;
  reg [PC_W-1:0] out_pc_reg;
  reg out_done_reg;
  reg out_entry_done_reg;
  reg [`AF_IC_WAY_W-1:0] out_way_reg;
  reg out_first_reg;
  reg out_evicted_reg;

  // Mark held groups whose line an eviction notice names
  wire open_evicted = open_evicted_reg | (ic_inv_valid &&
      open_pc_reg[6+:`AF_IC_SET_W] == ic_inv_set && open_way_reg == ic_inv_way);
  wire out_evicted = out_evicted_reg | (ic_inv_valid &&
      out_pc_reg[6+:`AF_IC_SET_W] == ic_inv_set && out_way_reg == ic_inv_way);

  // Split the block into halfword windows
  wire [HW*32-1:0] window;
  wire [HW-1:0] full;
  wire [HW-1:0] two_uops;

  genvar pos;
  generate
    for (pos = 0; pos < HW; pos = pos + 1) begin : g_window
      wire [15:0] low = ic_pd_data[pos*16+:16];
      wire [15:0] high;
      wire [ 4:0] funct5;

      if (pos < HW - 1) begin : g_inner
        assign high = ic_pd_data[(pos+1)*16+:16];
      end else begin : g_edge
        assign high = 16'd0;
      end

      assign full[pos] = (low[1:0] == 2'b11);
      assign window[pos*32+:32] = full[pos] ? {high, low} : {16'd0, low};

      // Stores, SC and AMOs crack into two micro-ops
      assign funct5 = high[15:11];
      assign two_uops[pos] = full[pos] ?
          ((low[6:0] == 7'b0100011) || (low[6:0] == 7'b0100111) ||
           ((low[6:0] == 7'b0101111) && (funct5 != 5'b00010))) :
          (!low[0] && (low[15:13] == 3'b101 || low[15:13] == 3'b110 || low[15:13] == 3'b111));
    end
  endgenerate

  // Start offset of the scan
  // The sequential successor of a straddler starts past its second half
  wire skip_hit = skip_valid_reg && !ic_pd_tail && (ic_pd_ftq_idx == skip_idx_reg) &&
      (ic_pd_pc[PC_W-1:5] == skip_block_reg);
  wire skip_first = skip_hit && !resume_valid_reg && (ic_pd_start_off == {OFF{1'b0}});
  wire [OFF-1:0] scan_off = resume_valid_reg ? resume_off_reg : ic_pd_start_off;

  // The first entry's accesses end where P1 put the entry's end, which fetch
  // learns only after it issued the first access with end 15
  wire [OFF-1:0] scan_end = ic_pd_first ? fetch_first_end_off : ic_pd_end_off;

  // Scan from scan_off and from halfword 1 side by side, and let skip_first
  // pick one after the micro-ops are counted. The block compare of skip_hit
  // then runs beside the scan instead of ahead of it.
  wire [2*OFF-1:0] variant_off = {{{(OFF - 1) {1'b0}}, 1'b1}, scan_off};
  wire [2*HW-1:0] variant_starts;
  wire [2*HW-1:0] variant_fits;
  wire [2*HW*COUNT_W-1:0] variant_rank;
  wire [1:0] variant_straddle;
  wire [1:0] variant_all_fit;

  genvar variant;
  generate
    for (variant = 0; variant < 2; variant = variant + 1) begin : g_scan
      wire [OFF-1:0] first_off = variant_off[variant*OFF+:OFF];

      // Mark instruction starts with a parallel prefix over the halfword states
      reg [HW-1:0] after_start;
      reg [HW-1:0] in_range;
      reg [HW-1:0] image_start;
      reg [HW-1:0] image_half;
      reg [HW-1:0] image_start_prev;
      reg [HW-1:0] image_half_prev;
      reg [HW-1:0] second_half;
      reg [HW-1:0] begins;
      integer half;
      integer step;

      always @* begin
        for (half = 0; half < HW; half = half + 1) begin
          after_start[half] = (half[OFF-1:0] >= first_off);
          in_range[half]    = after_start[half] && (half[OFF-1:0] <= scan_end);
        end

        // A start at a 32-bit encoding makes the next halfword its second half
        image_start = after_start & full;
        image_half  = {HW{1'b0}};
        for (step = 0; step < 4; step = step + 1) begin
          image_start_prev = image_start;
          image_half_prev  = image_half;
          for (half = 0; half < HW; half = half + 1) begin
            if (half >= (1 << step)) begin
              image_start[half] = image_start_prev[half-(1<<step)] ? image_half_prev[half] :
                  image_start_prev[half];
              image_half[half] = image_half_prev[half-(1<<step)] ? image_half_prev[half] :
                  image_start_prev[half];
            end
          end
        end

        second_half = {image_start[HW-2:0], 1'b0};
        begins = in_range & ~second_half;
      end

      wire straddles = begins[HW-1] && full[HW-1];
      wire [HW-1:0] start_marks = begins & ~({straddles, {(HW - 1) {1'b0}}});

      // Count micro-ops and instructions up to each start
      // The counts are thermometer codes that saturate past the lane limit,
      // so every prefix step is a shallow AND-OR instead of a carry chain.
      reg [HW*COUNT_W-1:0] uops;
      reg [HW*COUNT_W-1:0] uops_prev;
      reg [HW*COUNT_W-1:0] ranks;
      reg [HW*COUNT_W-1:0] ranks_prev;
      reg [HW-1:0] fit_marks;

      always @* begin
        for (half = 0; half < HW; half = half + 1) begin
          uops[half*COUNT_W+:COUNT_W] = {{(COUNT_W - 2) {1'b0}}, start_marks[half] && two_uops[half],
              start_marks[half]};
          ranks[half*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, start_marks[half]};
        end
        for (step = 0; step < 4; step = step + 1) begin
          uops_prev  = uops;
          ranks_prev = ranks;
          for (half = 0; half < HW; half = half + 1) begin
            if (half >= (1 << step)) begin
              uops[half*COUNT_W+:COUNT_W] = count_add(uops_prev[(half-(1<<step))*COUNT_W+:COUNT_W],
                  uops_prev[half*COUNT_W+:COUNT_W]);
              ranks[half*COUNT_W+:COUNT_W] = count_add(ranks_prev[(half-(1<<step))*COUNT_W+:COUNT_W],
                  ranks_prev[half*COUNT_W+:COUNT_W]);
            end
          end
        end
        for (half = 0; half < HW; half = half + 1) begin
          fit_marks[half] = start_marks[half] && !uops[half*COUNT_W+UOP_LIMIT];
        end
      end

      assign variant_starts[variant*HW+:HW] = start_marks;
      assign variant_fits[variant*HW+:HW] = fit_marks;
      assign variant_rank[variant*HW*COUNT_W+:HW*COUNT_W] = ranks;
      assign variant_straddle[variant] = straddles;
      assign variant_all_fit[variant] = !uops[(HW-1)*COUNT_W+UOP_LIMIT];
    end
  endgenerate

  // Pick the scan
  wire [HW-1:0] starts = skip_first ? variant_starts[HW+:HW] : variant_starts[0+:HW];
  wire [HW-1:0] fits = skip_first ? variant_fits[HW+:HW] : variant_fits[0+:HW];
  wire [HW*COUNT_W-1:0] rank_code = skip_first ? variant_rank[HW*COUNT_W+:HW*COUNT_W] :
      variant_rank[0+:HW*COUNT_W];
  wire straddle = skip_first ? variant_straddle[1] : variant_straddle[0];
  wire all_fit = skip_first ? variant_all_fit[1] : variant_all_fit[0];

  // Fusion heads whose partner starts right after them
  wire [HW-1:0] fuse_next;
  wire [HW-1:0] next_start;
  wire [HW-1:0] next_fits;

  generate
    for (pos = 0; pos < HW; pos = pos + 1) begin : g_next
      if (pos < HW - 2) begin : g_both
        wire pair_fuse;
        wire pair_jalr_unused;
        wire [19:0] partner = full[pos] ? window[(pos+2)*32+:20] : window[(pos+1)*32+:20];

        af_fuse u_fuse (
            .head     (window[pos*32+:16]),
            .tail     (partner),
            .fuse     (pair_fuse),
            .fuse_jalr(pair_jalr_unused)
        );

        assign fuse_next[pos]  = pair_fuse;
        assign next_start[pos] = full[pos] ? starts[pos+2] : starts[pos+1];
        assign next_fits[pos]  = full[pos] ? fits[pos+2] : fits[pos+1];
      end else if (pos == HW - 2) begin : g_short
        wire pair_fuse;
        wire pair_jalr_unused;

        af_fuse u_fuse (
            .head     (window[pos*32+:16]),
            .tail     (window[(pos+1)*32+:20]),
            .fuse     (pair_fuse),
            .fuse_jalr(pair_jalr_unused)
        );

        assign fuse_next[pos]  = pair_fuse && !full[pos];
        assign next_start[pos] = !full[pos] && starts[pos+1];
        assign next_fits[pos]  = !full[pos] && fits[pos+1];
      end else begin : g_none
        assign fuse_next[pos]  = 1'b0;
        assign next_start[pos] = 1'b0;
        assign next_fits[pos]  = 1'b0;
      end
    end
  endgenerate

  // Hold a fusion head that would be split from its partner
  wire [HW-1:0] last_fit = fits & ~next_fits;
  reg  [HW-1:0] hold;
  integer j;

  always @* begin
    for (j = 0; j < HW; j = j + 1) begin
      hold[j] = last_fit[j] && next_start[j] && fuse_next[j] &&
          !(rank_code[j*COUNT_W] && !rank_code[j*COUNT_W+1]);
    end
  end

  wire [HW-1:0] take = fits & ~hold;
  wire [HW-1:0] remaining = starts & ~take;

  // Close the access once all its micro-ops fit. No head is held then,
  // because a held head needs a start after it that does not fit.
  wire last_group = all_fit;

  // Resume at the first start left over
  reg [OFF-1:0] resume_next;
  always @* begin
    resume_next = {OFF{1'b0}};
    for (j = HW - 1; j >= 0; j = j - 1) begin
      if (remaining[j]) resume_next = j[OFF-1:0];
    end
  end

  // Place the taken instructions into lanes
  // Each lane selects its start by rank alone and is cleared afterwards when
  // that start is not taken. This keeps take off the wide select.
  reg [LANES-1:0] block_valid;
  reg [LANES*32-1:0] block_inst;
  reg [LANES*OFF-1:0] block_pc_off;
  integer k;

  always @* begin
    block_valid  = {LANES{1'b0}};
    block_inst   = {LANES * 32{1'b0}};
    block_pc_off = {LANES * OFF{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      for (j = 0; j < HW; j = j + 1) begin
        if (starts[j] && rank_code[j*COUNT_W+k] && !rank_code[j*COUNT_W+k+1]) begin
          block_valid[k] = block_valid[k] | take[j];
          block_inst[k*32+:32] = block_inst[k*32+:32] | window[j*32+:32];
          block_pc_off[k*OFF+:OFF] = block_pc_off[k*OFF+:OFF] | j[OFF-1:0];
        end
      end
      if (!block_valid[k]) begin
        block_inst[k*32+:32]     = 32'd0;
        block_pc_off[k*OFF+:OFF] = {OFF{1'b0}};
      end
    end
  end

  // Classify the access against the open entry
  wire in_drop = rs_valid || (bpu_ovr_valid && younger(ic_pd_ftq_idx, bpu_ovr_idx));
  wire out_drop = out_valid_reg && bpu_ovr_valid && younger(out_ftq_idx_reg, bpu_ovr_idx);
  wire open_drop = open_valid_reg && bpu_ovr_valid && younger(open_idx_reg, bpu_ovr_idx);
  wire out_free = !out_valid_reg || dec_pd_ready;

  // An override holds the access for a cycle only when it names the access's
  // entry or the open entry, whose end it may change. Any other override
  // leaves the access alone, so overrides of later entries do not delay the
  // first entry of a restart.
  wire ovr_here = bpu_ovr_valid && ((bpu_ovr_idx == ic_pd_ftq_idx) ||
      (open_valid_reg && (bpu_ovr_idx == open_idx_reg)));
  wire work = rst_n && ic_pd_valid && !in_drop && !ovr_here && out_free;

  // An override that ends the open entry below 15 takes its straddler away.
  // The entry is then closed by an empty group that needs no access, because
  // its tail access may never come.
  wire ovr_cut = bpu_ovr_valid && (bpu_ovr_end_off != LAST_OFF);
  wire open_cut = open_valid_reg && ovr_cut && (open_idx_reg == bpu_ovr_idx);
  wire cut_close = rst_n && open_valid_reg && open_cut_reg && !rs_valid && !bpu_ovr_valid && out_free;
  wire has_fault = (ic_pd_fault != `AF_FAULT_NONE);

  wire open_tail = ic_pd_tail && (ic_pd_ftq_idx == open_idx_reg);
  wire open_next = !ic_pd_tail && (ic_pd_ftq_idx == open_idx_reg + 1'b1) &&
      (ic_pd_pc[PC_W-1:5] == open_next_block_reg);

  reg [2:0] kind;
  always @* begin
    if (open_valid_reg) begin
      if (open_cut_reg) kind = GRP_CLOSE;
      else if (open_tail) kind = GRP_TAIL;
      else if (open_next) kind = GRP_STRADDLE;
      else kind = GRP_CLOSE;
    end else if (ic_pd_tail) begin
      kind = GRP_LONE_TAIL;
    end else if (has_fault) begin
      kind = GRP_FAULT;
    end else begin
      kind = GRP_BLOCK;
    end
  end

  // Form the group
  reg                     accept;
  reg [        LANES-1:0] group_valid;
  reg [     LANES*32-1:0] group_inst;
  reg [    LANES*OFF-1:0] group_pc_off;
  reg [        LANES-1:0] group_cross;
  reg [LANES*FAULT_W-1:0] group_fault;
  reg [        LANES-1:0] group_fault_hi;
  reg [        PTR_W-1:0] group_ftq_idx;
  reg [         PC_W-1:0] group_pc;
  reg                     group_done;
  reg                     group_entry_done;
  reg [ `AF_IC_WAY_W-1:0] group_way;
  reg                     group_evicted;
  reg                     group_first;
  reg                     open_set;
  reg                     open_clear;
  reg                     straddle_lane;

  always @* begin
    accept           = 1'b0;
    group_valid      = {LANES{1'b0}};
    group_inst       = {LANES * 32{1'b0}};
    group_pc_off     = {LANES * OFF{1'b0}};
    group_cross      = {LANES{1'b0}};
    group_fault      = {LANES * FAULT_W{1'b0}};
    group_fault_hi   = {LANES{1'b0}};
    group_ftq_idx    = ic_pd_ftq_idx;
    group_pc         = ic_pd_pc;
    group_done       = 1'b1;
    group_entry_done = 1'b1;
    group_way        = ic_pd_way;
    group_evicted    = ic_pd_evicted;
    group_first      = ic_pd_first;
    open_set         = 1'b0;
    open_clear       = 1'b0;
    straddle_lane    = 1'b0;

    case (kind)
      GRP_TAIL: begin
        accept        = 1'b1;
        open_clear    = 1'b1;
        straddle_lane = 1'b1;
      end
      GRP_STRADDLE: begin
        open_clear    = 1'b1;
        group_done    = 1'b0;
        straddle_lane = 1'b1;
      end
      GRP_CLOSE: begin
        open_clear = 1'b1;
        group_done = 1'b0;
      end
      GRP_LONE_TAIL: begin
        accept = 1'b1;
      end
      GRP_FAULT: begin
        accept                   = 1'b1;
        group_valid[0]           = 1'b1;
        group_pc_off[OFF-1:0]    = ic_pd_start_off;
        group_fault[FAULT_W-1:0] = ic_pd_fault;
      end
      default: begin
        accept           = last_group;
        open_set         = last_group && straddle;
        group_done       = last_group;
        group_entry_done = last_group && !straddle;
        group_valid      = block_valid;
        group_inst       = block_inst;
        group_pc_off     = block_pc_off;
      end
    endcase

    // A group of the open entry carries its own index and address
    if (kind == GRP_TAIL || kind == GRP_STRADDLE || kind == GRP_CLOSE) begin
      group_ftq_idx = open_idx_reg;
      group_pc      = open_pc_reg;
      group_way     = open_way_reg;
      group_evicted = open_evicted || ic_pd_evicted;
      group_first   = open_first_reg;
    end

    // Complete the straddler from halfword 0, or report the fault on it
    if (straddle_lane) begin
      group_valid[0]           = 1'b1;
      group_inst[31:0]         = has_fault ? 32'd0 : {ic_pd_data[15:0], open_half_reg};
      group_pc_off[OFF-1:0]    = LAST_OFF;
      group_cross[0]           = 1'b1;
      group_fault[FAULT_W-1:0] = ic_pd_fault;
      group_fault_hi[0]        = has_fault;
    end
  end

  // Resume the successor past the straddler's second half
  wire [OFF-1:0] straddle_resume = (ic_pd_start_off == {OFF{1'b0}}) ?
      {{(OFF - 1) {1'b0}}, 1'b1} : ic_pd_start_off;

  // Take nothing while in reset
  assign pd_ic_ready = rst_n && (in_drop || (work && accept));

  // A tail access without an open entry is taken and makes no group
  wire load = (work && (kind != GRP_LONE_TAIL)) || cut_close;

  // Open entry and resume state
  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid_reg   <= 1'b0;
      resume_valid_reg <= 1'b0;
      resume_off_reg   <= {OFF{1'b0}};
      skip_valid_reg   <= 1'b0;
    end else if (rs_valid) begin
      open_valid_reg   <= 1'b0;
      resume_valid_reg <= 1'b0;
      skip_valid_reg   <= 1'b0;
    end else begin
      if (work || cut_close) begin
        if (open_set) open_valid_reg <= 1'b1;
        else if (open_clear) open_valid_reg <= 1'b0;
        if (kind == GRP_TAIL) skip_valid_reg <= 1'b1;
        else if (!open_valid_reg && !ic_pd_tail) skip_valid_reg <= 1'b0;

        if (kind == GRP_STRADDLE) begin
          resume_valid_reg <= 1'b1;
          resume_off_reg   <= straddle_resume;
        end else if (kind == GRP_BLOCK && !last_group) begin
          resume_valid_reg <= 1'b1;
          resume_off_reg   <= resume_next;
        end else if (accept) begin
          resume_valid_reg <= 1'b0;
        end
      end

      // Drop the state of entries younger than an override. The successor
      // of a straddler keeps its skip while the straddler's own entry keeps
      // end 15.
      if (bpu_ovr_valid) begin
        if (skip_valid_reg && younger(
                skip_idx_reg, bpu_ovr_idx
            ) && !(skip_idx_reg == bpu_ovr_idx + 1'b1 && !ovr_cut))
          skip_valid_reg <= 1'b0;
        if (open_drop) open_valid_reg <= 1'b0;
        if (in_drop) resume_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (work && kind == GRP_TAIL) begin
      skip_idx_reg   <= open_idx_reg + 1'b1;
      skip_block_reg <= open_next_block_reg;
    end
  end

  // Mark the open entry whose straddler an override took away
  always @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      open_cut_reg <= 1'b0;
    end else if (open_cut) begin
      open_cut_reg <= 1'b1;
    end else if (!open_valid_reg) begin
      open_cut_reg <= 1'b0;
    end
  end

  // Track the access while no entry is open
  // These registers are read only while open_valid_reg is set, and the
  // access that opens an entry is the last one loaded. Leaving out the load
  // enable keeps the scan off this wide fan-out.
  always @(posedge clk) begin
    if (!open_valid_reg) begin
      open_half_reg       <= ic_pd_data[(HW-1)*16+:16];
      open_idx_reg        <= ic_pd_ftq_idx;
      open_pc_reg         <= ic_pd_pc;
      open_next_block_reg <= ic_pd_pc[PC_W-1:5] + 1'b1;
      open_way_reg        <= ic_pd_way;
      open_first_reg      <= ic_pd_first;
    end
  end

  always @(posedge clk) begin
    open_evicted_reg <= open_valid_reg ? open_evicted : ic_pd_evicted;
  end

  // Output register
  reg out_valid_next;
  always @* begin
    out_valid_next = out_valid_reg;
    if (rs_valid) out_valid_next = 1'b0;
    else if (load) out_valid_next = 1'b1;
    else if (dec_pd_ready || out_drop) out_valid_next = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg      <= 1'b0;
      out_inst_valid_reg <= {LANES{1'b0}};
    end else begin
      out_valid_reg <= out_valid_next;
      if (load) out_inst_valid_reg <= group_valid;
      else if (!out_valid_next) out_inst_valid_reg <= {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_inst_reg       <= group_inst;
      out_pc_off_reg     <= group_pc_off;
      out_cross_reg      <= group_cross;
      out_fault_reg      <= group_fault;
      out_fault_hi_reg   <= group_fault_hi;
      out_ftq_idx_reg    <= group_ftq_idx;
      out_pc_reg         <= group_pc;
      out_done_reg       <= group_done;
      out_entry_done_reg <= group_entry_done;
      out_way_reg        <= group_way;
      out_first_reg      <= group_first;
    end
  end

  always @(posedge clk) begin
    out_evicted_reg <= load ? group_evicted : out_evicted;
  end

  assign pd_dec_valid      = out_valid_reg;
  assign pd_dec_inst_valid = out_inst_valid_reg;
  assign pd_dec_inst       = out_inst_reg;
  assign pd_dec_pc_off     = out_pc_off_reg;
  assign pd_dec_cross      = out_cross_reg;
  assign pd_dec_fault      = out_fault_reg;
  assign pd_dec_fault_hi   = out_fault_hi_reg;
  assign pd_dec_ftq_idx    = out_ftq_idx_reg;
  assign pd_dec_pc         = out_pc_reg;
  assign pd_dec_done       = out_done_reg;
  assign pd_dec_entry_done = out_entry_done_reg;
  assign pd_dec_way        = out_way_reg;
  assign pd_dec_first      = out_first_reg;
  assign pd_dec_evicted    = out_evicted;

endmodule
