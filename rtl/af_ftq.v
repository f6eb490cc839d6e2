// Fetch target queue

`include "af_defines.vh"

module af_ftq (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     rs_valid,
    input  wire                                     rs_flush,
    input  wire [                `AF_FTQ_IDX_W-1:0] rs_ftq_idx,
    input  wire [                    `AF_OFF_W-1:0] rs_pc_off,
    // Used by the bound checker only, the entry has no length field
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                              2:0] rs_hw_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   `AF_KIND_W-1:0] rs_kind,
    input  wire                                     rs_taken,
    input  wire [                     `AF_PC_W-1:0] rs_target,
    input  wire [                              1:0] cmt_valid,
    // Used by the bound checker only, records always name the head pair
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              2*`AF_FTQ_IDX_W-1:0] cmt_ftq_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  2*`AF_OFF_W-1:0] cmt_pc_off,
    input  wire [                          2*3-1:0] cmt_hw_len,
    input  wire [                 2*`AF_KIND_W-1:0] cmt_kind,
    input  wire [                              1:0] cmt_taken,
    input  wire [                   2*`AF_PC_W-1:0] cmt_target,
    input  wire [                              1:0] bpu_wr_valid,
    input  wire [                   2*`AF_PC_W-1:0] bpu_wr_start_pc,
    input  wire [                  2*`AF_OFF_W-1:0] bpu_wr_end_off,
    input  wire [                              1:0] bpu_wr_taken,
    input  wire [                 2*`AF_KIND_W-1:0] bpu_wr_kind,
    input  wire [                   2*`AF_PC_W-1:0] bpu_wr_target,
    input  wire [                 2*`AF_META_W-1:0] bpu_wr_meta,
    input  wire [                 2*`AF_HIST_W-1:0] bpu_wr_hist,
    input  wire [             2*`AF_RAS_CKPT_W-1:0] bpu_wr_ras,
    input  wire [                              1:0] bpu_verify,
    input  wire [                              1:0] bpu_verify_quiet,
    input  wire                                     bpu_walk,
    input  wire                                     bpu_ovr_valid,
    input  wire [                `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input  wire [                    `AF_OFF_W-1:0] bpu_ovr_end_off,
    input  wire                                     bpu_ovr_taken,
    input  wire [                   `AF_KIND_W-1:0] bpu_ovr_kind,
    input  wire [                     `AF_PC_W-1:0] bpu_ovr_target,
    input  wire [                   `AF_META_W-1:0] bpu_ovr_meta,
    output wire [                `AF_FTQ_PTR_W-1:0] ftq_tail,
    output wire                                     ftq_alloc_ok,
    output wire                                     ftq_restart_ok,
    output wire [                     `AF_PC_W-1:0] ftq_rs_start_pc,
    output wire [                   `AF_HIST_W-1:0] ftq_rs_hist,
    output wire [               `AF_RAS_CKPT_W-1:0] ftq_rs_ras,
    output wire [                              1:0] ftq_upd_valid,
    output wire [                              1:0] ftq_upd_skip,
    output wire [                  2*`AF_UPD_W-1:0] ftq_upd_rec,
    input  wire [                              1:0] bpu_upd_take,
    output wire [                              1:0] ftq_fetch_valid,
    output wire [                `AF_FTQ_PTR_W-1:0] ftq_fetch_idx,
    output wire [                   2*`AF_PC_W-1:0] ftq_fetch_start_pc,
    output wire [                  2*`AF_OFF_W-1:0] ftq_fetch_end_off,
    input  wire [                              1:0] fetch_ftq_take,
    output wire                                     ftq_pf_valid,
    output wire [                `AF_FTQ_PTR_W-1:0] ftq_pf_idx,
    output wire [                     `AF_PC_W-1:0] ftq_pf_pc,
    input  wire                                     ic_pf_take,
    // Slot reads ignore the wrap bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              3*`AF_FTQ_PTR_W-1:0] uq_align_idx,
    output wire [                  3*`AF_OFF_W-1:0] ftq_align_end_off,
    output wire [                              2:0] ftq_align_taken,
    input  wire [`AF_GRP_ENTRIES*`AF_FTQ_PTR_W-1:0] uq_grp_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [     `AF_GRP_ENTRIES*`AF_PC_W-1:0] ftq_grp_start_pc,
    output wire [     `AF_GRP_ENTRIES*`AF_PC_W-1:0] ftq_grp_target
);

  localparam PC_W = `AF_PC_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam IDX_W = `AF_FTQ_IDX_W;
  localparam OFF_W = `AF_OFF_W;
  localparam KIND_W = `AF_KIND_W;
  localparam META_W = `AF_META_W;
  localparam HIST_W = `AF_HIST_W;
  localparam RAS_W = `AF_RAS_CKPT_W;
  localparam UPD_W = `AF_UPD_W;
  localparam UPDQ_CNT_W = `AF_UPDQ_CNT_W;
  localparam DEPTH = `AF_FTQ_DEPTH;
  localparam GRP_ENTRIES = `AF_GRP_ENTRIES;

  // Keep two entries back for a restart pair
  localparam [PTR_W-1:0] ALLOC_MAX_LIVE = DEPTH - 4;
  localparam [PTR_W-1:0] RESTART_MAX_LIVE = DEPTH - 2;
  localparam [UPDQ_CNT_W:0] UPDQ_MAX_RESERVED = `AF_UPDQ_DEPTH - 2;

  // Keep two more update-queue slots back for an ordinary pair, so that the
  // first pair after a restart always fits
  localparam [UPDQ_CNT_W:0] UPDQ_ALLOC_RESERVED = `AF_UPDQ_DEPTH - 4;

  // Entry fields
  reg  [      PC_W-1:0] start_pc_reg                              [0:DEPTH-1];
  reg  [     OFF_W-1:0] end_off_reg                               [0:DEPTH-1];
  reg                   taken_reg                                 [0:DEPTH-1];
  reg  [    KIND_W-1:0] kind_reg                                  [0:DEPTH-1];
  reg  [      PC_W-1:0] target_reg                                [0:DEPTH-1];
  reg  [    META_W-1:0] meta_reg                                  [0:DEPTH-1];
  reg                   quiet_reg                                 [0:DEPTH-1];
  reg  [    HIST_W-1:0] hist_reg                                  [0:DEPTH-1];
  reg  [     RAS_W-1:0] ras_reg                                   [0:DEPTH-1];

  // Pointers
  reg  [     PTR_W-1:0] head_reg;
  reg  [     PTR_W-1:0] verified_reg;
  reg  [     PTR_W-1:0] fetch_reg;
  reg  [     PTR_W-1:0] prefetch_reg;
  reg  [     PTR_W-1:0] tail_reg;
  reg                   alloc_ok_reg;
  reg                   restart_ok_reg;
  reg  [     PTR_W-1:0] head_next;
  reg  [     PTR_W-1:0] verified_next;
  reg  [     PTR_W-1:0] fetch_next;
  reg  [     PTR_W-1:0] prefetch_next;
  reg  [     PTR_W-1:0] tail_next;
  reg                   alloc_ok_next;
  reg                   restart_ok_next;

  // Update queue
  wire [           1:0] updq_push;
  wire [           1:0] updq_push_skip;
  wire [UPDQ_CNT_W-1:0] updq_count;

  // Measure every pointer from the head
  wire [     IDX_W-1:0] head_slot = head_reg[IDX_W-1:0];
  wire [     PTR_W-1:0] tail_off = tail_reg - head_reg;
  wire [     PTR_W-1:0] verified_off = verified_reg - head_reg;
  wire [     PTR_W-1:0] fetch_off = fetch_reg - head_reg;
  wire [     PTR_W-1:0] prefetch_off = prefetch_reg - head_reg;

  // Map the restart index onto the live range
  wire                  rs_below_head;
  wire [     IDX_W-1:0] rs_rel;
  wire [     PTR_W-1:0] rs_ptr;
  wire [     PTR_W-1:0] rs_ptr_plus1;
  wire [     PTR_W-1:0] rs_ptr_plus2;
  wire                  rs_beyond;
  wire [     PTR_W-1:0] rs_tail;
  wire [     PTR_W-1:0] rs_fetch;

  // Measure the index from the head slot. The pointer keeps the index bits
  // and takes the head's wrap bit, flipped when the index lies below the
  // head slot.
  assign {rs_below_head, rs_rel} = {1'b0, rs_ftq_idx} - {1'b0, head_slot};
  assign rs_ptr = {head_reg[PTR_W-1] ^ rs_below_head, rs_ftq_idx};
  assign rs_ptr_plus1 = rs_ptr + 1'b1;
  assign rs_ptr_plus2 = rs_ptr_plus1 + 1'b1;

  // Test the index against the slots from head to tail
  assign rs_beyond = {1'b0, rs_rel} > tail_off;

  // A flush beyond the tail is taken as a flush at the tail, because a flush
  // during the table clear after reset may carry any index.
  assign rs_tail = !rs_flush ? rs_ptr_plus1 : rs_beyond ? tail_reg : rs_ptr;
  assign rs_fetch = !rs_flush ? rs_ptr_plus2 : rs_beyond ? tail_reg + 1'b1 : rs_ptr_plus1;

  wire restart = rs_valid;
  wire truncate = rs_valid & ~rs_flush;
  wire override = bpu_ovr_valid & ~rs_valid;
  wire [1:0] write = bpu_wr_valid & {2{~rs_valid}};

  // Write P1's pair into the two slots at the tail whenever they are free,
  // whatever the restart, the override or P1 say. Only the pointers take the
  // late signals. A slot at or beyond the tail is dead and becomes live only
  // through a P1 write that moves the tail over it in the same cycle, so its
  // content is never seen before that write.
  wire [PTR_W-1:0] ovr_tail = bpu_ovr_idx + 1'b1;
  wire [PTR_W-1:0] wr_base = bpu_ovr_valid ? ovr_tail : tail_reg;

  wire [1:0] cmt_count = {1'b0, cmt_valid[0]} + {1'b0, cmt_valid[1]};
  wire [1:0] wr_count = {1'b0, write[0]} + {1'b0, write[1]};
  wire [PTR_W-1:0] tail_plus1 = wr_base + 1'b1;
  wire [PTR_W-1:0] tail_plus2 = wr_base + {{(PTR_W - 2) {1'b0}}, 2'd2};

  // Advance prefetch, never behind fetch. The result is formed for every
  // prefetch take and fetch take count, with the override applied, and the
  // two takes pick last, because both come late from the caches' lookups.
  wire [PTR_W-1:0] ovr_tail_off = ovr_tail - head_reg;

  reg [PTR_W-1:0] fetch_step;
  reg [4*2*PTR_W-1:0] prefetch_by_take;
  reg [PTR_W-1:0] take_step;
  reg [PTR_W-1:0] take_step_off;
  reg [PTR_W-1:0] take_fetch;
  reg [PTR_W-1:0] take_fetch_off;
  reg [PTR_W-1:0] take_kept;
  reg [PTR_W-1:0] take_kept_off;
  integer take;
  integer pf_take;

  always @* begin
    for (pf_take = 0; pf_take < 2; pf_take = pf_take + 1) begin
      for (take = 0; take < 4; take = take + 1) begin
        take_step      = prefetch_reg + pf_take[PTR_W-1:0];
        take_step_off  = take_step - head_reg;
        take_fetch     = fetch_reg + take[PTR_W-1:0];
        take_fetch_off = take_fetch - head_reg;
        take_kept      = (take_step_off < take_fetch_off) ? take_fetch : take_step;
        take_kept_off  = (take_step_off < take_fetch_off) ? take_fetch_off : take_step_off;
        if (bpu_ovr_valid && (take_kept_off > ovr_tail_off)) begin
          take_kept = ovr_tail;
        end
        prefetch_by_take[(pf_take*4+take)*PTR_W+:PTR_W] = take_kept;
      end
    end
    fetch_step = fetch_reg + {{(PTR_W - 2) {1'b0}}, fetch_ftq_take};
  end

  wire [2:0] prefetch_pick = {ic_pf_take, fetch_ftq_take};
  wire [PTR_W-1:0] prefetch_kept = prefetch_by_take[prefetch_pick*PTR_W+:PTR_W];

  // Restart beats override, override beats the P1 pair
  always @* begin
    head_next     = head_reg + {{(PTR_W - 2) {1'b0}}, cmt_count};
    verified_next = verified_reg + {{(PTR_W - 2) {1'b0}}, bpu_verify};
    fetch_next    = fetch_step;
    prefetch_next = prefetch_kept;
    tail_next     = (wr_count == 2'd2) ? tail_plus2 : (wr_count == 2'd1) ? tail_plus1 : wr_base;

    if (restart) begin
      tail_next     = rs_tail;
      verified_next = rs_tail;
      fetch_next    = rs_fetch;
      prefetch_next = rs_fetch;
    end else if (override) begin
      verified_next = ovr_tail;
    end
  end

  // Register the allocation limits for the next cycle. The restart flags are
  // bounds on rs_rel, the restart index less the head slot, worked out ahead
  // from registered state, because the restart index arrives late. Entry k
  // of a redirect leaves rs_rel + 1 live entries, a flush rs_rel, less the
  // commits of the cycle. The BUDGET_W values are two's complement.
  localparam BUDGET_W = UPDQ_CNT_W + 2;
  localparam [BUDGET_W-1:0] UPDQ_BUDGET = {1'b0, UPDQ_MAX_RESERVED};

  // Keep cmt_valid out of the sums. It comes late through the reset gate at
  // the top level, and every commit frees one entry and queues one record, so
  // it cancels from the reserved count and enters only the live counts, which
  // are formed for each commit count and picked last.
  function pick_commits;
    input [2:0] by_count;
    input [1:0] count;
    begin
      case (count)
        2'd0:    pick_commits = by_count[0];
        2'd1:    pick_commits = by_count[1];
        default: pick_commits = by_count[2];
      endcase
    end
  endfunction

  // Skip a record in the main tables when its entry was quiet and its
  // resolved exit is the predicted one
  /* verilator lint_off UNUSEDSIGNAL */
  function skipped;
    input [UPD_W-1:0] rec;
    reg [OFF_W:0] reach;
    reg [OFF_W-1:0] end_off;
    reg [META_W-1:0] meta;
    begin
      reach = {1'b0, rec[`AF_UPD_OFF]} + {{(OFF_W - 2) {1'b0}}, rec[`AF_UPD_HWLEN]};
      end_off = reach[OFF_W] ? {OFF_W{1'b1}} : reach[OFF_W-1:0] - 1'b1;
      meta = rec[`AF_UPD_META];
      skipped = meta[`AF_META_QUIET] && rec[`AF_UPD_TAKEN] == rec[`AF_UPD_PRED_TAKEN] &&
          (!rec[`AF_UPD_TAKEN] || (rec[`AF_UPD_KIND] == rec[`AF_UPD_PRED_KIND] &&
           rec[`AF_UPD_TARGET] == rec[`AF_UPD_PRED_TARGET] && end_off == rec[`AF_UPD_END_OFF]));
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge the quiet bit into the metadata read at commit
  function [META_W-1:0] with_quiet;
    input [META_W-1:0] meta;
    input quiet;
    begin
      with_quiet = meta;
      with_quiet[`AF_META_QUIET] = quiet;
    end
  endfunction

  localparam [PTR_W:0] ALLOC_LIVE_LIMIT = DEPTH - 2;
  localparam [PTR_W:0] RESTART_LIVE_LIMIT = DEPTH;

  wire [BUDGET_W-1:0] count_wide = {2'b00, updq_count};

  // Bound rs_rel from below and from above for the restart flags. A
  // redirect keeps one entry more than a flush at the same index, so its
  // bounds are one lower. Both bounds come from registered state, the
  // commit count and the restart kind ahead of the late index, so that only
  // one compare of each sits behind it.
  localparam [BUDGET_W-1:0] ALLOC_BOUND = {{(BUDGET_W - PTR_W) {1'b0}}, ALLOC_MAX_LIVE};
  localparam [BUDGET_W-1:0] RESTART_BOUND = {{(BUDGET_W - PTR_W) {1'b0}}, RESTART_MAX_LIVE};

  function [BUDGET_W-1:0] lesser;
    input [BUDGET_W-1:0] a;
    input [BUDGET_W-1:0] b;
    begin
      lesser = ($signed(a) < $signed(b)) ? a : b;
    end
  endfunction

  function rel_within;
    input [IDX_W-1:0] rel;
    input [BUDGET_W-1:0] low;
    input [BUDGET_W-1:0] high;
    reg [BUDGET_W-1:0] rel_wide;
    begin
      rel_wide   = {{(BUDGET_W - IDX_W) {1'b0}}, rel};
      rel_within = $signed(rel_wide) >= $signed(low) && $signed(rel_wide) <= $signed(high);
    end
  endfunction

  wire [BUDGET_W-1:0] commits_wide = {{(BUDGET_W - 2) {1'b0}}, cmt_count};
  wire [BUDGET_W-1:0] redir_low = (cmt_count == 2'd2) ? {{(BUDGET_W - 1) {1'b0}}, 1'b1} :
      {BUDGET_W{1'b0}};
  wire [BUDGET_W-1:0] rs_low = rs_flush ? commits_wide : redir_low;
  wire [BUDGET_W-1:0] alloc_cap = ALLOC_BOUND + commits_wide;
  wire [BUDGET_W-1:0] restart_cap = RESTART_BOUND + commits_wide;

  wire [PTR_W-1:0] ovr_span = ovr_tail - head_reg;
  wire [UPDQ_CNT_W+1:0] queued_base = {2'b00, updq_count} +
      {{(UPDQ_CNT_W + 2 - PTR_W) {1'b0}}, tail_off};

  // Bound the live counts of P1's write for every value of (writes -
  // commits), offset by 2
  reg [4:0] alloc_live_by_step;
  reg [4:0] restart_live_by_step;
  integer step;

  always @* begin
    for (step = 0; step < 5; step = step + 1) begin
      alloc_live_by_step[step]   = ({1'b0, tail_off} + step[PTR_W:0] <= ALLOC_LIVE_LIMIT);
      restart_live_by_step[step] = ({1'b0, tail_off} + step[PTR_W:0] <= RESTART_LIVE_LIMIT);
    end
  end

  // Work out both flags for each update take count and P1 write count. The
  // take comes from registered training state and the L0's change of record
  // 0, and P1's write count comes latest, from the L0 lookup. The room
  // tests of each take count are kept as nets, because synthesis otherwise
  // folds the three take counts into one sum with the late take as an
  // operand. The picks after them stay free to order.
  wire [8:0] alloc_by_take;
  wire [8:0] restart_by_take;

  genvar take_count;
  generate
    for (take_count = 0; take_count < 3; take_count = take_count + 1) begin : g_take
      localparam [1:0] TAKE = take_count;
      localparam [UPDQ_CNT_W+1:0] PAIR_ROOM = 2;
      localparam [BUDGET_W-1:0] PAIR_BUDGET = 2;
      localparam [UPDQ_CNT_W+1:0] ROOM_LIMIT = `AF_UPDQ_DEPTH - 2 + take_count;

      // Count the records that stay queued
      wire [UPDQ_CNT_W:0] updq_kept = {1'b0, updq_count} - {{(UPDQ_CNT_W - 1) {1'b0}}, TAKE};

      // Count an override, which keeps entries up to its own and P1's pair
      // written after it, and a flush beyond the tail
      wire [UPDQ_CNT_W:0] flush_tail_reserved = updq_kept +
          {{(UPDQ_CNT_W + 1 - PTR_W) {1'b0}}, tail_off};

      wire [2:0] ovr_alloc_by_count;
      wire [2:0] ovr_restart_by_count;
      wire [2:0] flush_tail_alloc_live;
      wire [2:0] flush_tail_restart_live;
      genvar commits;
      genvar ovr_writes;

      for (commits = 0; commits < 3; commits = commits + 1) begin : g_flush_tail
        wire [PTR_W-1:0] flush_tail_live = tail_off - commits;
        assign flush_tail_alloc_live[commits]   = flush_tail_live <= ALLOC_MAX_LIVE;
        assign flush_tail_restart_live[commits] = flush_tail_live <= RESTART_MAX_LIVE;
      end

      for (ovr_writes = 0; ovr_writes < 3; ovr_writes = ovr_writes + 1) begin : g_ovr_writes
        wire [PTR_W-1:0] ovr_span_written = ovr_span + ovr_writes;
        wire [UPDQ_CNT_W:0] ovr_reserved = updq_kept +
            {{(UPDQ_CNT_W + 1 - PTR_W) {1'b0}}, ovr_span_written};
        wire [2:0] ovr_alloc_live;
        wire [2:0] ovr_restart_live;
        for (commits = 0; commits < 3; commits = commits + 1) begin : g_commits
          wire [PTR_W-1:0] ovr_live = ovr_span_written - commits;
          assign ovr_alloc_live[commits]   = ovr_live <= ALLOC_MAX_LIVE;
          assign ovr_restart_live[commits] = ovr_live <= RESTART_MAX_LIVE;
        end
        (* keep *) wire ovr_alloc_room = (ovr_reserved <= UPDQ_ALLOC_RESERVED);
        (* keep *) wire ovr_room = (ovr_reserved <= UPDQ_MAX_RESERVED);
        assign ovr_alloc_by_count[ovr_writes] = ovr_alloc_room &&
            pick_commits(ovr_alloc_live, cmt_count);
        assign ovr_restart_by_count[ovr_writes] = ovr_room && pick_commits(ovr_restart_live, cmt_count);
      end

      (* keep *) wire flush_tail_room = (flush_tail_reserved <= UPDQ_MAX_RESERVED);
      (* keep *) wire flush_tail_alloc_room = (flush_tail_reserved <= UPDQ_ALLOC_RESERVED);
      wire flush_tail_alloc_ok = flush_tail_alloc_room && pick_commits(flush_tail_alloc_live, cmt_count);
      wire flush_tail_restart_ok = flush_tail_room && pick_commits(
          flush_tail_restart_live, cmt_count
      );

      // Count P1's write, for each write count. The step index is a constant
      // for each pair of write and commit counts, and the commit count picks
      // last.
      wire [2:0] p1_alloc_by_count;
      wire [2:0] p1_restart_by_count;
      genvar writes;

      for (writes = 0; writes < 3; writes = writes + 1) begin : g_p1_writes
        localparam [UPDQ_CNT_W+1:0] WRITES = writes;
        wire [2:0] p1_alloc_live = {
          alloc_live_by_step[writes], alloc_live_by_step[writes+1], alloc_live_by_step[writes+2]
        };
        wire [2:0] p1_restart_live = {
          restart_live_by_step[writes], restart_live_by_step[writes+1], restart_live_by_step[writes+2]
        };
        (* keep *) wire p1_room = (queued_base + WRITES <= ROOM_LIMIT);
        (* keep *) wire p1_alloc_room = (queued_base + WRITES + PAIR_ROOM <= ROOM_LIMIT);
        assign p1_alloc_by_count[writes]   = p1_alloc_room && pick_commits(p1_alloc_live, cmt_count);
        assign p1_restart_by_count[writes] = p1_room && pick_commits(p1_restart_live, cmt_count);
      end


      // Bound rs_rel by the update queue's room for this take count
      wire [BUDGET_W-1:0] room_budget = UPDQ_BUDGET + {{(BUDGET_W - 2) {1'b0}}, TAKE} - count_wide;
      wire [BUDGET_W-1:0] flush_alloc_high = lesser(room_budget - PAIR_BUDGET, alloc_cap);
      wire [BUDGET_W-1:0] flush_restart_high = lesser(room_budget, restart_cap);
      wire [BUDGET_W-1:0] alloc_high = rs_flush ? flush_alloc_high : flush_alloc_high - 1'b1;
      wire [BUDGET_W-1:0] restart_high = rs_flush ? flush_restart_high : flush_restart_high - 1'b1;
      (* keep *) wire rel_alloc_ok = rel_within(rs_rel, rs_low, alloc_high);
      (* keep *) wire rel_restart_ok = rel_within(rs_rel, rs_low, restart_high);

      // Pick the case for every P1 write count. A restart writes nothing, so
      // its flags stand in every column.
      wire restart_alloc_ok = rs_flush && rs_beyond ? flush_tail_alloc_ok : rel_alloc_ok;
      wire restart_restart_ok = rs_flush && rs_beyond ? flush_tail_restart_ok : rel_restart_ok;
      genvar count;
      for (count = 0; count < 3; count = count + 1) begin : g_count
        assign alloc_by_take[take_count*3+count] = restart ? restart_alloc_ok :
            bpu_ovr_valid ? ovr_alloc_by_count[count] : p1_alloc_by_count[count];
        assign restart_by_take[take_count*3+count] = restart ? restart_restart_ok :
            bpu_ovr_valid ? ovr_restart_by_count[count] : p1_restart_by_count[count];
      end
    end
  endgenerate

  // Pick the take count, then P1's write count last, because the write count
  // comes latest from P1's lookup
  reg [2:0] alloc_by_count;
  reg [2:0] restart_by_count;

  always @* begin
    case (bpu_upd_take)
      2'd0: begin
        alloc_by_count   = alloc_by_take[2:0];
        restart_by_count = restart_by_take[2:0];
      end
      2'd1: begin
        alloc_by_count   = alloc_by_take[5:3];
        restart_by_count = restart_by_take[5:3];
      end
      default: begin
        alloc_by_count   = alloc_by_take[8:6];
        restart_by_count = restart_by_take[8:6];
      end
    endcase
    alloc_ok_next = bpu_wr_valid[1] ? alloc_by_count[2] : bpu_wr_valid[0] ? alloc_by_count[1] :
        alloc_by_count[0];
    restart_ok_next = bpu_wr_valid[1] ? restart_by_count[2] :
        bpu_wr_valid[0] ? restart_by_count[1] : restart_by_count[0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg       <= {PTR_W{1'b0}};
      verified_reg   <= {PTR_W{1'b0}};
      fetch_reg      <= {PTR_W{1'b0}};
      prefetch_reg   <= {PTR_W{1'b0}};
      tail_reg       <= {PTR_W{1'b0}};
      alloc_ok_reg   <= 1'b1;
      restart_ok_reg <= 1'b1;
    end else begin
      head_reg       <= head_next;
      verified_reg   <= verified_next;
      fetch_reg      <= fetch_next;
      prefetch_reg   <= prefetch_next;
      tail_reg       <= tail_next;
      alloc_ok_reg   <= alloc_ok_next;
      restart_ok_reg <= restart_ok_next;
    end
  end

  // Pick the write slots
  wire [ IDX_W-1:0] rs_slot = rs_ftq_idx;
  wire [ IDX_W-1:0] ovr_slot = bpu_ovr_idx[IDX_W-1:0];

  // Decode the pair's slot enables per slot, for the tail and for the slot
  // after an override, and pick between them last. A slot is free when it
  // lies less than DEPTH above the head, and the second slot also needs the
  // first one free. Decoding the override index directly keeps its add and
  // the distance to the head off the enables of every entry field.
  wire              ovr_wrap = bpu_ovr_idx[PTR_W-1];
  wire              tail_wrap = tail_reg[PTR_W-1];
  wire              head_wrap = head_reg[PTR_W-1];
  wire [ IDX_W-1:0] tail_slot = tail_reg[IDX_W-1:0];
  reg  [ DEPTH-1:0] wr_en0;
  reg  [ DEPTH-1:0] wr_en1;

  function slot_free;
    input wrap;
    input [IDX_W-1:0] slot;
    input head_wrap_in;
    input [IDX_W-1:0] head_slot_in;
    begin
      slot_free = (wrap == head_wrap_in) ? slot >= head_slot_in : slot < head_slot_in;
    end
  endfunction

  integer v;
  reg [IDX_W-1:0] slot_at;
  reg [IDX_W-1:0] slot_below;
  reg [IDX_W-1:0] slot_below2;
  reg ovr_en0;
  reg ovr_en1;
  reg tail_en0;
  reg tail_en1;
  always @* begin
    for (v = 0; v < DEPTH; v = v + 1) begin
      slot_at = v[IDX_W-1:0];
      slot_below = slot_at - 1'b1;
      slot_below2 = slot_at - {{(IDX_W - 2) {1'b0}}, 2'd2};
      tail_en0 = tail_slot == slot_at &&
          slot_free(tail_wrap, slot_at, head_wrap, head_slot);
      tail_en1 = tail_slot == slot_below &&
          slot_free(tail_wrap, slot_below, head_wrap, head_slot) &&
          slot_free(tail_wrap ^ (v == 0), slot_at, head_wrap, head_slot);
      ovr_en0 = ovr_slot == slot_below &&
          slot_free(ovr_wrap ^ (v == 0), slot_at, head_wrap, head_slot);
      ovr_en1 = ovr_slot == slot_below2 &&
          slot_free(ovr_wrap ^ (v == 1), slot_below, head_wrap, head_slot) &&
          slot_free(ovr_wrap ^ (v <= 1), slot_at, head_wrap, head_slot);
      wr_en0[v] = bpu_ovr_valid ? ovr_en0 : tail_en0;
      wr_en1[v] = bpu_ovr_valid ? ovr_en1 : tail_en1;
    end
  end

  // Hold the redirect's truncation for one cycle. The restart bus arrives too
  // late to decode its index onto every entry in cycle 0, so entry k is written
  // in cycle 1 and its readers are bypassed from these registers meanwhile.
  reg               redir_valid_reg;
  reg  [ IDX_W-1:0] redir_slot_reg;
  reg  [ OFF_W-1:0] redir_end_off_reg;
  reg               redir_taken_reg;
  reg  [KIND_W-1:0] redir_kind_reg;
  reg  [  PC_W-1:0] redir_target_reg;

  always @(posedge clk) begin
    if (!rst_n) redir_valid_reg <= 1'b0;
    else redir_valid_reg <= truncate;
  end

  always @(posedge clk) begin
    redir_slot_reg    <= rs_slot;
    redir_end_off_reg <= rs_pc_off;
    redir_taken_reg   <= rs_taken;
    redir_kind_reg    <= rs_kind;
    redir_target_reg  <= rs_target;
  end

  // Write entries, from one source per cycle. No write or override can reach
  // the held entry in cycle 1, because it is live and the verified pointer
  // sits above it. An override in the cycle of a restart is written too,
  // because its entry lies at or above the verified pointer and so beyond the
  // restart's new tail.
  integer s;
  always @(posedge clk) begin
    for (s = 0; s < DEPTH; s = s + 1) begin
      if (redir_valid_reg && redir_slot_reg == s[IDX_W-1:0]) begin
        end_off_reg[s] <= redir_end_off_reg;
        taken_reg[s]   <= redir_taken_reg;
        kind_reg[s]    <= redir_kind_reg;
        target_reg[s]  <= redir_target_reg;
      end else if (wr_en0[s]) begin
        start_pc_reg[s] <= bpu_wr_start_pc[PC_W-1:0];
        end_off_reg[s]  <= bpu_wr_end_off[OFF_W-1:0];
        taken_reg[s]    <= bpu_wr_taken[0];
        kind_reg[s]     <= bpu_wr_kind[KIND_W-1:0];
        target_reg[s]   <= bpu_wr_target[PC_W-1:0];
        meta_reg[s]     <= bpu_wr_meta[META_W-1:0];
        hist_reg[s]     <= bpu_wr_hist[HIST_W-1:0];
        ras_reg[s]      <= bpu_wr_ras[RAS_W-1:0];
      end else if (wr_en1[s]) begin
        start_pc_reg[s] <= bpu_wr_start_pc[2*PC_W-1:PC_W];
        end_off_reg[s]  <= bpu_wr_end_off[2*OFF_W-1:OFF_W];
        taken_reg[s]    <= bpu_wr_taken[1];
        kind_reg[s]     <= bpu_wr_kind[2*KIND_W-1:KIND_W];
        target_reg[s]   <= bpu_wr_target[2*PC_W-1:PC_W];
        meta_reg[s]     <= bpu_wr_meta[2*META_W-1:META_W];
        hist_reg[s]     <= bpu_wr_hist[2*HIST_W-1:HIST_W];
        ras_reg[s]      <= bpu_wr_ras[2*RAS_W-1:RAS_W];
      end else if (bpu_ovr_valid && ovr_slot == s[IDX_W-1:0]) begin
        end_off_reg[s] <= bpu_ovr_end_off;
        taken_reg[s]   <= bpu_ovr_taken;
        kind_reg[s]    <= bpu_ovr_kind;
        target_reg[s]  <= bpu_ovr_target;
        meta_reg[s]    <= bpu_ovr_meta;
      end
    end
  end

  // Set the quiet bit of every entry that P2 passes, also ahead of an
  // overridden entry, and clear it for a redirected entry, whose predicted
  // fields now hold the resolved ones. It sits apart from the metadata
  // because the verified entries are written in the same cycle as P1's pair.
  wire [IDX_W-1:0] verify_slot0 = verified_reg[IDX_W-1:0];
  wire [IDX_W-1:0] verify_slot1 = verified_reg[IDX_W-1:0] + 1'b1;

  wire verify_write = !rs_valid;

  always @(posedge clk) begin
    for (s = 0; s < DEPTH; s = s + 1) begin
      if (redir_valid_reg && redir_slot_reg == s[IDX_W-1:0]) begin
        quiet_reg[s] <= 1'b0;
      end else if (wr_en0[s]) begin
        quiet_reg[s] <= bpu_wr_meta[`AF_META_QUIET];
      end else if (wr_en1[s]) begin
        quiet_reg[s] <= bpu_wr_meta[META_W+`AF_META_QUIET];
      end else if (bpu_ovr_valid && ovr_slot == s[IDX_W-1:0]) begin
        quiet_reg[s] <= bpu_ovr_meta[`AF_META_QUIET];
      end else if (verify_write && bpu_verify != 2'd0 && verify_slot0 == s[IDX_W-1:0]) begin
        quiet_reg[s] <= bpu_verify_quiet[0];
      end else if (verify_write && bpu_verify == 2'd2 && verify_slot1 == s[IDX_W-1:0]) begin
        quiet_reg[s] <= bpu_verify_quiet[1];
      end
    end
  end

  // Build update records from the head pair
  wire [IDX_W-1:0] cmt_slot0 = head_reg[IDX_W-1:0];
  wire [IDX_W-1:0] cmt_slot1 = head_reg[IDX_W-1:0] + 1'b1;

  wire cmt_held0 = redir_valid_reg && redir_slot_reg == cmt_slot0;
  wire cmt_held1 = redir_valid_reg && redir_slot_reg == cmt_slot1;

  wire [UPD_W-1:0] upd_rec0;
  wire [UPD_W-1:0] upd_rec1;

  assign upd_rec0[`AF_UPD_START_PC]    = start_pc_reg[cmt_slot0];
  assign upd_rec0[`AF_UPD_END_OFF]     = cmt_held0 ? redir_end_off_reg : end_off_reg[cmt_slot0];
  assign upd_rec0[`AF_UPD_PRED_TAKEN]  = cmt_held0 ? redir_taken_reg : taken_reg[cmt_slot0];
  assign upd_rec0[`AF_UPD_PRED_KIND]   = cmt_held0 ? redir_kind_reg : kind_reg[cmt_slot0];
  assign upd_rec0[`AF_UPD_PRED_TARGET] = cmt_held0 ? redir_target_reg : target_reg[cmt_slot0];
  assign upd_rec0[`AF_UPD_META]        = with_quiet(meta_reg[cmt_slot0], quiet_reg[cmt_slot0] && !cmt_held0);
  assign upd_rec0[`AF_UPD_HIST]        = hist_reg[cmt_slot0];
  assign upd_rec0[`AF_UPD_RAS]         = ras_reg[cmt_slot0];
  assign upd_rec0[`AF_UPD_TAKEN]       = cmt_taken[0];
  assign upd_rec0[`AF_UPD_OFF]         = cmt_pc_off[OFF_W-1:0];
  assign upd_rec0[`AF_UPD_HWLEN]       = cmt_hw_len[2:0];
  assign upd_rec0[`AF_UPD_KIND]        = cmt_kind[KIND_W-1:0];
  assign upd_rec0[`AF_UPD_TARGET]      = cmt_target[PC_W-1:0];

  assign upd_rec1[`AF_UPD_START_PC]    = start_pc_reg[cmt_slot1];
  assign upd_rec1[`AF_UPD_END_OFF]     = cmt_held1 ? redir_end_off_reg : end_off_reg[cmt_slot1];
  assign upd_rec1[`AF_UPD_PRED_TAKEN]  = cmt_held1 ? redir_taken_reg : taken_reg[cmt_slot1];
  assign upd_rec1[`AF_UPD_PRED_KIND]   = cmt_held1 ? redir_kind_reg : kind_reg[cmt_slot1];
  assign upd_rec1[`AF_UPD_PRED_TARGET] = cmt_held1 ? redir_target_reg : target_reg[cmt_slot1];
  assign upd_rec1[`AF_UPD_META]        = with_quiet(meta_reg[cmt_slot1], quiet_reg[cmt_slot1] && !cmt_held1);
  assign upd_rec1[`AF_UPD_HIST]        = hist_reg[cmt_slot1];
  assign upd_rec1[`AF_UPD_RAS]         = ras_reg[cmt_slot1];
  assign upd_rec1[`AF_UPD_TAKEN]       = cmt_taken[1];
  assign upd_rec1[`AF_UPD_OFF]         = cmt_pc_off[2*OFF_W-1:OFF_W];
  assign upd_rec1[`AF_UPD_HWLEN]       = cmt_hw_len[5:3];
  assign upd_rec1[`AF_UPD_KIND]        = cmt_kind[2*KIND_W-1:KIND_W];
  assign upd_rec1[`AF_UPD_TARGET]      = cmt_target[2*PC_W-1:PC_W];

  assign updq_push                     = cmt_valid;
  assign updq_push_skip                = {skipped(upd_rec1), skipped(upd_rec0)};

  // Queue each record with its skip bit on top, so that the trainer reads the
  // skip decision from a register
  wire [2*UPD_W+1:0] updq_head;

  af_ftq_updq #(
      .UPD_W(UPD_W + 1)
  ) u_updq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(updq_push),
      .push_rec  ({updq_push_skip[1], upd_rec1, updq_push_skip[0], upd_rec0}),
      .pop_count (bpu_upd_take),
      .head_valid(ftq_upd_valid),
      .head_rec  (updq_head),
      .count     (updq_count)
  );

  assign ftq_upd_rec  = {updq_head[2*UPD_W:UPD_W+1], updq_head[UPD_W-1:0]};
  assign ftq_upd_skip = {updq_head[2*UPD_W+1], updq_head[UPD_W]};

  // Allocation state
  assign ftq_tail        = tail_reg;
  // Offer no room during the clear walk, so that fetch control starts the
  // first entry of a restart only once P1 can write it
  assign ftq_alloc_ok    = alloc_ok_reg && !bpu_walk;
  assign ftq_restart_ok  = restart_ok_reg && !bpu_walk;

  // Decode the restart slot in two groups of index bits
  localparam SLOT_LOW_W = IDX_W / 2;
  localparam SLOT_HIGH_W = IDX_W - SLOT_LOW_W;
  (* keep *) wire [(1<<SLOT_LOW_W)-1:0] rs_slot_low = 1 << rs_slot[SLOT_LOW_W-1:0];
  (* keep *) wire [(1<<SLOT_HIGH_W)-1:0] rs_slot_high = 1 << rs_slot[IDX_W-1:SLOT_LOW_W];

  // Give each group of checkpoint bits its own copy of the slot selects.
  // One copy would load every selected bit, and the restart index comes too
  // late to buffer that. The top pointer of the return stack gets the
  // smallest group, because the stack reads a link by it in the same cycle.
  (* dont_touch *) reg [DEPTH-1:0] rs_pick_top;
  (* dont_touch *) reg [DEPTH-1:0] rs_pick_ras;
  (* dont_touch *) reg [DEPTH-1:0] rs_pick_pc;
  (* dont_touch *) reg [DEPTH-1:0] rs_pick_hist_low;
  (* dont_touch *) reg [DEPTH-1:0] rs_pick_hist_high;
  integer p;

  always @* begin
    for (p = 0; p < DEPTH; p = p + 1) begin
      rs_pick_top[p] = rs_slot_high[p>>SLOT_LOW_W] && rs_slot_low[p%(1<<SLOT_LOW_W)];
      rs_pick_ras[p] = rs_slot_high[p>>SLOT_LOW_W] && rs_slot_low[p%(1<<SLOT_LOW_W)];
      rs_pick_pc[p] = rs_slot_high[p>>SLOT_LOW_W] && rs_slot_low[p%(1<<SLOT_LOW_W)];
      rs_pick_hist_low[p] = rs_slot_high[p>>SLOT_LOW_W] && rs_slot_low[p%(1<<SLOT_LOW_W)];
      rs_pick_hist_high[p] = rs_slot_high[p>>SLOT_LOW_W] && rs_slot_low[p%(1<<SLOT_LOW_W)];
    end
  end

  // Read the restart checkpoint. The top pointer is the low field of a
  // return-stack checkpoint.
  localparam HALF_HIST_W = HIST_W / 2;
  localparam TOP_W = `AF_RAS_PTR_W;
  reg [PC_W-1:0] rs_start_pc_read;
  reg [HIST_W-1:0] rs_hist_read;
  reg [RAS_W-1:0] rs_ras_read;
  integer r;

  always @* begin
    rs_start_pc_read = {PC_W{1'b0}};
    rs_hist_read = {HIST_W{1'b0}};
    rs_ras_read = {RAS_W{1'b0}};
    for (r = 0; r < DEPTH; r = r + 1) begin
      rs_start_pc_read = rs_start_pc_read | ({PC_W{rs_pick_pc[r]}} & start_pc_reg[r]);
      rs_hist_read[HALF_HIST_W-1:0] = rs_hist_read[HALF_HIST_W-1:0] |
          ({HALF_HIST_W{rs_pick_hist_low[r]}} & hist_reg[r][HALF_HIST_W-1:0]);
      rs_hist_read[HIST_W-1:HALF_HIST_W] = rs_hist_read[HIST_W-1:HALF_HIST_W] |
          ({(HIST_W - HALF_HIST_W) {rs_pick_hist_high[r]}} & hist_reg[r][HIST_W-1:HALF_HIST_W]);
      rs_ras_read[RAS_W-1:TOP_W] = rs_ras_read[RAS_W-1:TOP_W] |
          ({(RAS_W - TOP_W) {rs_pick_ras[r]}} & ras_reg[r][RAS_W-1:TOP_W]);
      rs_ras_read[TOP_W-1:0] = rs_ras_read[TOP_W-1:0] |
          ({TOP_W{rs_pick_top[r]}} & ras_reg[r][TOP_W-1:0]);
    end
  end

  assign ftq_rs_start_pc = rs_start_pc_read;
  assign ftq_rs_hist     = rs_hist_read;
  assign ftq_rs_ras      = rs_ras_read;

  // Offer the fetch pair, verified entries only
  wire [IDX_W-1:0] fetch_slot1 = fetch_reg[IDX_W-1:0] + 1'b1;
  wire [PTR_W-1:0] fetch_plus1_off = fetch_off + 1'b1;

  assign ftq_fetch_valid[0] = (fetch_off < verified_off);
  assign ftq_fetch_valid[1] = (fetch_plus1_off < verified_off);
  assign ftq_fetch_idx      = fetch_reg;
  assign ftq_fetch_start_pc = {start_pc_reg[fetch_slot1], start_pc_reg[fetch_reg[IDX_W-1:0]]};
  assign ftq_fetch_end_off  = {end_off_reg[fetch_slot1], end_off_reg[fetch_reg[IDX_W-1:0]]};

  // Offer prefetch, written entries only
  assign ftq_pf_valid       = (prefetch_off < tail_off);
  assign ftq_pf_idx         = prefetch_reg;
  assign ftq_pf_pc          = start_pc_reg[prefetch_reg[IDX_W-1:0]];

  // Serve the queue read ports
  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_align
      wire [IDX_W-1:0] align_slot = uq_align_idx[g*PTR_W+IDX_W-1:g*PTR_W];
      wire align_held = redir_valid_reg && redir_slot_reg == align_slot;
      assign ftq_align_end_off[g*OFF_W+:OFF_W] = align_held ? redir_end_off_reg : end_off_reg[align_slot];
      assign ftq_align_taken[g] = align_held ? redir_taken_reg : taken_reg[align_slot];
    end

    for (g = 0; g < GRP_ENTRIES; g = g + 1) begin : g_grp
      wire [IDX_W-1:0] grp_slot = uq_grp_idx[g*PTR_W+IDX_W-1:g*PTR_W];
      wire grp_held = redir_valid_reg && redir_slot_reg == grp_slot;
      assign ftq_grp_start_pc[g*PC_W+:PC_W] = start_pc_reg[grp_slot];
      assign ftq_grp_target[g*PC_W+:PC_W]   = grp_held ? redir_target_reg : target_reg[grp_slot];
    end
  endgenerate

endmodule
