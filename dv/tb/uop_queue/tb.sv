// Micro-op queue testbench

`include "af_defines.vh"

module tb;

  localparam int L = `AF_DEC_LANES;
  localparam int U = `AF_UOP_W;
  localparam int I = `AF_FTQ_PTR_W;
  localparam int X = `AF_FTQ_IDX_W;
  localparam int G = `AF_GRP_ENTRIES;
  localparam int P = `AF_PC_W;
  localparam int WATCHDOG = 2000;

  // DUT ports
  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic           rs_valid = 1'b0;
  logic [  I-1:0] ftq_tail = '0;
  logic           bpu_ovr_valid = 1'b0;
  logic [  I-1:0] bpu_ovr_idx = '0;
  logic           dec_uq_valid = 1'b0;
  logic           uq_dec_ready;
  logic [  L-1:0] dec_uq_uop_valid = '0;
  logic [L*U-1:0] dec_uq_uop = '0;
  logic [  I-1:0] dec_uq_ftq_idx = '0;
  logic [  P-1:0] dec_uq_pc = '0;
  logic           dec_uq_done = 1'b0;
  logic           dec_uq_entry_done = 1'b0;
  logic [    2:0] dec_uq_way = '0;
  logic           dec_uq_first = 1'b0;
  logic [  I-1:0] uq_align_idx;
  logic [    3:0] ftq_align_end_off;
  logic           ftq_align_taken;
  logic [G*I-1:0] uq_grp_idx;
  logic [G*P-1:0] ftq_grp_start_pc;
  logic [G*P-1:0] ftq_grp_target;
  logic [  L-1:0] m_uop_valid;
  logic           m_uop_ready = 1'b0;
  logic [L*U-1:0] m_uop_data;
  logic [L*X-1:0] m_uop_ftq_idx;
  logic [  L-1:0] m_uop_last;
  logic [  L-1:0] m_uop_taken;
  logic [  G-1:0] m_grp_valid;
  logic [G*X-1:0] m_grp_ftq_idx;
  logic [G*P-1:0] m_grp_start_pc;
  logic [G*P-1:0] m_grp_target;

  always #5 clk = ~clk;

  af_uop_queue dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rs_valid         (rs_valid),
      .ftq_tail         (ftq_tail),
      .bpu_ovr_valid    (bpu_ovr_valid),
      .bpu_ovr_idx      (bpu_ovr_idx),
      .dec_uq_valid     (dec_uq_valid),
      .uq_dec_ready     (uq_dec_ready),
      .dec_uq_uop_valid (dec_uq_uop_valid),
      .dec_uq_uop       (dec_uq_uop),
      .dec_uq_ftq_idx   (dec_uq_ftq_idx),
      .dec_uq_pc        (dec_uq_pc),
      .dec_uq_done      (dec_uq_done),
      .dec_uq_entry_done(dec_uq_entry_done),
      .dec_uq_way       (dec_uq_way),
      .dec_uq_first     (dec_uq_first),
      .uq_align_idx     (uq_align_idx),
      .ftq_align_end_off(ftq_align_end_off),
      .ftq_align_taken  (ftq_align_taken),
      .uq_grp_idx       (uq_grp_idx),
      .ftq_grp_start_pc (ftq_grp_start_pc),
      .ftq_grp_target   (ftq_grp_target),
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

  // FTQ model, indexed by the six-bit pointer
  logic [  3:0] ftq_end_off [64];
  logic         ftq_taken   [64];
  logic [P-1:0] ftq_start_pc[64];
  logic [P-1:0] ftq_target  [64];

  assign ftq_align_end_off = ftq_end_off[uq_align_idx];
  assign ftq_align_taken   = ftq_taken[uq_align_idx];

  always_comb begin
    for (int slot = 0; slot < G; slot++) begin
      ftq_grp_start_pc[slot*P+:P] = ftq_start_pc[uq_grp_idx[slot*I+:I]];
      ftq_grp_target[slot*P+:P]   = ftq_target[uq_grp_idx[slot*I+:I]];
    end
  end

  function automatic logic younger(logic [I-1:0] p, logic [I-1:0] ref_idx);
    logic [I-1:0] diff;
    diff = p - ref_idx;
    return (diff != '0) && (diff <= (1 << (I - 1)));
  endfunction

  function automatic int chance(int percent_x10);
    return ($urandom_range(999) < percent_x10);
  endfunction

  // Stimulus: groups of one entry, as decode delivers them
  typedef struct {
    logic [L-1:0]   valid;
    logic [L*U-1:0] uops;
    logic [I-1:0]   idx;
    logic           first;
    logic           entry_done;
  } group_t;

  // Expected micro-ops at the lanes
  typedef struct {
    logic [U-1:0] uop;
    logic [I-1:0] idx;
    logic         last;
    logic         taken;
    logic [P-1:0] start_pc;
    logic [P-1:0] target;
  } expect_t;

  expect_t         expect_q               [$];
  group_t          groups_q               [$];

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
  int              uops_min = 1;
  int              uops_max = 8;
  int              fixed_uops = 0;
  bit              traffic_on = 1'b0;
  bit              directed_only = 1'b0;
  bit              auto_flush = 1'b1;

  // Driver state
  logic    [I-1:0] next_ptr = '0;
  logic    [I-1:0] restart_ptr = '0;
  int              start_delay = 0;
  bit              first_entry = 1'b0;
  bit              tail_due = 1'b0;
  bit              capture_now = 1'b0;
  int              flush_delay = -1;
  int              reset_left = 0;

  // Model state
  logic    [I-1:0] model_expect = '0;
  bit              model_stopped = 1'b0;
  bit              want_valid_next = 1'b0;
  int              errors = 0;
  int              uops_out = 0;
  int              groups_out = 0;
  int              full_groups = 0;
  int              cycles = 0;
  int              idle_cycles = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, msg);
  endtask

  function automatic logic [U-1:0] make_uop(int pc_off, int hw_len, bit last, bit crack, int exc);
    logic [U-1:0] uop;
    uop = {$urandom(), $urandom(), $urandom(), $urandom()};
    uop[`AF_UOP_PCOFF] = pc_off[3:0];
    uop[`AF_UOP_HWLEN] = hw_len[2:0];
    uop[`AF_UOP_LAST] = last;
    uop[`AF_UOP_CRACK] = crack;
    uop[`AF_UOP_EXC] = exc[1:0];
    return uop;
  endfunction

  // Make an FTQ entry and the groups that decode delivers for it
  task automatic new_entry();
    logic [I-1:0] ptr;
    int start_off, end_off, fetch_end, off, hw, nuops, exc, total;
    logic [U-1:0] list[$];
    group_t grp;

    ptr       = next_ptr;
    next_ptr  = next_ptr + 1'b1;
    start_off = chance(500) ? 0 : $urandom_range(15);
    end_off   = $urandom_range(15, start_off);
    if (fixed_uops != 0) begin
      start_off = $urandom_range(16 - fixed_uops);
      end_off   = start_off + fixed_uops - 1;
    end
    ftq_end_off[ptr]  = end_off[3:0];
    ftq_taken[ptr]    = $urandom_range(1);
    ftq_start_pc[ptr] = {$urandom(), $urandom()};
    ftq_start_pc[ptr][4:0] = {start_off[3:0], 1'b0};
    ftq_target[ptr]   = {$urandom(), $urandom()};
    ftq_target[ptr][0] = 1'b0;

    // The first entry after a restart is fetched to the block end
    fetch_end = end_off;
    if (first_entry || chance(trim_pct)) fetch_end = 15;
    first_entry = 1'b0;

    off = start_off;
    total = 0;
    while (off <= fetch_end && total < 40) begin
      hw    = chance(100) ? $urandom_range(4, 3) : $urandom_range(2, 1);
      nuops = chance(150) ? 2 : 1;
      if (fixed_uops != 0) begin
        hw    = 1;
        nuops = 1;
      end
      for (int n = 0; n < nuops; n++) begin
        exc = chance(exc_pct) ? $urandom_range(3, 1) : 0;
        list.push_back(make_uop(off, hw, n == nuops - 1, n == 1, exc));
        total++;
      end
      off += hw;
    end

    // Split into groups of up to eight
    while (list.size() > 0 || total >= 0) begin
      int take;
      take = $urandom_range(uops_max, uops_min);
      if (take > list.size()) take = list.size();
      grp.valid = '0;
      grp.uops  = '0;
      grp.idx   = ptr;
      grp.first = (total >= 0);
      for (int n = 0; n < take; n++) begin
        grp.valid[n] = 1'b1;
        grp.uops[n*U+:U] = list.pop_front();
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
    if (expect_q.size() == 0) return 0;
    return int'(next_ptr - expect_q[0].idx);
  endfunction

  task automatic start_restart();
    restart_ptr = $urandom();
    next_ptr    = restart_ptr;
    groups_q.delete();
    first_entry = 1'b1;
    start_delay = $urandom_range(6);
    tail_due    = 1'b1;
    flush_delay = -1;
  endtask

  // Drive one cycle of inputs after the falling edge
  task automatic drive();
    group_t grp;
    bit     present;

    rs_valid          = 1'b0;
    bpu_ovr_valid     = 1'b0;
    dec_uq_valid      = 1'b0;
    dec_uq_uop_valid  = '0;
    dec_uq_entry_done = 1'b0;
    dec_uq_done       = 1'b0;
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

    // Redirect or flush
    if (flush_delay == 0 || (traffic_on && chance(restart_pct))) begin
      rs_valid = 1'b1;
      start_restart();
      present = chance(500);
      if (present) begin
        dec_uq_valid = 1'b1;
        dec_uq_uop_valid = 8'h0f;
        dec_uq_ftq_idx = $urandom();
      end
      return;
    end
    if (flush_delay > 0) flush_delay--;
    if (!traffic_on) return;

    if (start_delay > 0) begin
      start_delay--;
      return;
    end
    if (chance(gap_pct)) return;
    if (groups_q.size() == 0) begin
      if (directed_only) return;
      if (live_entries() >= 30) return;
      new_entry();
    end
    grp = groups_q[0];

    // Override an entry before its first group arrives. Either the entry
    // itself is cut short while a stale group of a younger entry arrives, or
    // the entry before it is overridden while its first group arrives.
    if (grp.first && grp.idx == model_expect && chance(override_pct)) begin
      bpu_ovr_valid = 1'b1;
      if (uq_dec_ready && chance(500)) begin
        bpu_ovr_idx       = grp.idx - 1'b1;
        dec_uq_valid      = 1'b1;
        dec_uq_uop_valid  = grp.valid;
        dec_uq_uop        = grp.uops;
        dec_uq_ftq_idx    = grp.idx;
        dec_uq_entry_done = grp.entry_done;
        groups_q.delete();
        next_ptr = grp.idx;
      end else begin
        int new_end;
        bpu_ovr_idx = grp.idx;
        new_end = $urandom_range(ftq_end_off[grp.idx], ftq_start_pc[grp.idx][4:1]);
        ftq_end_off[grp.idx] = new_end[3:0];
        ftq_taken[grp.idx] = $urandom_range(1);
        ftq_target[grp.idx] = {$urandom(), $urandom()};
        if (uq_dec_ready) begin
          dec_uq_valid      = 1'b1;
          dec_uq_uop_valid  = 8'h07;
          dec_uq_uop        = {L{make_uop(0, 1, 1'b1, 1'b0, 0)}};
          dec_uq_ftq_idx    = grp.idx + 1'b1 + 6'($urandom_range(2));
          dec_uq_entry_done = 1'b1;
        end
      end
      if ($test$plusargs("trace")) $display("%0t override %0d", $time, bpu_ovr_idx);
      return;
    end

    dec_uq_valid      = 1'b1;
    dec_uq_uop_valid  = grp.valid;
    dec_uq_uop        = grp.uops;
    dec_uq_ftq_idx    = grp.idx;
    dec_uq_entry_done = grp.entry_done;
    dec_uq_done       = grp.entry_done;
    if (uq_dec_ready) void'(groups_q.pop_front());
  endtask

  // Model the queue from its specification and check the lanes
  task automatic monitor();
    expect_t e;
    int      lanes;
    bit      found;
    bit      in_first_cycle;

    cycles++;
    if (!rst_n) begin
      if (m_uop_valid != '0) fail("lanes valid in reset");
      if (uq_dec_ready) fail("ready in reset");
      expect_q.delete();
      model_stopped   = 1'b0;
      want_valid_next = 1'b0;
      return;
    end

    // Group at the lanes
    if (want_valid_next && !m_uop_valid[0]) fail("group not at the lanes one cycle after arrival");
    want_valid_next = 1'b0;
    if (m_uop_valid[0] && m_uop_ready) begin
      lanes = 0;
      for (int lane = 0; lane < L; lane++) begin
        if (!m_uop_valid[lane]) continue;
        lanes++;
        if (expect_q.size() == 0) begin
          fail($sformatf("lane %0d valid with nothing expected", lane));
          continue;
        end
        e = expect_q.pop_front();
        if (m_uop_data[lane*U+:U] !== e.uop)
          fail($sformatf("lane %0d data %h, expected %h", lane, m_uop_data[lane*U+:U], e.uop));
        if (m_uop_ftq_idx[lane*X+:X] !== e.idx[X-1:0])
          fail($sformatf(
               "lane %0d index %0d, expected %0d", lane, m_uop_ftq_idx[lane*X+:X], e.idx[X-1:0]));
        if (m_uop_last[lane] !== e.last || m_uop_taken[lane] !== e.taken)
          fail($sformatf(
               "lane %0d last/taken %b%b, expected %b%b",
               lane,
               m_uop_last[lane],
               m_uop_taken[lane],
               e.last,
               e.taken
               ));
        found = 1'b0;
        for (int slot = 0; slot < G; slot++) begin
          if (m_grp_valid[slot] && m_grp_ftq_idx[slot*X+:X] == e.idx[X-1:0]) begin
            found = 1'b1;
            if (m_grp_start_pc[slot*P+:P] !== e.start_pc || m_grp_target[slot*P+:P] !== e.target)
              fail($sformatf(
                   "slot %0d of entry %0d: start %h target %h, expected %h %h",
                   slot,
                   e.idx,
                   m_grp_start_pc[slot*P+:P],
                   m_grp_target[slot*P+:P],
                   e.start_pc,
                   e.target
                   ));
          end
        end
        if (!found) fail($sformatf("lane %0d has no slot", lane));
      end
      uops_out += lanes;
      groups_out++;
      if (lanes == L) full_groups++;
      idle_cycles = 0;
    end else if (expect_q.size() != 0) begin
      idle_cycles++;
    end

    // Arriving group
    if (dec_uq_valid && uq_dec_ready && !rs_valid && !model_stopped && !(bpu_ovr_valid && younger(
            dec_uq_ftq_idx, bpu_ovr_idx
        ))) begin
      if (dec_uq_ftq_idx != model_expect) begin
        fail($sformatf("driver sent entry %0d, queue expects %0d", dec_uq_ftq_idx, model_expect));
      end else begin
        bit kept_any = 1'b0;
        bit was_empty = (expect_q.size() == 0);
        for (int lane = 0; lane < L; lane++) begin
          logic [U-1:0] uop;
          logic [  4:0] reach;
          uop = dec_uq_uop[lane*U+:U];
          if (!dec_uq_uop_valid[lane] || model_stopped) continue;
          if (uop[`AF_UOP_PCOFF] > ftq_end_off[dec_uq_ftq_idx]) continue;
          reach = uop[`AF_UOP_PCOFF] + uop[`AF_UOP_HWLEN];
          e.uop = uop;
          e.idx = dec_uq_ftq_idx;
          e.last = uop[`AF_UOP_LAST] && reach > {1'b0, ftq_end_off[dec_uq_ftq_idx]};
          e.taken = e.last && ftq_taken[dec_uq_ftq_idx];
          e.start_pc = ftq_start_pc[dec_uq_ftq_idx];
          e.target = ftq_target[dec_uq_ftq_idx];
          expect_q.push_back(e);
          kept_any = 1'b1;
          if (uop[`AF_UOP_EXC] != 0) begin
            model_stopped = 1'b1;
            if (auto_flush) flush_delay = $urandom_range(20);
          end
        end
        if (dec_uq_entry_done) model_expect = dec_uq_ftq_idx + 1'b1;
        if (kept_any && was_empty) want_valid_next = 1'b1;
      end
    end

    // Restart empties everything at the end of the cycle
    if (rs_valid) begin
      expect_q.delete();
      model_stopped   = 1'b0;
      want_valid_next = 1'b0;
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
    uops_min     = 1;
    uops_max     = 8;
    fixed_uops   = 0;
  endtask

  // Restart onto a fresh pointer and wait for the queue to pick it up
  task automatic quiet_restart();
    @(negedge clk);
    rs_valid = 1'b1;
    start_restart();
    @(negedge clk);
    drive();
  endtask

  // Queue one entry of single-halfword micro-ops at offsets 0 to last_off,
  // with an exception tag on the micro-op at exc_off (none if negative)
  task automatic directed_entry(int end_off, int last_off, int exc_off);
    logic [I-1:0] ptr;
    group_t grp;
    int off;

    ptr = next_ptr;
    next_ptr = next_ptr + 1'b1;
    ftq_end_off[ptr] = end_off[3:0];
    ftq_taken[ptr] = 1'b0;
    ftq_start_pc[ptr] = {$urandom(), $urandom()};
    ftq_start_pc[ptr][4:0] = '0;
    ftq_target[ptr] = {$urandom(), $urandom()};
    ftq_target[ptr][0] = 1'b0;
    off = 0;
    while (off <= last_off) begin
      grp.valid = '0;
      grp.uops  = '0;
      grp.idx   = ptr;
      grp.first = (off == 0);
      for (int lane = 0; lane < L && off <= last_off; lane++) begin
        grp.valid[lane] = 1'b1;
        grp.uops[lane*U+:U] = make_uop(off, 1, 1'b1, 1'b0, (off == exc_off) ? 2 : 0);
        off++;
      end
      grp.entry_done = (off > last_off);
      groups_q.push_back(grp);
    end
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
    uops_out    = 0;
    groups_out  = 0;
    full_groups = 0;
    cycles      = 0;
  endtask

  initial begin
    int seed_uops;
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

    // Test 4: random traffic, backpressure, trims, overrides, exceptions, restarts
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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "uop queue testbench failed");
    $finish;
  end

endmodule
