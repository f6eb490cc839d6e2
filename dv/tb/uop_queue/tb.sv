// Micro-op queue testbench

`include "af_defines.vh"

module tb;

  localparam int LANES = `AF_DEC_LANES;
  localparam int WIDE = 2 * `AF_DEC_LANES;
  localparam int UOP_W = `AF_UOP_W;
  localparam int PTR_W = `AF_FTQ_PTR_W;
  localparam int IDX_W = `AF_FTQ_IDX_W;
  localparam int ENTRIES = `AF_GRP_ENTRIES;
  localparam int PC_W = `AF_PC_W;
  localparam int WATCHDOG = 2000;

  // DUT ports
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   rs_port = 1'b0;
  logic                   rs_valid;
  logic                   rs_internal;
  logic [      PTR_W-1:0] ftq_tail = '0;
  logic                   bpu_ovr_valid = 1'b0;
  logic [      PTR_W-1:0] bpu_ovr_idx = '0;
  logic [            3:0] bpu_ovr_end_off = '0;
  logic                   bpu_ovr_taken = 1'b0;
  logic [       PC_W-1:0] bpu_ovr_target = '0;
  logic                   dec_uq_valid = 1'b0;
  logic                   uq_dec_ready;
  logic                   uq_dec_take;
  logic [      LANES-1:0] dec_uq_uop_valid = '0;
  logic [LANES*UOP_W-1:0] dec_uq_uop = '0;
  logic [      PTR_W-1:0] dec_uq_ftq_idx = '0;
  logic [       PC_W-1:0] dec_uq_pc = '0;
  logic                   dec_uq_done = 1'b0;
  logic                   dec_uq_entry_done = 1'b0;
  logic [            2:0] dec_uq_way = '0;
  logic                   dec_uq_first = 1'b0;
  logic [            1:0] uc_uq_valid = '0;
  logic                   uq_uc_take;
  logic [  2*PTR_W-1:0]   uc_uq_ftq_idx = '0;
  logic [   2*PC_W-1:0]   uc_uq_pc = '0;
  logic [       WIDE-1:0] uc_uq_uop_valid = '0;
  logic [       WIDE-1:0] uc_uq_uop_ent = '0;
  logic [ WIDE*UOP_W-1:0] uc_uq_uop = '0;
  logic [    3*PTR_W-1:0] uq_align_idx;
  logic [        3*4-1:0] ftq_align_end_off;
  logic [            2:0] ftq_align_taken;
  logic [ENTRIES*PTR_W-1:0] uq_grp_idx;
  logic [ENTRIES*PC_W-1:0] ftq_grp_start_pc;
  logic [ENTRIES*PC_W-1:0] ftq_grp_target;
  logic                   uq_bnd_valid;
  logic [      IDX_W-1:0] uq_bnd_ftq_idx;
  logic [       PC_W-1:0] uq_bnd_target;
  logic [      LANES-1:0] m_uop_valid;
  logic                   m_uop_ready = 1'b0;
  logic [LANES*UOP_W-1:0] m_uop_data;
  logic [LANES*IDX_W-1:0] m_uop_ftq_idx;
  logic [      LANES-1:0] m_uop_last;
  logic [      LANES-1:0] m_uop_taken;
  logic [    ENTRIES-1:0] m_grp_valid;
  logic [ENTRIES*IDX_W-1:0] m_grp_ftq_idx;
  logic [ENTRIES*PC_W-1:0] m_grp_start_pc;
  logic [ENTRIES*PC_W-1:0] m_grp_target;

  always #5 clk = ~clk;

  // The internal restart joins the restart bus below the port restarts, as
  // the top level does
  assign rs_valid = rst_n && (rs_port || uq_bnd_valid);
  assign rs_internal = uq_bnd_valid && !rs_port;

  af_uop_queue dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rs_valid         (rs_valid),
      .rs_internal      (rs_internal),
      .ftq_tail         (ftq_tail),
      .bpu_ovr_valid    (bpu_ovr_valid),
      .bpu_ovr_idx      (bpu_ovr_idx),
      .bpu_ovr_end_off  (bpu_ovr_end_off),
      .bpu_ovr_taken    (bpu_ovr_taken),
      .bpu_ovr_target   (bpu_ovr_target),
      .dec_uq_valid     (dec_uq_valid),
      .uq_dec_ready     (uq_dec_ready),
      .uq_dec_take      (uq_dec_take),
      .dec_uq_uop_valid (dec_uq_uop_valid),
      .dec_uq_uop       (dec_uq_uop),
      .dec_uq_ftq_idx   (dec_uq_ftq_idx),
      .dec_uq_pc        (dec_uq_pc),
      .dec_uq_done      (dec_uq_done),
      .dec_uq_entry_done(dec_uq_entry_done),
      .dec_uq_way       (dec_uq_way),
      .dec_uq_first     (dec_uq_first),
      .uc_uq_valid      (uc_uq_valid),
      .uq_uc_take       (uq_uc_take),
      .uc_uq_ftq_idx    (uc_uq_ftq_idx),
      .uc_uq_pc         (uc_uq_pc),
      .uc_uq_uop_valid  (uc_uq_uop_valid),
      .uc_uq_uop_ent    (uc_uq_uop_ent),
      .uc_uq_uop        (uc_uq_uop),
      .uq_align_idx     (uq_align_idx),
      .ftq_align_end_off(ftq_align_end_off),
      .ftq_align_taken  (ftq_align_taken),
      .uq_grp_idx       (uq_grp_idx),
      .ftq_grp_start_pc (ftq_grp_start_pc),
      .ftq_grp_target   (ftq_grp_target),
      .uq_bnd_valid     (uq_bnd_valid),
      .uq_bnd_ftq_idx   (uq_bnd_ftq_idx),
      .uq_bnd_target    (uq_bnd_target),
      .m_uop_valid      (m_uop_valid),
      .m_uop_ready      (m_uop_ready),
      .m_uop_data       (m_uop_data),
      .m_uop_ftq_idx    (m_uop_ftq_idx),
      .m_uop_last       (m_uop_last),
      .m_uop_taken      (m_uop_taken),
      .m_grp_valid      (m_grp_valid),
      .m_grp_ftq_idx    (m_grp_ftq_idx),
      .m_grp_start_pc   (m_grp_start_pc),
      .m_grp_target     (m_grp_target)
  );

  // FTQ model, indexed by the six-bit pointer. The arrays hold the fields as
  // the specification sees them. The FTQ writes an override at the end of its
  // cycle, so its read ports show the old fields of the overridden entry in
  // that cycle.
  logic [     3:0] ftq_end_off [64];
  logic            ftq_taken   [64];
  logic [PC_W-1:0] ftq_start_pc[64];
  logic [PC_W-1:0] ftq_target  [64];
  logic [     3:0] ovr_old_end_off;
  logic            ovr_old_taken;
  logic [PC_W-1:0] ovr_old_target;

  always_comb begin
    for (int port = 0; port < 3; port++) begin
      logic [PTR_W-1:0] idx;
      idx = uq_align_idx[port*PTR_W+:PTR_W];
      ftq_align_end_off[port*4+:4] = ftq_end_off[idx];
      ftq_align_taken[port]        = ftq_taken[idx];
      if (bpu_ovr_valid && idx == bpu_ovr_idx) begin
        ftq_align_end_off[port*4+:4] = ovr_old_end_off;
        ftq_align_taken[port]        = ovr_old_taken;
      end
    end
    for (int slot = 0; slot < ENTRIES; slot++) begin
      ftq_grp_start_pc[slot*PC_W+:PC_W] = ftq_start_pc[uq_grp_idx[slot*PTR_W+:PTR_W]];
      ftq_grp_target[slot*PC_W+:PC_W]   = ftq_target[uq_grp_idx[slot*PTR_W+:PTR_W]];
      if (bpu_ovr_valid && uq_grp_idx[slot*PTR_W+:PTR_W] == bpu_ovr_idx)
        ftq_grp_target[slot*PC_W+:PC_W] = ovr_old_target;
    end
  end

  function automatic logic younger(logic [PTR_W-1:0] p, logic [PTR_W-1:0] ref_idx);
    logic [PTR_W-1:0] diff;
    diff = p - ref_idx;
    return (diff != '0) && (diff <= (1 << (PTR_W - 1)));
  endfunction

  function automatic int chance(int percent_x10);
    return ($urandom_range(999) < percent_x10);
  endfunction

  // Address after a micro-op at pc_off with hw_len, in the block of pc
  function automatic logic [PC_W-1:0] after_uop(logic [PC_W-1:0] pc, int pc_off, int hw_len);
    return {pc[PC_W-1:5], 5'b0} + PC_W'(2 * (pc_off + hw_len));
  endfunction

  // Stimulus: groups of one entry on the decode path, and offers of one or
  // two entries on the micro-op cache path
  typedef struct {
    logic [LANES-1:0]       valid;
    logic [LANES*UOP_W-1:0] uops;
    logic [PTR_W-1:0]       idx;
    logic [PC_W-1:0]        pc;
    logic                   first;
    logic                   entry_done;
  } group_t;

  typedef struct {
    logic [1:0]            valid;
    logic [2*PTR_W-1:0]    idx;
    logic [2*PC_W-1:0]     pc;
    logic [WIDE-1:0]       uop_valid;
    logic [WIDE-1:0]       uop_ent;
    logic [WIDE*UOP_W-1:0] uops;
    int                    count;
  } offer_t;

  // Expected micro-ops at the lanes
  typedef struct {
    logic [UOP_W-1:0] uop;
    logic [PTR_W-1:0] idx;
    logic             last;
    logic             taken;
    logic [PC_W-1:0]  start_pc;
    logic [PC_W-1:0]  target;
  } expect_t;

  expect_t         expect_q     [$];
  group_t          groups_q     [$];
  offer_t          offers_q     [$];

  // Knobs, in tenths of a percent
  int              ready_pct = 1000;
  int              gap_pct = 0;
  int              restart_pct = 0;
  int              override_pct = 0;
  int              exc_pct = 0;
  int              trim_pct = 0;
  int              reset_pct = 0;
  int              empty_pct = 0;
  int              stall_pct = 0;
  int              stall_left = 0;
  int              uc_pct = 0;
  int              pair_pct = 700;
  int              bad_pct = 0;
  int              uops_min = 1;
  int              uops_max = 8;
  int              fixed_uops = 0;
  bit              traffic_on = 1'b0;
  bit              directed_only = 1'b0;
  bit              auto_flush = 1'b1;

  // Driver state
  logic    [PTR_W-1:0] next_ptr = '0;
  logic    [PTR_W-1:0] restart_ptr = '0;
  int                  start_delay = 0;
  bit                  first_entry = 1'b0;
  bit                  tail_due = 1'b0;
  bit                  capture_now = 1'b0;
  int                  flush_delay = -1;
  int                  reset_left = 0;
  bit                  gen_prev_valid = 1'b0;
  logic    [PC_W-1:0]  gen_prev_after;
  bit                  gen_prev_uc_single = 1'b0;

  // Model state
  logic    [PTR_W-1:0] model_expect = '0;
  bit                  model_stopped = 1'b0;
  bit                  model_check = 1'b0;
  logic    [PC_W-1:0]  model_after;
  logic    [PTR_W-1:0] model_last_idx;
  bit                  model_open_any = 1'b0;
  bit                  bnd_due = 1'b0;
  logic    [IDX_W-1:0] bnd_idx;
  logic    [PC_W-1:0]  bnd_target;
  int                  pair_cuts = 0;
  bit                  want_valid_next = 1'b0;
  int                  errors = 0;
  int                  uops_out = 0;
  int                  groups_out = 0;
  int                  full_groups = 0;
  int                  cycles = 0;
  int                  idle_cycles = 0;
  int                  uc_taken = 0;
  int                  pairs_taken = 0;
  int                  waits = 0;
  int                  bnd_redirects = 0;
  logic    [IDX_W-1:0] seen_bnd_idx;
  logic    [PC_W-1:0]  seen_bnd_target;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, msg);
  endtask

  function automatic logic [UOP_W-1:0] make_uop(int pc_off, int hw_len, bit last, bit crack, int exc);
    logic [UOP_W-1:0] uop;
    uop = {$urandom(), $urandom(), $urandom(), $urandom()};
    uop[`AF_UOP_PCOFF] = pc_off[3:0];
    uop[`AF_UOP_HWLEN] = hw_len[2:0];
    uop[`AF_UOP_LAST] = last;
    uop[`AF_UOP_CRACK] = crack;
    uop[`AF_UOP_EXC] = exc[1:0];
    return uop;
  endfunction

  // Make an FTQ entry and hand it to one path. An entry that continues the
  // one before starts at the address after its last kept micro-op, unless a
  // boundary fault is planted.
  task automatic new_entry();
    logic [PTR_W-1:0] ptr;
    int start_off, end_off, fetch_end, off, hw, nuops, exc, total, kept, last_off, last_hw;
    logic [UOP_W-1:0] list[$];
    logic [PC_W-1:0] start_pc;
    bit uc_path, continues, was_first;
    group_t grp;
    offer_t offer;

    ptr       = next_ptr;
    next_ptr  = next_ptr + 1'b1;
    continues = gen_prev_valid && !first_entry;
    start_pc  = {$urandom(), $urandom()};
    start_off = chance(500) ? 0 : $urandom_range(15);
    start_pc[4:0] = {start_off[3:0], 1'b0};
    if (continues) begin
      start_pc = gen_prev_after;
      // The successor of a straddler may start at halfword 0 of its block
      if (start_pc[4:1] == 4'd1 && chance(500)) start_pc[4:1] = 4'd0;
      if (chance(bad_pct)) start_pc = start_pc + PC_W'(2 * $urandom_range(1, 3));
      start_off = start_pc[4:1];
    end
    end_off   = $urandom_range(15, start_off);
    if (fixed_uops != 0) begin
      start_off = $urandom_range(16 - fixed_uops);
      start_pc[4:0] = {start_off[3:0], 1'b0};
      end_off   = start_off + fixed_uops - 1;
    end
    ftq_end_off[ptr]  = end_off[3:0];
    ftq_taken[ptr]    = chance(400) || fixed_uops != 0;
    ftq_start_pc[ptr] = start_pc;
    ftq_target[ptr]   = {$urandom(), $urandom()};
    ftq_target[ptr][0] = 1'b0;

    // The first entry after a restart is fetched to the block end on the
    // decode path, and looked up with its own end on the other
    was_first = first_entry;
    uc_path   = chance(uc_pct) && fixed_uops == 0;
    fetch_end = end_off;
    if (!uc_path && (first_entry || chance(trim_pct))) fetch_end = 15;
    if (uc_path && first_entry && chance(trim_pct)) fetch_end = 15;
    first_entry = 1'b0;

    off = (continues && start_pc[4:1] == 4'd0 && gen_prev_after[4:1] == 4'd1) ? 1 : start_off;
    total = 0;
    kept = 0;
    last_off = -1;
    last_hw = 0;
    while (off <= fetch_end && total < 40) begin
      hw    = chance(100) ? $urandom_range(4, 3) : $urandom_range(2, 1);
      nuops = chance(150) ? 2 : 1;
      if (fixed_uops != 0) begin
        hw    = 1;
        nuops = 1;
      end
      for (int n = 0; n < nuops; n++) begin
        exc = (!uc_path && chance(exc_pct)) ? $urandom_range(3, 1) : 0;
        list.push_back(make_uop(off, hw, n == nuops - 1, n == 1, exc));
        total++;
        if (off <= end_off) kept++;
      end
      if (off <= end_off) begin
        last_off = off;
        last_hw  = hw;
      end
      off += hw;
    end

    // The micro-op cache holds entries of one to twelve micro-ops
    if (uc_path && (total > 12 || kept == 0)) uc_path = 1'b0;

    gen_prev_valid = (last_off >= 0) && !ftq_taken[ptr];
    if (last_off >= 0) gen_prev_after = after_uop(start_pc, last_off, last_hw);

    if (uc_path) begin
      // Pair with the entry before when both fit in sixteen lanes
      if (gen_prev_uc_single && offers_q.size() != 0 && offers_q[$].valid == 2'b01 &&
          offers_q[$].idx[PTR_W-1:0] + 1'b1 == ptr && offers_q[$].count + total <= WIDE && chance(pair_pct)) begin
        offer = offers_q.pop_back();
        offer.valid[1] = 1'b1;
        offer.idx[2*PTR_W-1:PTR_W] = ptr;
        offer.pc[2*PC_W-1:PC_W] = start_pc;
        for (int n = 0; n < total; n++) begin
          offer.uop_valid[offer.count+n] = 1'b1;
          offer.uop_ent[offer.count+n] = 1'b1;
          offer.uops[(offer.count+n)*UOP_W+:UOP_W] = list[n];
        end
        offer.count += total;
        offers_q.push_back(offer);
        gen_prev_uc_single = 1'b0;
      end else begin
        offer.valid = 2'b01;
        offer.idx = {ptr + 1'b1, ptr};
        offer.pc = {$urandom(), $urandom(), $urandom()};
        offer.pc[PC_W-1:0] = start_pc;
        offer.uop_valid = '0;
        offer.uop_ent = '0;
        offer.uops = '0;
        for (int n = 0; n < total; n++) begin
          offer.uop_valid[n] = 1'b1;
          offer.uops[n*UOP_W+:UOP_W] = list[n];
        end
        offer.count = total;
        offers_q.push_back(offer);
        // Entry 0 of a pair may need a trim only as the first entry after a
        // restart
        gen_prev_uc_single = 1'b1;
      end
      return;
    end
    gen_prev_uc_single = 1'b0;

    // Split into groups of up to eight
    while (list.size() > 0 || total >= 0) begin
      int take;
      take = $urandom_range(uops_max, uops_min);
      if (take > list.size()) take = list.size();
      grp.valid = '0;
      grp.uops  = '0;
      grp.idx   = ptr;
      grp.pc    = start_pc;
      grp.first = (total >= 0);
      for (int n = 0; n < take; n++) begin
        grp.valid[n] = 1'b1;
        grp.uops[n*UOP_W+:UOP_W] = list.pop_front();
      end
      grp.entry_done = (list.size() == 0) && !chance(empty_pct);
      groups_q.push_back(grp);
      total = -1;
      if (list.size() == 0 && !grp.entry_done) begin
        grp.valid = '0;
        grp.first = 1'b0;
        grp.entry_done = 1'b1;
        groups_q.push_back(grp);
      end
      if (list.size() == 0) break;
    end
  endtask

  // Entries between the oldest expected micro-op and the next new entry
  function automatic int live_entries();
    logic [PTR_W-1:0] span;
    span = (expect_q.size() == 0) ? next_ptr - model_expect : next_ptr - expect_q[0].idx;
    return int'(span);
  endfunction

  task automatic start_restart();
    restart_ptr    = $urandom();
    next_ptr       = restart_ptr;
    groups_q.delete();
    offers_q.delete();
    first_entry    = 1'b1;
    gen_prev_valid = 1'b0;
    gen_prev_uc_single = 1'b0;
    start_delay    = $urandom_range(6);
    tail_due       = 1'b1;
    flush_delay    = -1;
  endtask

  // Present an override of an entry, with its new end and a taken exit
  task automatic override_entry(logic [PTR_W-1:0] idx, int new_end);
    ovr_old_end_off = ftq_end_off[idx];
    ovr_old_taken   = ftq_taken[idx];
    ovr_old_target  = ftq_target[idx];
    bpu_ovr_valid   = 1'b1;
    bpu_ovr_idx     = idx;
    bpu_ovr_end_off = new_end[3:0];
    bpu_ovr_taken   = 1'b1;
    ftq_end_off[idx] = new_end[3:0];
    ftq_taken[idx]   = 1'b1;
    ftq_target[idx]  = {$urandom(), $urandom()};
    ftq_target[idx][0] = 1'b0;
    bpu_ovr_target   = ftq_target[idx];
    if ($test$plusargs("trace")) $display("%0t override %0d to end %0d", $time, idx, new_end);
  endtask

  // Directed overrides: one presented alone at the next cycle, or one in the
  // cycle in which the entry's first group or cache entry is presented
  bit               dir_ovr_now = 1'b0;
  bit               dir_ovr_at_arrival = 1'b0;
  logic [PTR_W-1:0] dir_ovr_idx;
  int               dir_ovr_end;
  int               same_cycle_takes = 0;
  int               same_cycle_offers = 0;

  // Drive one cycle of inputs after the falling edge
  task automatic drive();
    group_t grp;
    offer_t offer;
    bit     present;

    rs_port           = 1'b0;
    bpu_ovr_valid     = 1'b0;
    dec_uq_valid      = 1'b0;
    dec_uq_uop_valid  = '0;
    dec_uq_entry_done = 1'b0;
    dec_uq_done       = 1'b0;
    uc_uq_valid       = 2'b00;
    m_uop_ready       = chance(ready_pct);
    if (stall_left == 0 && traffic_on && chance(stall_pct)) stall_left = $urandom_range(60, 10);
    if (stall_left > 0) begin
      stall_left--;
      m_uop_ready = 1'b0;
    end
    ftq_tail     = $urandom();
    dec_uq_pc    = {$urandom(), $urandom()};
    dec_uq_way   = $urandom();
    dec_uq_first = $urandom();
    uc_uq_ftq_idx = {$urandom(), $urandom()};
    uc_uq_uop_valid = $urandom();

    capture_now  = 1'b0;

    // Reset in mid-traffic, then the first cycle after it
    if (reset_left > 0) begin
      reset_left--;
      rst_n = 1'b0;
      return;
    end
    if (!rst_n) begin
      rst_n        = 1'b1;
      ftq_tail     = restart_ptr;
      capture_now  = 1'b1;
      tail_due     = 1'b0;
      dec_uq_valid = 1'b1;
      return;
    end
    if (traffic_on && chance(reset_pct)) begin
      start_restart();
      reset_left = $urandom_range(4);
      rst_n = 1'b0;
      return;
    end

    // The queue takes the tail in the cycle after a restart
    if (tail_due) begin
      ftq_tail    = restart_ptr;
      capture_now = 1'b1;
      tail_due    = 1'b0;
    end

    // Redirect or flush from the port, or the internal redirect of the queue
    if (uq_bnd_valid || flush_delay == 0 || (traffic_on && chance(restart_pct))) begin
      rs_port = !uq_bnd_valid || chance(300);
      start_restart();
      // The internal restart goes on with the failing entry, behind the
      // entries still queued
      if (!rs_port) begin
        restart_ptr = model_expect;
        next_ptr    = restart_ptr;
      end
      present = chance(500);
      if (present) begin
        dec_uq_valid = 1'b1;
        dec_uq_uop_valid = 8'h0f;
        dec_uq_ftq_idx = $urandom();
        uc_uq_valid = 2'b01;
      end
      return;
    end
    if (flush_delay > 0) flush_delay--;
    if (!traffic_on) return;

    if (start_delay > 0) begin
      start_delay--;
      return;
    end

    if (dir_ovr_now) begin
      override_entry(dir_ovr_idx, dir_ovr_end);
      dir_ovr_now = 1'b0;
      return;
    end

    // Keep both paths fed, entries in FTQ order
    while (!directed_only && live_entries() < 24 && (groups_q.size() < 3 || offers_q.size() < 2)) begin
      new_entry();
    end

    // Present the micro-op cache path
    if (offers_q.size() != 0 && !chance(gap_pct)) begin
      offer = offers_q[0];
      if (dir_ovr_at_arrival && offer.idx[PTR_W-1:0] == dir_ovr_idx) begin
        override_entry(dir_ovr_idx, dir_ovr_end);
        dir_ovr_at_arrival = 1'b0;
      end
      uc_uq_valid     = offer.valid;
      uc_uq_ftq_idx   = offer.idx;
      uc_uq_pc        = offer.pc;
      uc_uq_uop_valid = offer.uop_valid;
      uc_uq_uop_ent   = offer.uop_ent;
      uc_uq_uop       = offer.uops;
    end

    if (groups_q.size() == 0 || chance(gap_pct)) return;
    grp = groups_q[0];

    if (dir_ovr_at_arrival && grp.first && grp.idx == dir_ovr_idx) begin
      override_entry(dir_ovr_idx, dir_ovr_end);
      dir_ovr_at_arrival = 1'b0;
    end
    if (bpu_ovr_valid) begin
      dec_uq_valid      = 1'b1;
      dec_uq_uop_valid  = grp.valid;
      dec_uq_uop        = grp.uops;
      dec_uq_ftq_idx    = grp.idx;
      dec_uq_pc         = grp.pc;
      dec_uq_entry_done = grp.entry_done;
      dec_uq_done       = grp.entry_done;
      return;
    end

    // Override an entry before its first group arrives. Either the entry
    // itself is cut short while a stale group of a younger entry arrives, or
    // the entry before it is overridden while its first group arrives. Both
    // discard every younger entry, which is made again afterwards.
    if (grp.first && grp.idx == model_expect && chance(override_pct)) begin
      int pick;
      bpu_ovr_valid = 1'b1;
      uc_uq_valid = 2'b00;
      pick = $urandom_range(2);
      if (pick == 2) begin
        // The entry's own first group arrives in the override's cycle
        override_entry(grp.idx, $urandom_range(ftq_end_off[grp.idx], ftq_start_pc[grp.idx][4:1]));
        while (groups_q.size() != 0 && groups_q[$].idx != grp.idx) void'(groups_q.pop_back());
        offers_q.delete();
        next_ptr = grp.idx + 1'b1;
        gen_prev_valid = 1'b0;
        gen_prev_uc_single = 1'b0;
        dec_uq_valid      = 1'b1;
        dec_uq_uop_valid  = grp.valid;
        dec_uq_uop        = grp.uops;
        dec_uq_ftq_idx    = grp.idx;
        dec_uq_pc         = grp.pc;
        dec_uq_entry_done = grp.entry_done;
        dec_uq_done       = grp.entry_done;
      end else if (pick == 1) begin
        bpu_ovr_idx       = grp.idx - 1'b1;
        bpu_ovr_end_off   = ftq_end_off[bpu_ovr_idx];
        bpu_ovr_taken     = ftq_taken[bpu_ovr_idx];
        bpu_ovr_target    = ftq_target[bpu_ovr_idx];
        ovr_old_end_off   = bpu_ovr_end_off;
        ovr_old_taken     = bpu_ovr_taken;
        ovr_old_target    = bpu_ovr_target;
        dec_uq_valid      = 1'b1;
        dec_uq_uop_valid  = grp.valid;
        dec_uq_uop        = grp.uops;
        dec_uq_ftq_idx    = grp.idx;
        dec_uq_pc         = grp.pc;
        dec_uq_entry_done = grp.entry_done;
        groups_q.delete();
        offers_q.delete();
        next_ptr = grp.idx;
        gen_prev_valid = 1'b0;
        gen_prev_uc_single = 1'b0;
      end else begin
        override_entry(grp.idx, $urandom_range(ftq_end_off[grp.idx], ftq_start_pc[grp.idx][4:1]));
        // Keep the groups of the entry itself, drop every younger one
        while (groups_q.size() != 0 && groups_q[$].idx != grp.idx) void'(groups_q.pop_back());
        offers_q.delete();
        next_ptr = grp.idx + 1'b1;
        gen_prev_valid = 1'b0;
        gen_prev_uc_single = 1'b0;
        dec_uq_valid      = 1'b1;
        dec_uq_uop_valid  = 8'h07;
        dec_uq_uop        = {LANES{make_uop(0, 1, 1'b1, 1'b0, 0)}};
        dec_uq_ftq_idx    = grp.idx + 1'b1 + 6'($urandom_range(2));
        dec_uq_entry_done = 1'b1;
      end
      return;
    end

    dec_uq_valid      = 1'b1;
    dec_uq_uop_valid  = grp.valid;
    dec_uq_uop        = grp.uops;
    dec_uq_ftq_idx    = grp.idx;
    dec_uq_pc         = grp.pc;
    dec_uq_entry_done = grp.entry_done;
    dec_uq_done       = grp.entry_done;
  endtask

  // Pop what the queue consumed, at the edge
  task automatic consume();
    if (!rst_n || rs_valid) return;
    if (dec_uq_valid && uq_dec_ready && !(bpu_ovr_valid && younger(dec_uq_ftq_idx, bpu_ovr_idx)) &&
        groups_q.size() != 0 && groups_q[0].idx == dec_uq_ftq_idx)
      void'(groups_q.pop_front());
    if (uc_uq_valid[0] && uq_uc_take && offers_q.size() != 0) void'(offers_q.pop_front());
  endtask

  // Kept micro-ops of one entry from the lanes of a path, and the last one
  function automatic int keep_lanes(logic [PTR_W-1:0] idx, logic [WIDE-1:0] valid,
                                    logic [WIDE*UOP_W-1:0] uops, logic [WIDE-1:0] pick,
                                    output int last_off, output int last_hw);
    int count;
    count = 0;
    last_off = -1;
    for (int lane = 0; lane < WIDE; lane++) begin
      logic [UOP_W-1:0] uop;
      uop = uops[lane*UOP_W+:UOP_W];
      if (!valid[lane] || !pick[lane]) continue;
      if (uop[`AF_UOP_PCOFF] > ftq_end_off[idx]) continue;
      count++;
      last_off = uop[`AF_UOP_PCOFF];
      last_hw  = uop[`AF_UOP_HWLEN];
    end
    return count;
  endfunction

  // Append the kept micro-ops of one entry to the expected lanes
  task automatic push_expected(logic [PTR_W-1:0] idx, logic [WIDE-1:0] valid,
                               logic [WIDE*UOP_W-1:0] uops, logic [WIDE-1:0] pick,
                               output bit kept_any);
    expect_t e;
    kept_any = 1'b0;
    for (int lane = 0; lane < WIDE; lane++) begin
      logic [UOP_W-1:0] uop;
      logic [4:0] reach;
      uop = uops[lane*UOP_W+:UOP_W];
      if (!valid[lane] || !pick[lane] || model_stopped) continue;
      if (uop[`AF_UOP_PCOFF] > ftq_end_off[idx]) continue;
      reach = uop[`AF_UOP_PCOFF] + uop[`AF_UOP_HWLEN];
      e.uop = uop;
      e.idx = idx;
      e.last = uop[`AF_UOP_LAST] && reach > {1'b0, ftq_end_off[idx]};
      e.taken = e.last && ftq_taken[idx];
      e.start_pc = ftq_start_pc[idx];
      e.target = ftq_target[idx];
      expect_q.push_back(e);
      kept_any = 1'b1;
      if (uop[`AF_UOP_EXC] != 0) begin
        model_stopped = 1'b1;
        if (auto_flush) flush_delay = $urandom_range(20);
      end
    end
  endtask

  // The entry boundary check, from the design specification
  function automatic bit passes(logic [PC_W-1:0] start_pc, logic [PC_W-1:0] after);
    return start_pc == after || (after[4:1] == 4'd1 && start_pc[4:1] == 4'd0 &&
                                 start_pc[PC_W-1:5] == after[PC_W-1:5]);
  endfunction

  // An entry that continues the one before delivers no micro-op when its end
  // offset is below its first halfword, halfword 1 after a straddler
  function automatic bit empty_entry(logic [PC_W-1:0] start_pc, logic [PC_W-1:0] after, logic [3:0] end_off);
    int first_off;
    first_off = (after[4:1] == 4'd1 && start_pc[4:1] == 4'd0 && start_pc[PC_W-1:5] == after[PC_W-1:5]) ? 1 :
        int'(start_pc[4:1]);
    return int'(end_off) < first_off;
  endfunction

  // Model the queue from its specification and check the lanes
  task automatic monitor();
    expect_t e;
    int      lanes;
    bit      found;
    bit      dec_able;
    bit      uc_able;
    bit      dec_pass;
    bit      uc_pass;
    bit      pair_pass;
    bit      kept_any;
    bit      bnd_now;
    int      last_off;
    int      last_hw;
    int      count0;
    logic [PC_W-1:0] pair_after;
    int      pair_off;
    int      pair_hw;

    cycles++;
    if (!rst_n) begin
      if (m_uop_valid != '0) fail("lanes valid in reset");
      if (uq_dec_ready || uq_dec_take || uq_uc_take) fail("ready or take in reset");
      expect_q.delete();
      model_stopped   = 1'b0;
      model_check     = 1'b0;
      model_open_any  = 1'b0;
      want_valid_next = 1'b0;
      bnd_due         = 1'b0;
      return;
    end

    // Internal restart raised in the cycle after a failed check
    if (uq_bnd_valid !== bnd_due) fail($sformatf("internal restart %0d, expected %0d", uq_bnd_valid, bnd_due));
    if (uq_bnd_valid && bnd_due && (uq_bnd_ftq_idx !== bnd_idx || uq_bnd_target !== bnd_target))
      fail($sformatf("internal restart of %0d to %h, expected %0d to %h", uq_bnd_ftq_idx,
                     uq_bnd_target, bnd_idx, bnd_target));
    if (uq_bnd_valid) begin
      bnd_redirects++;
      seen_bnd_idx    = uq_bnd_ftq_idx;
      seen_bnd_target = uq_bnd_target;
    end
    bnd_due = 1'b0;

    // Group at the lanes
    if (want_valid_next && !m_uop_valid[0]) fail("group not at the lanes one cycle after arrival");
    want_valid_next = 1'b0;
    if (m_uop_valid[0] && m_uop_ready) begin
      lanes = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (!m_uop_valid[lane]) continue;
        lanes++;
        if (expect_q.size() == 0) begin
          fail($sformatf("lane %0d valid with nothing expected", lane));
          continue;
        end
        e = expect_q.pop_front();
        if (m_uop_data[lane*UOP_W+:UOP_W] !== e.uop)
          fail($sformatf("lane %0d data %h, expected %h", lane, m_uop_data[lane*UOP_W+:UOP_W], e.uop));
        if (m_uop_ftq_idx[lane*IDX_W+:IDX_W] !== e.idx[IDX_W-1:0])
          fail($sformatf("lane %0d index %0d, expected %0d", lane, m_uop_ftq_idx[lane*IDX_W+:IDX_W],
                         e.idx[IDX_W-1:0]));
        if (m_uop_last[lane] !== e.last || m_uop_taken[lane] !== e.taken)
          fail($sformatf("lane %0d last/taken %b%b, expected %b%b", lane, m_uop_last[lane],
                         m_uop_taken[lane], e.last, e.taken));
        found = 1'b0;
        for (int slot = 0; slot < ENTRIES; slot++) begin
          if (m_grp_valid[slot] && m_grp_ftq_idx[slot*IDX_W+:IDX_W] == e.idx[IDX_W-1:0]) begin
            found = 1'b1;
            if (m_grp_start_pc[slot*PC_W+:PC_W] !== e.start_pc || m_grp_target[slot*PC_W+:PC_W] !== e.target)
              fail($sformatf("slot %0d of entry %0d: start %h target %h, expected %h %h", slot, e.idx,
                             m_grp_start_pc[slot*PC_W+:PC_W], m_grp_target[slot*PC_W+:PC_W],
                             e.start_pc, e.target));
          end
        end
        if (!found) fail($sformatf("lane %0d has no slot", lane));
      end
      uops_out += lanes;
      groups_out++;
      if (lanes == LANES) full_groups++;
      idle_cycles = 0;
    end else if (expect_q.size() != 0) begin
      idle_cycles++;
    end

    // Count overrides that meet their entry at the queue
    if (bpu_ovr_valid && !rs_valid && dec_uq_valid && uq_dec_take && dec_uq_ftq_idx == bpu_ovr_idx)
      same_cycle_takes++;
    if (bpu_ovr_valid && !rs_valid && uc_uq_valid[0] && uc_uq_ftq_idx[PTR_W-1:0] == bpu_ovr_idx)
      same_cycle_offers++;

    // Predict what the queue takes. Room is read from the queue, the rest
    // follows the specification.
    dec_able = dec_uq_valid && dut.ready_reg && dec_uq_ftq_idx == model_expect && !model_stopped &&
        !(bpu_ovr_valid && younger(dec_uq_ftq_idx, bpu_ovr_idx)) && !rs_valid;
    uc_able = uc_uq_valid[0] && dut.ready_wide_reg && uc_uq_ftq_idx[PTR_W-1:0] == model_expect &&
        !model_stopped && !bpu_ovr_valid && !rs_valid;
    dec_pass = !(model_check && dec_uq_ftq_idx != model_last_idx) ||
        (passes(dec_uq_pc, model_after) && !empty_entry(dec_uq_pc, model_after, ftq_end_off[dec_uq_ftq_idx]));
    uc_pass = !(model_check && uc_uq_ftq_idx[PTR_W-1:0] != model_last_idx) ||
        (passes(uc_uq_pc[PC_W-1:0], model_after) &&
         !empty_entry(uc_uq_pc[PC_W-1:0], model_after, ftq_end_off[uc_uq_ftq_idx[PTR_W-1:0]]));

    if (uq_dec_take !== (dec_able && dec_pass))
      fail($sformatf("decode take %0d, expected %0d (entry %0d, queue expects %0d)", uq_dec_take,
                     dec_able && dec_pass, dec_uq_ftq_idx, model_expect));
    if (uq_uc_take !== ((uc_able && uc_pass) || (uc_uq_valid[0] && model_stopped && !rs_valid)))
      fail($sformatf("micro-op cache take %0d, expected %0d (entry %0d, queue expects %0d)", uq_uc_take,
                     uc_able && uc_pass, uc_uq_ftq_idx[PTR_W-1:0], model_expect));
    if (dec_uq_valid && uq_dec_ready && !dec_able && !model_stopped && !rs_valid &&
        dec_uq_ftq_idx != model_expect)
      fail($sformatf("group of entry %0d consumed while the queue expects %0d", dec_uq_ftq_idx,
                     model_expect));
    if ((dec_uq_valid && dec_uq_ftq_idx != model_expect) || (uc_uq_valid[0] && uc_uq_ftq_idx[PTR_W-1:0] != model_expect))
      waits++;

    bnd_now = 1'b0;
    if (dec_able && !dec_pass) begin
      bnd_now    = 1'b1;
      bnd_idx    = dec_uq_ftq_idx[IDX_W-1:0];
      bnd_target = model_after;
    end
    if (uc_able && !uc_pass) begin
      bnd_now    = 1'b1;
      bnd_idx    = uc_uq_ftq_idx[IDX_W-1:0];
      bnd_target = model_after;
    end

    // Accepted decode-path group
    if (dec_able && dec_pass) begin
      bit was_empty = (expect_q.size() == 0);
      bit stopped_before = model_stopped;
      count0 = keep_lanes(dec_uq_ftq_idx, {{LANES{1'b0}}, dec_uq_uop_valid},
                          {{LANES * UOP_W{1'b0}}, dec_uq_uop}, {WIDE{1'b1}}, last_off, last_hw);
      push_expected(dec_uq_ftq_idx, {{LANES{1'b0}}, dec_uq_uop_valid}, {{LANES * UOP_W{1'b0}}, dec_uq_uop},
                    {WIDE{1'b1}}, kept_any);
      if (count0 != 0) begin
        model_last_idx = dec_uq_ftq_idx;
        model_after    = after_uop(dec_uq_pc, last_off, last_hw);
        model_open_any = 1'b1;
      end
      if (dec_uq_entry_done) begin
        model_expect   = dec_uq_ftq_idx + 1'b1;
        model_check    = model_open_any && !ftq_taken[dec_uq_ftq_idx];
        model_open_any = 1'b0;
      end
      if (kept_any && was_empty) want_valid_next = 1'b1;
    end

    // Accepted micro-op cache entries. Entry 1 is checked against entry 0,
    // and when it fails it never reaches the lanes.
    if (uc_able && uc_pass) begin
      bit was_empty = (expect_q.size() == 0);
      bit any1;
      uc_taken++;
      count0 = keep_lanes(uc_uq_ftq_idx[PTR_W-1:0], uc_uq_uop_valid, uc_uq_uop, ~uc_uq_uop_ent,
                          pair_off, pair_hw);
      push_expected(uc_uq_ftq_idx[PTR_W-1:0], uc_uq_uop_valid, uc_uq_uop, ~uc_uq_uop_ent, kept_any);
      model_last_idx    = uc_uq_ftq_idx[PTR_W-1:0];
      pair_after        = after_uop(uc_uq_pc[PC_W-1:0], pair_off, pair_hw);
      model_after       = pair_after;
      model_expect      = uc_uq_ftq_idx[PTR_W-1:0] + 1'b1;
      model_check       = !ftq_taken[uc_uq_ftq_idx[PTR_W-1:0]];
      if (uc_uq_valid[1]) begin
        pairs_taken++;
        pair_pass = ftq_taken[uc_uq_ftq_idx[PTR_W-1:0]] ||
            (passes(uc_uq_pc[2*PC_W-1:PC_W], pair_after) &&
             !empty_entry(uc_uq_pc[2*PC_W-1:PC_W], pair_after, ftq_end_off[uc_uq_ftq_idx[2*PTR_W-1:PTR_W]]));
        // Entry 0 trimmed: entry 1 restarts from its own start
        if (count0 != $countones(uc_uq_uop_valid & ~uc_uq_uop_ent)) begin
          pair_cuts++;
          bnd_now    = 1'b1;
          bnd_idx    = uc_uq_ftq_idx[PTR_W+IDX_W-1:PTR_W];
          bnd_target = uc_uq_pc[2*PC_W-1:PC_W];
        end else if (!pair_pass) begin
          bnd_now    = 1'b1;
          bnd_idx    = uc_uq_ftq_idx[PTR_W+IDX_W-1:PTR_W];
          bnd_target = pair_after;
        end else begin
          if (keep_lanes(uc_uq_ftq_idx[2*PTR_W-1:PTR_W], uc_uq_uop_valid, uc_uq_uop, uc_uq_uop_ent,
                         last_off, last_hw) != 0) begin
            model_last_idx = uc_uq_ftq_idx[2*PTR_W-1:PTR_W];
            model_after    = after_uop(uc_uq_pc[2*PC_W-1:PC_W], last_off, last_hw);
          end
          push_expected(uc_uq_ftq_idx[2*PTR_W-1:PTR_W], uc_uq_uop_valid, uc_uq_uop, uc_uq_uop_ent, any1);
          kept_any     = kept_any || any1;
          model_expect = uc_uq_ftq_idx[2*PTR_W-1:PTR_W] + 1'b1;
          model_check  = any1 && !ftq_taken[uc_uq_ftq_idx[2*PTR_W-1:PTR_W]];
        end
      end
      model_open_any = 1'b0;
      if (kept_any && was_empty) want_valid_next = 1'b1;
    end

    // Overrides move the expected entry and end the check of the next one
    if (bpu_ovr_valid && !rs_valid) begin
      if (!(dec_able && dec_pass && dec_uq_entry_done) && younger(model_expect, bpu_ovr_idx))
        model_expect = bpu_ovr_idx + 1'b1;
      if (!younger(bpu_ovr_idx, model_last_idx)) model_check = 1'b0;
    end

    if (bnd_now && !rs_valid) bnd_due = 1'b1;

    // A port restart empties everything at the end of the cycle. The
    // internal restart keeps what is queued, all of it older than the
    // restarted entry.
    if (rs_valid && !rs_internal) begin
      expect_q.delete();
      model_stopped   = 1'b0;
      want_valid_next = 1'b0;
    end
    if (rs_valid) begin
      model_check    = 1'b0;
      model_open_any = 1'b0;
    end

    if (idle_cycles > WATCHDOG) begin
      fail("watchdog: expected micro-ops never delivered");
      idle_cycles = 0;
    end
  endtask

  // The queue expects the tail pointer of the cycle after a restart or reset
  always @(posedge clk) begin
    if (capture_now && rst_n) model_expect = ftq_tail;
    monitor();
    consume();
  end

  task automatic run(int n);
    repeat (n) begin
      @(negedge clk);
      drive();
    end
  endtask

  // Let the lanes drain, then return to a quiet state
  task automatic settle();
    traffic_on  = 1'b0;
    ready_pct   = 1000;
    restart_pct = 0;
    reset_pct   = 0;
    run(80);
  endtask

  task automatic defaults();
    ready_pct    = 1000;
    gap_pct      = 0;
    restart_pct  = 0;
    override_pct = 0;
    exc_pct      = 0;
    trim_pct     = 0;
    reset_pct    = 0;
    empty_pct    = 0;
    stall_pct    = 0;
    uc_pct       = 0;
    pair_pct     = 700;
    bad_pct      = 0;
    uops_min     = 1;
    uops_max     = 8;
    fixed_uops   = 0;
  endtask

  // Restart onto a fresh pointer and wait for the queue to pick it up
  task automatic quiet_restart();
    @(negedge clk);
    rs_port = 1'b1;
    start_restart();
    @(negedge clk);
    drive();
  endtask

  // Queue one entry of single-halfword micro-ops at offsets 0 to last_off,
  // with an exception tag on the micro-op at exc_off (none if negative)
  task automatic directed_entry(int end_off, int last_off, int exc_off, int exc_tag = 2);
    logic [PTR_W-1:0] ptr;
    group_t grp;
    int off;

    ptr = next_ptr;
    next_ptr = next_ptr + 1'b1;
    ftq_end_off[ptr] = end_off[3:0];
    ftq_taken[ptr] = 1'b1;
    ftq_start_pc[ptr] = {$urandom(), $urandom()};
    ftq_start_pc[ptr][4:0] = '0;
    ftq_target[ptr] = {$urandom(), $urandom()};
    ftq_target[ptr][0] = 1'b0;
    off = 0;
    while (off <= last_off) begin
      grp.valid = '0;
      grp.uops  = '0;
      grp.idx   = ptr;
      grp.pc    = ftq_start_pc[ptr];
      grp.first = (off == 0);
      for (int lane = 0; lane < LANES && off <= last_off; lane++) begin
        grp.valid[lane] = 1'b1;
        grp.uops[lane*UOP_W+:UOP_W] = make_uop(off, 1, 1'b1, 1'b0, (off == exc_off) ? exc_tag : 0);
        off++;
      end
      grp.entry_done = (off > last_off);
      groups_q.push_back(grp);
    end
  endtask

  // Offer one micro-op cache entry of single-halfword micro-ops at offsets 0
  // to last_off
  task automatic directed_offer(int end_off, int last_off);
    logic [PTR_W-1:0] ptr;
    offer_t offer;

    ptr = next_ptr;
    next_ptr = next_ptr + 1'b1;
    ftq_end_off[ptr] = end_off[3:0];
    ftq_taken[ptr] = 1'b1;
    ftq_start_pc[ptr] = {$urandom(), $urandom()};
    ftq_start_pc[ptr][4:0] = '0;
    ftq_target[ptr] = {$urandom(), $urandom()};
    ftq_target[ptr][0] = 1'b0;
    offer.valid = 2'b01;
    offer.idx = {ptr + 1'b1, ptr};
    offer.pc = {{PC_W{1'b0}}, ftq_start_pc[ptr]};
    offer.uop_valid = '0;
    offer.uop_ent = '0;
    offer.uops = '0;
    for (int off = 0; off <= last_off; off++) begin
      offer.uop_valid[off] = 1'b1;
      offer.uops[off*UOP_W+:UOP_W] = make_uop(off, 1, 1'b1, 1'b0, 0);
    end
    offer.count = last_off + 1;
    offers_q.push_back(offer);
  endtask

  // Queue an entry that ends with a straddler at offset 15 and falls through,
  // its successor in the next block with a stale end offset 0 and a taken
  // exit, and the entry at the target. The successor takes the decode path
  // (path 0), is a micro-op cache entry of its own looked up from halfword 1
  // (path 1), or is entry 1 of a pair behind the straddling entry (path 2).
  task automatic directed_straddle(int path, output logic [PTR_W-1:0] empty_ptr,
                                   output logic [PC_W-1:0] after_pc);
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] target_ptr;
    logic [PC_W-1:0] block;
    logic [UOP_W-1:0] uops[$];
    group_t grp;
    offer_t offer;

    block = {$urandom(), $urandom()};
    block[4:0] = '0;
    after_pc = block + PC_W'(34);

    // Make the three FTQ entries
    ptr = next_ptr;
    empty_ptr = ptr + 1'b1;
    target_ptr = ptr + 2'd2;
    next_ptr = ptr + 2'd3;
    ftq_start_pc[ptr] = block + PC_W'(22);
    ftq_end_off[ptr] = 4'd15;
    ftq_taken[ptr] = 1'b0;
    ftq_target[ptr] = {$urandom(), $urandom()};
    ftq_start_pc[empty_ptr] = block + PC_W'(32);
    ftq_end_off[empty_ptr] = 4'd0;
    ftq_taken[empty_ptr] = 1'b1;
    ftq_target[empty_ptr] = {$urandom(), $urandom()};
    ftq_target[empty_ptr][4:0] = '0;
    ftq_start_pc[target_ptr] = ftq_target[empty_ptr];
    ftq_end_off[target_ptr] = 4'd3;
    ftq_taken[target_ptr] = 1'b1;
    ftq_target[target_ptr] = {$urandom(), $urandom()};
    ftq_target[target_ptr][0] = 1'b0;

    // Make the straddling entry's micro-ops
    for (int off = 11; off <= 14; off++) uops.push_back(make_uop(off, 1, 1'b1, 1'b0, 0));
    uops.push_back(make_uop(15, 2, 1'b1, 1'b0, 0));

    // Hand the first two entries to their paths
    if (path == 0) begin
      grp.valid = '0;
      grp.uops = '0;
      grp.idx = ptr;
      grp.pc = ftq_start_pc[ptr];
      grp.first = 1'b1;
      grp.entry_done = 1'b1;
      foreach (uops[n]) begin
        grp.valid[n] = 1'b1;
        grp.uops[n*UOP_W+:UOP_W] = uops[n];
      end
      groups_q.push_back(grp);
      grp.valid = '0;
      grp.uops = '0;
      grp.idx = empty_ptr;
      grp.pc = ftq_start_pc[empty_ptr];
      groups_q.push_back(grp);
    end else begin
      offer.valid = (path == 2) ? 2'b11 : 2'b01;
      offer.idx = {empty_ptr, ptr};
      offer.pc = {after_pc, ftq_start_pc[ptr]};
      offer.uop_valid = '0;
      offer.uop_ent = '0;
      offer.uops = '0;
      foreach (uops[n]) begin
        offer.uop_valid[n] = 1'b1;
        offer.uops[n*UOP_W+:UOP_W] = uops[n];
      end
      offer.count = uops.size();
      offers_q.push_back(offer);
      if (path == 1) begin
        offer.valid = 2'b01;
        offer.idx = {ptr + 2'd2, empty_ptr};
        offer.pc = {{PC_W{1'b0}}, after_pc};
        offer.uop_valid = '0;
        offer.uops = '0;
        offer.count = 0;
        offers_q.push_back(offer);
      end
    end

    // Hand the target's entry to the decode path
    grp.valid = 8'h0f;
    grp.uops = '0;
    for (int n = 0; n < 4; n++) grp.uops[n*UOP_W+:UOP_W] = make_uop(n, 1, 1'b1, 1'b0, 0);
    grp.idx = target_ptr;
    grp.pc = ftq_start_pc[target_ptr];
    grp.first = 1'b1;
    grp.entry_done = 1'b1;
    groups_q.push_back(grp);
  endtask

  int passed = 0;
  int failed = 0;

  task automatic finish_test(string name, bit ok);
    ok = ok && (errors == 0);
    if (ok) passed++;
    else failed++;
    $display("%s: %s (errors %0d, uops %0d, groups %0d, cycles %0d)", name, ok ? "PASS" : "FAIL",
             errors, uops_out, groups_out, cycles);
    errors = 0;
  endtask

  task automatic reset_counts();
    uops_out      = 0;
    groups_out    = 0;
    full_groups   = 0;
    cycles        = 0;
    uc_taken      = 0;
    pairs_taken   = 0;
    waits         = 0;
    bnd_redirects = 0;
  endtask

  initial begin
    int count_a;
    int count_b;
    bit ok;

    for (int n = 0; n < 64; n++) begin
      ftq_end_off[n]  = 4'd15;
      ftq_taken[n]    = 1'b0;
      ftq_start_pc[n] = '0;
      ftq_target[n]   = '0;
    end

    // Reset, then an access in the first cycle after it
    start_restart();
    rst_n = 1'b0;
    reset_left = 4;
    run(6);

    // Test 1: a lone group reaches the lanes in the next cycle
    $display("test bypass_latency: starting");
    defaults();
    reset_counts();
    traffic_on = 1'b1;
    gap_pct = 900;
    run(400);
    settle();
    finish_test("bypass_latency", uops_out > 0);

    // Test 2: full groups back to back keep eight lanes busy
    $display("test full_rate: starting");
    defaults();
    quiet_restart();
    fixed_uops = 16;
    uops_min   = 8;
    uops_max   = 8;
    traffic_on = 1'b1;
    run(20);
    reset_counts();
    run(500);
    count_a = full_groups;
    count_b = cycles;
    settle();
    $display("full_rate: %0d full groups in %0d cycles", count_a, count_b);
    finish_test("full_rate", count_a * 100 >= count_b * 95);

    // Test 3: a backlog of short entries drains four entries per group
    $display("test four_entry_drain: starting");
    defaults();
    quiet_restart();
    uops_min   = 2;
    uops_max   = 2;
    fixed_uops = 2;
    ready_pct  = 0;
    traffic_on = 1'b1;
    run(60);
    traffic_on = 1'b0;
    ready_pct  = 1000;
    reset_counts();
    run(20);
    $display("four_entry_drain: %0d uops in %0d groups, %0d full", uops_out, groups_out,
             full_groups);
    ok = (groups_out > 0) && (full_groups + 2 >= groups_out);
    settle();
    finish_test("four_entry_drain", ok);

    // Test 4: random traffic on the decode path, backpressure, trims,
    // overrides, exceptions, restarts
    $display("test random_traffic: starting");
    defaults();
    quiet_restart();
    reset_counts();
    ready_pct = 600;
    gap_pct = 200;
    restart_pct = 5;
    override_pct = 50;
    exc_pct = 3;
    trim_pct = 200;
    empty_pct = 100;
    stall_pct = 10;
    traffic_on = 1'b1;
    run(20000);
    settle();
    finish_test("random_traffic", uops_out > 10000);

    // Test 5: reset in mid-traffic
    $display("test reset_midtraffic: starting");
    defaults();
    quiet_restart();
    reset_counts();
    ready_pct = 700;
    gap_pct = 100;
    restart_pct = 3;
    reset_pct = 4;
    exc_pct = 2;
    uc_pct = 400;
    traffic_on = 1'b1;
    run(10000);
    settle();
    finish_test("reset_midtraffic", uops_out > 5000);

    // Test 6: an exception tag beyond the entry end is trimmed and does not
    // stop the queue, one inside the range stops it until a restart
    $display("test exception_beyond_end: starting");
    defaults();
    quiet_restart();
    reset_counts();
    directed_only = 1'b1;
    auto_flush = 1'b0;
    traffic_on = 1'b1;
    directed_entry(5, 9, 8);
    directed_entry(15, 3, -1);
    run(40);
    $display("exception_beyond_end: %0d uops delivered, 10 expected, %0d still expected", uops_out,
             expect_q.size());
    ok = (uops_out == 10) && (expect_q.size() == 0) && !model_stopped;
    settle();
    finish_test("exception_beyond_end", ok);

    $display("test exception_in_range: starting");
    defaults();
    quiet_restart();
    reset_counts();
    traffic_on = 1'b1;
    directed_entry(5, 9, 3);
    directed_entry(15, 3, -1);
    run(40);
    count_a = uops_out;
    $display("exception_in_range: %0d uops before the restart, 4 expected, %0d groups unsent",
             count_a, groups_q.size());
    ok = (count_a == 4) && (groups_q.size() == 0) && model_stopped;
    quiet_restart();
    traffic_on = 1'b1;
    directed_entry(15, 3, -1);
    run(40);
    $display("exception_in_range: %0d uops after the restart, 4 expected", uops_out - count_a);
    ok = ok && (uops_out - count_a == 4) && (expect_q.size() == 0);
    directed_only = 1'b0;
    auto_flush = 1'b1;
    settle();
    finish_test("exception_in_range", ok);

    // Test 7: both paths mixed in FTQ order, with pairs and waits
    $display("test mixed_paths: starting");
    defaults();
    quiet_restart();
    reset_counts();
    ready_pct = 700;
    gap_pct = 150;
    restart_pct = 3;
    override_pct = 30;
    exc_pct = 2;
    trim_pct = 200;
    empty_pct = 50;
    stall_pct = 5;
    uc_pct = 500;
    traffic_on = 1'b1;
    run(20000);
    settle();
    $display("mixed_paths: %0d micro-op cache takes, %0d pairs, %0d cycles with a path waiting",
             uc_taken, pairs_taken, waits);
    finish_test("mixed_paths", uops_out > 10000 && uc_taken > 1000 && pairs_taken > 200 && waits > 1000);

    // Test 8: micro-op cache pairs at full rate deliver more than seven
    // micro-ops per cycle
    $display("test cache_rate: starting");
    defaults();
    quiet_restart();
    uc_pct = 1000;
    pair_pct = 1000;
    traffic_on = 1'b1;
    run(40);
    reset_counts();
    run(2000);
    count_a = uops_out;
    count_b = cycles;
    settle();
    $display("cache_rate: %0d micro-ops in %0d cycles, %0d pairs", count_a, count_b, pairs_taken);
    finish_test("cache_rate", pairs_taken > 100);

    // Test 9: planted boundary faults raise the internal redirect
    $display("test boundary_check: starting");
    defaults();
    quiet_restart();
    reset_counts();
    ready_pct = 800;
    uc_pct = 500;
    trim_pct = 500;
    restart_pct = 10;
    bad_pct = 30;
    traffic_on = 1'b1;
    run(20000);
    settle();
    $display("boundary_check: %0d internal restarts, %0d of them behind a trimmed entry 0", bnd_redirects,
             pair_cuts);
    finish_test("boundary_check", uops_out > 10000 && bnd_redirects > 50 && pair_cuts > 5);

    // Test 10: an entry with no micro-op after a straddler fails the check
    // and restarts after the straddler, on each path
    for (int path = 0; path < 3; path++) begin
      logic [PTR_W-1:0] empty_ptr;
      logic [PC_W-1:0] after_pc;
      $display("test empty_after_straddler path %0d: starting", path);
      defaults();
      quiet_restart();
      reset_counts();
      directed_only = 1'b1;
      auto_flush = 1'b0;
      traffic_on = 1'b1;
      directed_straddle(path, empty_ptr, after_pc);
      run(40);
      $display("empty_after_straddler: %0d uops, 5 expected, %0d internal restarts of %0d to %h, expected 1 of %0d to %h",
               uops_out, bnd_redirects, seen_bnd_idx, seen_bnd_target, empty_ptr[IDX_W-1:0], after_pc);
      ok = (uops_out == 5) && (bnd_redirects == 1) && (seen_bnd_idx == empty_ptr[IDX_W-1:0]) &&
          (seen_bnd_target == after_pc) && (expect_q.size() == 0);
      directed_only = 1'b0;
      auto_flush = 1'b1;
      settle();
      finish_test($sformatf("empty_after_straddler_%0d", path), ok);
    end

    // Test 11: the first entry after a restart is overridden to a lower end
    // in the cycle in which its first group reaches the queue. The group is
    // trimmed to the new end, so the fetch fault tag beyond it does not stop
    // the path, and the next entry follows.
    $display("test override_same_cycle_decode: starting");
    defaults();
    quiet_restart();
    reset_counts();
    same_cycle_takes = 0;
    directed_only = 1'b1;
    auto_flush = 1'b0;
    traffic_on = 1'b1;
    dir_ovr_idx = next_ptr;
    dir_ovr_end = 5;
    dir_ovr_at_arrival = 1'b1;
    directed_entry(15, 11, 7);
    directed_entry(15, 3, -1);
    run(40);
    $display("override_same_cycle_decode: %0d uops, 10 expected, %0d taken in the override cycle, stopped %0d",
             uops_out, same_cycle_takes, model_stopped);
    ok = (uops_out == 10) && (expect_q.size() == 0) && !model_stopped && (same_cycle_takes == 1) &&
        !dir_ovr_at_arrival;
    directed_only = 1'b0;
    auto_flush = 1'b1;
    settle();
    finish_test("override_same_cycle_decode", ok);

    // Test 12: the override comes while the entry is still in decode or
    // before it, and an illegal encoding lies beyond the new end
    $display("test override_before_queue: starting");
    defaults();
    quiet_restart();
    reset_counts();
    directed_only = 1'b1;
    auto_flush = 1'b0;
    traffic_on = 1'b1;
    dir_ovr_idx = next_ptr;
    dir_ovr_end = 8;
    dir_ovr_now = 1'b1;
    directed_entry(15, 13, 10, 1);
    directed_entry(15, 3, -1);
    run(40);
    $display("override_before_queue: %0d uops, 13 expected, stopped %0d", uops_out, model_stopped);
    ok = (uops_out == 13) && (expect_q.size() == 0) && !model_stopped && !dir_ovr_now;
    directed_only = 1'b0;
    auto_flush = 1'b1;
    settle();
    finish_test("override_before_queue", ok);

    // Test 13: the first entry's micro-op cache hit is offered in the cycle
    // of its override. The queue takes it in the next cycle, trimmed to the
    // new end.
    $display("test override_same_cycle_cache: starting");
    defaults();
    quiet_restart();
    reset_counts();
    same_cycle_offers = 0;
    directed_only = 1'b1;
    auto_flush = 1'b0;
    traffic_on = 1'b1;
    dir_ovr_idx = next_ptr;
    dir_ovr_end = 4;
    dir_ovr_at_arrival = 1'b1;
    directed_offer(15, 9);
    directed_entry(15, 3, -1);
    run(40);
    $display("override_same_cycle_cache: %0d uops, 9 expected, %0d offers in the override cycle", uops_out,
             same_cycle_offers);
    ok = (uops_out == 9) && (expect_q.size() == 0) && (same_cycle_offers == 1) && (uc_taken == 1) &&
        !dir_ovr_at_arrival;
    directed_only = 1'b0;
    auto_flush = 1'b1;
    settle();
    finish_test("override_same_cycle_cache", ok);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "uop queue testbench failed");
    $finish;
  end

endmodule
