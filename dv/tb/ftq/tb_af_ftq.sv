// FTQ unit testbench

`include "af_defines.vh"

// Model positions and random payloads are sized by assignment
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_af_ftq;

  import af_ftq_model_pkg::*;

  localparam int PTR_W = `AF_FTQ_PTR_W;
  localparam int IDX_W = `AF_FTQ_IDX_W;
  localparam int GRP_ENTRIES = `AF_GRP_ENTRIES;
  localparam int UPD_W = `AF_UPD_W;
  localparam int WATCHDOG_CYCLES = 4000;
  localparam int MAX_REPORTS = 20;

  // DUT ports
  logic                         clk;
  logic                         rst_n;
  logic                         rs_valid;
  logic                         rs_flush;
  logic [            IDX_W-1:0] rs_ftq_idx;
  logic [                  3:0] rs_pc_off;
  logic [                  2:0] rs_hw_len;
  logic [                  2:0] rs_kind;
  logic                         rs_taken;
  logic [             PC_W-1:0] rs_target;
  logic [                  1:0] cmt_valid;
  logic [          2*IDX_W-1:0] cmt_ftq_idx;
  logic [                  7:0] cmt_pc_off;
  logic [                  5:0] cmt_hw_len;
  logic [                  5:0] cmt_kind;
  logic [                  1:0] cmt_taken;
  logic [           2*PC_W-1:0] cmt_target;
  logic [                  1:0] bpu_wr_valid;
  logic [           2*PC_W-1:0] bpu_wr_start_pc;
  logic [                  7:0] bpu_wr_end_off;
  logic [                  1:0] bpu_wr_taken;
  logic [                  5:0] bpu_wr_kind;
  logic [           2*PC_W-1:0] bpu_wr_target;
  logic [     2*`AF_META_W-1:0] bpu_wr_meta;
  logic [     2*`AF_HIST_W-1:0] bpu_wr_hist;
  logic [ 2*`AF_RAS_CKPT_W-1:0] bpu_wr_ras;
  logic [                  1:0] bpu_verify;
  logic [                  1:0] bpu_verify_quiet;
  logic                         bpu_ovr_valid;
  logic [            PTR_W-1:0] bpu_ovr_idx;
  logic [                  3:0] bpu_ovr_end_off;
  logic                         bpu_ovr_taken;
  logic [                  2:0] bpu_ovr_kind;
  logic [             PC_W-1:0] bpu_ovr_target;
  logic [       `AF_META_W-1:0] bpu_ovr_meta;
  logic [            PTR_W-1:0] ftq_tail;
  logic                         ftq_alloc_ok;
  logic                         ftq_restart_ok;
  logic [             PC_W-1:0] ftq_rs_start_pc;
  logic [       `AF_HIST_W-1:0] ftq_rs_hist;
  logic [   `AF_RAS_CKPT_W-1:0] ftq_rs_ras;
  logic [                  1:0] ftq_upd_valid;
  logic [          2*UPD_W-1:0] ftq_upd_rec;
  logic [                  1:0] ftq_upd_skip;
  logic [                  1:0] bpu_upd_take;
  logic [                  1:0] ftq_fetch_valid;
  logic [            PTR_W-1:0] ftq_fetch_idx;
  logic [           2*PC_W-1:0] ftq_fetch_start_pc;
  logic [                  7:0] ftq_fetch_end_off;
  logic [                  1:0] fetch_ftq_take;
  logic                         ftq_pf_valid;
  logic [            PTR_W-1:0] ftq_pf_idx;
  logic [             PC_W-1:0] ftq_pf_pc;
  logic                         ic_pf_take;
  logic [            PTR_W-1:0] uq_align_idx;
  logic [                  3:0] ftq_align_end_off;
  logic                         ftq_align_taken;
  logic [GRP_ENTRIES*PTR_W-1:0] uq_grp_idx;
  logic [ GRP_ENTRIES*PC_W-1:0] ftq_grp_start_pc;
  logic [ GRP_ENTRIES*PC_W-1:0] ftq_grp_target;

  af_ftq dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rs_valid          (rs_valid),
      .rs_flush          (rs_flush),
      .rs_ftq_idx        (rs_ftq_idx),
      .rs_pc_off         (rs_pc_off),
      .rs_hw_len         (rs_hw_len),
      .rs_kind           (rs_kind),
      .rs_taken          (rs_taken),
      .rs_target         (rs_target),
      .cmt_valid         (cmt_valid),
      .cmt_ftq_idx       (cmt_ftq_idx),
      .cmt_pc_off        (cmt_pc_off),
      .cmt_hw_len        (cmt_hw_len),
      .cmt_kind          (cmt_kind),
      .cmt_taken         (cmt_taken),
      .cmt_target        (cmt_target),
      .bpu_wr_valid      (bpu_wr_valid),
      .bpu_wr_start_pc   (bpu_wr_start_pc),
      .bpu_wr_end_off    (bpu_wr_end_off),
      .bpu_wr_taken      (bpu_wr_taken),
      .bpu_wr_kind       (bpu_wr_kind),
      .bpu_wr_target     (bpu_wr_target),
      .bpu_wr_meta       (bpu_wr_meta),
      .bpu_wr_hist       (bpu_wr_hist),
      .bpu_wr_ras        (bpu_wr_ras),
      .bpu_verify        (bpu_verify),
      .bpu_verify_quiet  (bpu_verify_quiet),
      .bpu_walk          (1'b0),
      .bpu_ovr_valid     (bpu_ovr_valid),
      .bpu_ovr_idx       (bpu_ovr_idx),
      .bpu_ovr_end_off   (bpu_ovr_end_off),
      .bpu_ovr_taken     (bpu_ovr_taken),
      .bpu_ovr_kind      (bpu_ovr_kind),
      .bpu_ovr_target    (bpu_ovr_target),
      .bpu_ovr_meta      (bpu_ovr_meta),
      .ftq_tail          (ftq_tail),
      .ftq_alloc_ok      (ftq_alloc_ok),
      .ftq_restart_ok    (ftq_restart_ok),
      .ftq_rs_start_pc   (ftq_rs_start_pc),
      .ftq_rs_hist       (ftq_rs_hist),
      .ftq_rs_ras        (ftq_rs_ras),
      .ftq_upd_valid     (ftq_upd_valid),
      .ftq_upd_rec       (ftq_upd_rec),
      .ftq_upd_skip      (ftq_upd_skip),
      .bpu_upd_take      (bpu_upd_take),
      .ftq_fetch_valid   (ftq_fetch_valid),
      .ftq_fetch_idx     (ftq_fetch_idx),
      .ftq_fetch_start_pc(ftq_fetch_start_pc),
      .ftq_fetch_end_off (ftq_fetch_end_off),
      .fetch_ftq_take    (fetch_ftq_take),
      .ftq_pf_valid      (ftq_pf_valid),
      .ftq_pf_idx        (ftq_pf_idx),
      .ftq_pf_pc         (ftq_pf_pc),
      .ic_pf_take        (ic_pf_take),
      .uq_align_idx      (uq_align_idx),
      .ftq_align_end_off (ftq_align_end_off),
      .ftq_align_taken   (ftq_align_taken),
      .uq_grp_idx        (uq_grp_idx),
      .ftq_grp_start_pc  (ftq_grp_start_pc),
      .ftq_grp_target    (ftq_grp_target)
  );

  // Clock, 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  af_ftq_model model;

  int          passed;
  int          failed;
  int          reports;
  longint      cycle;
  longint      idle_cycles;
  longint      commits;
  longint      records_taken;

  // Random traffic knobs
  int          p_write;
  int          p_verify;
  int          p_override;
  int          p_fetch;
  int          p_prefetch;
  int          p_commit;
  int          p_restart;
  int          p_flush;
  int          p_take;
  int          p_reset;
  int          stall_cycles;
  bit          trace;

  // Events the run must reach
  int          n_full;
  int          n_restart_wait;
  int          n_updq_full;
  int          n_flush_cmt;
  int          n_redirect_cmt;
  int          n_redirect_same;
  int          n_override;
  int          n_wrap;
  int          n_reset_traffic;
  int          n_first_access;
  int          n_alloc_block;
  int          n_restart_proceed;
  int          n_held_restart;
  int          n_held_commit;

  // Checks
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        reports++;
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic bit [31:0] rnd(int n);
    return (n <= 1) ? 0 : ($urandom % n);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic entry_t random_entry();
    entry_t e;
    e.start_pc = {$urandom, $urandom} & {{(PC_W - 1) {1'b1}}, 1'b0};
    e.end_off  = $urandom;
    e.taken    = $urandom;
    e.kind     = rnd(6);
    e.target   = {$urandom, $urandom} & {{(PC_W - 1) {1'b1}}, 1'b0};
    e.meta     = $urandom;
    e.hist     = {$urandom, $urandom};
    e.ras      = $urandom;
    return e;
  endfunction

  function automatic exit_t random_exit();
    exit_t x;
    x.pc_off = $urandom;
    x.hw_len = 1 + rnd(4);
    x.kind   = rnd(6);
    x.taken  = $urandom;
    x.target = {$urandom, $urandom} & {{(PC_W - 1) {1'b1}}, 1'b0};
    return x;
  endfunction

  // Idle cycle with random payloads on every unused field
  function automatic stim_t idle_stim();
    stim_t s;
    s.rst_n       = 1;
    s.rs_valid    = 0;
    s.rs_flush    = $urandom;
    s.rs_idx      = $urandom;
    s.rs_exit     = random_exit();
    s.cmt_valid   = 0;
    s.cmt_idx[0]  = $urandom;
    s.cmt_idx[1]  = $urandom;
    s.cmt_exit[0] = random_exit();
    s.cmt_exit[1] = random_exit();
    s.wr_valid    = 0;
    s.wr[0]       = random_entry();
    s.wr[1]       = random_entry();
    s.verify      = 0;
    s.verify_quiet = 2'($urandom);
    s.ovr_valid   = 0;
    s.ovr_idx     = $urandom;
    s.ovr         = random_entry();
    s.upd_take    = 0;
    s.fetch_take  = 0;
    s.pf_take     = 0;
    s.align_idx   = $urandom;
    foreach (s.grp_idx[g]) s.grp_idx[g] = $urandom;
    return s;
  endfunction

  // Commit records for the oldest n entries
  function automatic void add_commits(ref stim_t s, input int n);
    for (int i = 0; i < n; i++) begin
      s.cmt_valid[i] = 1;
      s.cmt_idx[i]   = 5'(model.head + i);
    end
  endfunction

  // Entries that the back end may commit: verified and already fetched
  function automatic int committable();
    longint limit;
    limit = (model.fetch < model.verified) ? model.fetch : model.verified;
    return int'(limit - model.head);
  endfunction

  function automatic int fetch_offered();
    return model.fetch_valid(0) + (model.fetch_valid(0) && model.fetch_valid(1));
  endfunction

  function automatic bit write_allowed();
    return model.restart_pending ? model.restart_ok() : model.alloc_ok();
  endfunction

  // Random legal traffic from the knobs
  function automatic stim_t random_stim();
    stim_t s;
    int    n;
    int    avail;
    longint k;
    s = idle_stim();

    if (chance(p_write) && write_allowed()) begin
      s.wr_valid = chance(70) ? 2'b11 : 2'b01;
    end
    if (chance(p_verify)) begin
      n        = 1 + rnd(2);
      avail    = int'(model.tail - model.verified);
      s.verify = 2'((n < avail) ? n : avail);
    end
    if (chance(p_override) && model.tail > model.verified) begin
      s.ovr_valid = 1;
      s.ovr_idx   = model.ptr(model.verified + rnd(int'(model.tail - model.verified)));
    end
    if (chance(p_fetch)) s.fetch_take = 2'(rnd(fetch_offered() + 1));
    if (chance(p_prefetch) && model.pf_valid()) s.pf_take = 1;
    if (stall_cycles == 0 && chance(p_take)) begin
      avail      = (model.updq.size() < 2) ? model.updq.size() : 2;
      s.upd_take = 2'(rnd(avail + 1));
    end

    avail = committable();
    if (avail > 2) avail = 2;
    if (chance(p_commit) && avail > 0) begin
      n = 1 + rnd(avail);
      add_commits(s, n);
    end

    if (chance(p_restart)) begin
      s.rs_flush = chance(p_flush);
      if (s.rs_flush) begin
        if (!model.written) k = model.head + rnd(32);
        else k = model.head + rnd(int'(model.tail - model.head) + 1);
        s.rs_valid = 1;
      end else if (model.tail > model.head) begin
        k          = model.head + rnd(int'(model.tail - model.head));
        s.rs_valid = 1;
      end
      if (s.rs_valid) begin
        s.rs_idx = 5'(k);
        // Records meeting a restart name only older entries, or the redirected one
        n = int'(k - model.head) + (s.rs_flush ? 0 : 1);
        if (int'(s.cmt_valid[0]) + int'(s.cmt_valid[1]) > n) begin
          s.cmt_valid = 0;
          if (n > 0 && committable() > 0) add_commits(s, 1);
        end
        if (s.cmt_valid != 0) begin
          if (s.rs_flush) n_flush_cmt++;
          else n_redirect_cmt++;
          if (!s.rs_flush && model.head + s.cmt_valid[0] + s.cmt_valid[1] > k) n_redirect_same++;
        end
        // P2 overrides an entry before the back end can redirect it, so an
        // override meeting a restart names an entry that the restart discards
        if (s.ovr_valid && model.pos_of_ptr(s.ovr_idx) < k + (s.rs_flush ? 0 : 1)) s.ovr_valid = 0;
      end
    end
    return s;
  endfunction

  // Drive one cycle, compare, then advance the model
  task automatic drive(stim_t s);
    rst_n           = s.rst_n;
    rs_valid        = s.rs_valid;
    rs_flush        = s.rs_flush;
    rs_ftq_idx      = s.rs_idx;
    rs_pc_off       = s.rs_exit.pc_off;
    rs_hw_len       = s.rs_exit.hw_len;
    rs_kind         = s.rs_exit.kind;
    rs_taken        = s.rs_exit.taken;
    rs_target       = s.rs_exit.target;
    cmt_valid       = s.cmt_valid;
    bpu_wr_valid    = s.wr_valid;
    bpu_verify      = s.verify;
    bpu_verify_quiet = s.verify_quiet;
    bpu_ovr_valid   = s.ovr_valid;
    bpu_ovr_idx     = s.ovr_idx;
    bpu_ovr_end_off = s.ovr.end_off;
    bpu_ovr_taken   = s.ovr.taken;
    bpu_ovr_kind    = s.ovr.kind;
    bpu_ovr_target  = s.ovr.target;
    bpu_ovr_meta    = s.ovr.meta;
    bpu_upd_take    = s.upd_take;
    fetch_ftq_take  = s.fetch_take;
    ic_pf_take      = s.pf_take;
    uq_align_idx    = s.align_idx;
    for (int i = 0; i < 2; i++) begin
      cmt_ftq_idx[i*IDX_W+:IDX_W]                  = s.cmt_idx[i];
      cmt_pc_off[i*4+:4]                           = s.cmt_exit[i].pc_off;
      cmt_hw_len[i*3+:3]                           = s.cmt_exit[i].hw_len;
      cmt_kind[i*3+:3]                             = s.cmt_exit[i].kind;
      cmt_taken[i]                                 = s.cmt_exit[i].taken;
      cmt_target[i*PC_W+:PC_W]                     = s.cmt_exit[i].target;
      bpu_wr_start_pc[i*PC_W+:PC_W]                = s.wr[i].start_pc;
      bpu_wr_end_off[i*4+:4]                       = s.wr[i].end_off;
      bpu_wr_taken[i]                              = s.wr[i].taken;
      bpu_wr_kind[i*3+:3]                          = s.wr[i].kind;
      bpu_wr_target[i*PC_W+:PC_W]                  = s.wr[i].target;
      bpu_wr_meta[i*`AF_META_W+:`AF_META_W]        = s.wr[i].meta;
      bpu_wr_hist[i*`AF_HIST_W+:`AF_HIST_W]        = s.wr[i].hist;
      bpu_wr_ras[i*`AF_RAS_CKPT_W+:`AF_RAS_CKPT_W] = s.wr[i].ras;
    end
    for (int g = 0; g < GRP_ENTRIES; g++) uq_grp_idx[g*PTR_W+:PTR_W] = s.grp_idx[g];
  endtask

  function automatic void compare(stim_t s);
    int     slot;
    longint pos;
    bit     v;

    check(ftq_tail === model.ptr(model.tail), $sformatf(
          "ftq_tail %0d, expected %0d", ftq_tail, model.ptr(model.tail)));
    check(ftq_alloc_ok === model.alloc_ok(), $sformatf(
          "ftq_alloc_ok %b, expected %b", ftq_alloc_ok, model.alloc_ok()));
    check(ftq_restart_ok === model.restart_ok(), $sformatf(
          "ftq_restart_ok %b, expected %b", ftq_restart_ok, model.restart_ok()));

    // Restart checkpoint read
    slot = int'(s.rs_idx);
    if (model.live_slot(slot)) begin
      check(
          ftq_rs_start_pc === model.slot[slot].start_pc && ftq_rs_hist === model.slot[slot].hist
            && ftq_rs_ras === model.slot[slot].ras,
          $sformatf("restart read of slot %0d", slot));
    end

    // Update records
    for (int i = 0; i < 2; i++) begin
      v = model.updq.size() > i;
      check(ftq_upd_valid[i] === v, $sformatf(
            "ftq_upd_valid[%0d] %b, expected %b", i, ftq_upd_valid[i], v));
      if (v) begin
        check(ftq_upd_rec[i*UPD_W+:UPD_W] === model.updq[i], $sformatf(
              "update record %0d\n  got      %h\n  expected %h",
              i,
              ftq_upd_rec[i*UPD_W+:UPD_W],
              model.updq[i]
              ));
        check(ftq_upd_skip[i] === model.skipped(model.updq[i]), $sformatf(
              "skip bit of update record %0d %b, expected %b", i, ftq_upd_skip[i],
              model.skipped(model.updq[i])));
      end
    end

    // Fetch pair
    check(ftq_fetch_idx === model.ptr(model.fetch), $sformatf(
          "ftq_fetch_idx %0d, expected %0d", ftq_fetch_idx, model.ptr(model.fetch)));
    for (int i = 0; i < 2; i++) begin
      v = model.fetch_valid(i);
      check(ftq_fetch_valid[i] === v, $sformatf(
            "ftq_fetch_valid[%0d] %b, expected %b", i, ftq_fetch_valid[i], v));
      if (v) begin
        slot = int'((model.fetch + i) % DEPTH);
        check(
            ftq_fetch_start_pc[i*PC_W+:PC_W] === model.slot[slot].start_pc && ftq_fetch_end_off[i*4+:4] === model.slot[slot].end_off,
            $sformatf("fetch entry %0d fields", i));
      end
    end

    // Prefetch
    v = model.pf_valid();
    check(ftq_pf_valid === v, $sformatf("ftq_pf_valid %b, expected %b", ftq_pf_valid, v));
    if (v) begin
      check(ftq_pf_idx === model.ptr(model.prefetch), $sformatf(
            "ftq_pf_idx %0d, expected %0d", ftq_pf_idx, model.ptr(model.prefetch)));
      slot = int'(model.prefetch % DEPTH);
      check(ftq_pf_pc === model.slot[slot].start_pc, "ftq_pf_pc");
    end

    // Queue read ports
    slot = int'(s.align_idx[IDX_W-1:0]);
    if (model.live_slot(slot)) begin
      check(
          ftq_align_end_off === model.slot[slot].end_off && ftq_align_taken === model.slot[slot].taken,
          $sformatf("align read of slot %0d", slot));
    end
    for (int g = 0; g < GRP_ENTRIES; g++) begin
      slot = int'(s.grp_idx[g][IDX_W-1:0]);
      if (model.live_slot(slot)) begin
        check(
            ftq_grp_start_pc[g*PC_W+:PC_W] === model.slot[slot].start_pc && ftq_grp_target[g*PC_W+:PC_W] === model.slot[slot].target,
            $sformatf("group read %0d of slot %0d", g, slot));
      end
    end
  endfunction

  task automatic step(stim_t s);
    int viol;
    @(negedge clk);
    drive(s);
    #0.1;
    if (s.rst_n) compare(s);

    // Count events for the run summary
    if (s.rst_n) begin
      if (model.live() == DEPTH) n_full++;
      if (model.restart_pending && !model.restart_ok()) n_restart_wait++;
      if (model.updq.size() == UPDQ_DEPTH) n_updq_full++;
      if (!model.alloc_ok() && model.live() < DEPTH - 4) n_alloc_block++;
      if (s.ovr_valid && !s.rs_valid) n_override++;
      commits += s.cmt_valid[0] + s.cmt_valid[1];
      records_taken += s.upd_take;
      if (s.cmt_valid != 0 || s.upd_take != 0) idle_cycles = 0;
      else idle_cycles++;
    end

    if (trace) begin
      $display(
          "trace %0d: rst %b rs %b/%b idx %0d cmt %b wr %b ver %0d ovr %b/%0d take f%0d p%0d u%0d | h %0d v %0d f %0d p %0d t %0d uq %0d",
          cycle, s.rst_n, s.rs_valid, s.rs_flush, s.rs_idx, s.cmt_valid, s.wr_valid, s.verify,
          s.ovr_valid, s.ovr_idx, s.fetch_take, s.pf_take, s.upd_take, model.head, model.verified,
          model.fetch, model.prefetch, model.tail, model.updq.size());
    end
    viol = model.violations;
    model.step(s);
    check(model.violations == viol, "stimulus kept the interface rules");
    if (model.tail >= 64 && model.head < 64) n_wrap++;
    if (stall_cycles > 0) stall_cycles--;
    cycle++;

    if (idle_cycles > WATCHDOG_CYCLES) begin
      $display("FAIL cycle %0d: watchdog, no commit and no update taken for %0d cycles", cycle,
               WATCHDOG_CYCLES);
      failed++;
      finish_run();
    end
  endtask

  // Let the DUT take the last driven cycle before reading its outputs
  task automatic settle();
    @(posedge clk);
    #0.1;
  endtask

  task automatic reset_cycles(int n);
    stim_t s;
    for (int i = 0; i < n; i++) begin
      s       = random_stim();
      s.rst_n = 0;
      step(s);
    end
  endtask

  // Traffic profiles
  task automatic set_profile(string name);
    p_write    = 70;
    p_verify   = 70;
    p_override = 3;
    p_fetch    = 70;
    p_prefetch = 60;
    p_commit   = 60;
    p_restart  = 3;
    p_flush    = 40;
    p_take     = 70;
    p_reset    = 0;
    case (name)
      "restarts": begin
        p_restart = 15;
      end
      "full": begin
        p_commit  = 8;
        p_restart = 2;
      end
      "stall": begin
        stall_cycles = 200 + rnd(600);
        p_commit     = 90;
      end
      "drain": begin
        p_write  = 20;
        p_commit = 90;
        p_take   = 95;
      end
      "resets": begin
        p_reset = 1;
      end
      default: ;
    endcase
  endtask

  task automatic run_random(int cycles);
    string names[6] = '{"balanced", "restarts", "full", "stall", "drain", "resets"};
    string name;
    int    left;
    int    length;
    left = cycles;
    while (left > 0) begin
      name = names[rnd(6)];
      set_profile(name);
      length = 300 + rnd(700);
      for (int i = 0; i < length && left > 0; i++) begin
        if (p_reset > 0 && chance(p_reset) && model.live() > 0) begin
          n_reset_traffic++;
          reset_cycles(1 + rnd(4));
          first_cycle_access();
        end else begin
          step(random_stim());
        end
        left--;
      end
      $display("cycle %0d: %s traffic done, %0d commits, %0d records taken, %0d checks passed",
               cycle, name, commits, records_taken, passed);
    end
    stall_cycles = 0;
  endtask

  // First cycle after reset: a write, or a flush with any index
  task automatic first_cycle_access();
    stim_t s;
    s = idle_stim();
    if (chance(50)) begin
      s.wr_valid = 2'b11;
    end else begin
      s.rs_valid = 1;
      s.rs_flush = 1;
    end
    n_first_access++;
    step(s);
    settle();
    check(ftq_tail === model.ptr(model.tail), "tail after the first-cycle access");
  endtask

  // Fill the FTQ with ordinary pairs, no commits
  task automatic fill_until_blocked();
    stim_t s;
    while (model.alloc_ok()) begin
      s          = idle_stim();
      s.wr_valid = 2'b11;
      step(s);
    end
  endtask

  // Redirect on the youngest entry of a full FTQ
  task automatic test_full_redirect();
    stim_t s;
    int    wait_cycles;
    $display("cycle %0d: directed, redirect on the youngest entry of a full FTQ", cycle);
    reset_cycles(2);
    fill_until_blocked();
    settle();
    check(model.live() == DEPTH - 2, $sformatf(
          "ordinary pairs stop at %0d live entries (%0d)", DEPTH - 2, model.live()));
    check(ftq_alloc_ok === 1'b0 && ftq_restart_ok === 1'b1,
          "alloc_ok low and restart_ok high with two free");

    // Redirect with 30 live: the restart pair may go next cycle
    s          = idle_stim();
    s.rs_valid = 1;
    s.rs_flush = 0;
    s.rs_idx   = 5'(model.tail - 1);
    step(s);
    settle();
    wait_cycles = 0;
    while (!ftq_restart_ok && wait_cycles < 50) begin
      step(idle_stim());
      settle();
      wait_cycles++;
    end
    $display("cycle %0d: restart pair allowed %0d cycle(s) after the redirect with 30 live", cycle,
             wait_cycles + 1);
    check(wait_cycles == 0, "restart proceeds in cycle 1 with two free entries");
    s          = idle_stim();
    s.wr_valid = 2'b11;
    step(s);
    n_restart_proceed++;
    settle();
    check(model.live() == DEPTH, "restart pair fills the FTQ");
    check(ftq_alloc_ok === 1'b0 && ftq_restart_ok === 1'b0, "no allocation with the FTQ full");

    // Redirect with 32 live: the restart waits for commit
    s          = idle_stim();
    s.rs_valid = 1;
    s.rs_flush = 0;
    s.rs_idx   = 5'(model.tail - 1);
    step(s);
    for (int i = 0; i < 8; i++) begin
      settle();
      check(ftq_restart_ok === 1'b0, "restart waits while the FTQ is full");
      step(idle_stim());
    end
    $display("cycle %0d: restart with 32 live held for 8 cycles without commits", cycle);
    s = idle_stim();
    add_commits(s, 1);
    step(s);
    settle();
    check(ftq_restart_ok === 1'b0, "one free entry is not enough for a restart");
    s = idle_stim();
    add_commits(s, 1);
    step(s);
    settle();
    check(ftq_restart_ok === 1'b1, "restart proceeds once two entries are free");
    $display("cycle %0d: restart pair allowed 1 cycle after two commit records freed two entries",
             cycle);
    s          = idle_stim();
    s.wr_valid = 2'b11;
    step(s);
    n_restart_proceed++;

    // Drain, every record carries its own entry
    drain();
  endtask

  // Commit and take everything that is left
  task automatic drain();
    stim_t s;
    int    n;
    int    guard;
    guard = 0;
    while ((model.live() > 0 || model.updq.size() > 0) && guard < 2000) begin
      s = idle_stim();
      if (model.fetch_valid(0)) s.fetch_take = 2'(fetch_offered());
      if (model.verified < model.tail) s.verify = 2'((model.tail - model.verified > 1) ? 2 : 1);
      n = committable();
      if (n > 2) n = 2;
      add_commits(s, n);
      s.upd_take = 2'((model.updq.size() > 1) ? 2 : model.updq.size());
      step(s);
      guard++;
    end
    check(model.live() == 0 && model.updq.size() == 0,
          "drain empties the FTQ and the update queue");
  endtask

  // Fill, verify and fetch n pairs so that their entries can commit
  task automatic fill_fetched(int pairs);
    stim_t s;
    for (int i = 0; i < pairs; i++) begin
      s          = idle_stim();
      s.wr_valid = 2'b11;
      s.verify   = 2'(model.tail - model.verified > 1 ? 2 : model.tail - model.verified);
      step(s);
    end
    while (model.verified < model.tail || model.fetch_valid(
        0
    )) begin
      s            = idle_stim();
      s.fetch_take = 2'(fetch_offered());
      s.verify     = 2'(model.tail - model.verified > 1 ? 2 : model.tail - model.verified);
      step(s);
    end
  endtask

  // Redirect k in cycle 0, then read k in cycle 1 on every port that can see it
  function automatic stim_t redirect_stim(longint k);
    stim_t s;
    s          = idle_stim();
    s.rs_valid = 1;
    s.rs_flush = 0;
    s.rs_idx   = 5'(k);
    return s;
  endfunction

  function automatic void read_slot(ref stim_t s, input longint k);
    s.align_idx = model.ptr(k);
    foreach (s.grp_idx[g]) s.grp_idx[g] = model.ptr(k + g - 1);
  endfunction

  task automatic test_after_redirect();
    stim_t  s;
    longint k;
    int     records;
    $display("cycle %0d: directed, restart and commit in the cycle after a redirect", cycle);

    // Second redirect of k, then the queue reads k once more
    for (int r = 0; r < 4; r++) begin
      reset_cycles(2);
      fill_fetched(3);
      k = model.head + 1 + r;
      step(redirect_stim(k));
      s = redirect_stim(k);
      read_slot(s, k);
      step(s);
      s = idle_stim();
      read_slot(s, k);
      step(s);
      n_held_restart++;
      drain();
    end

    // Redirect or flush of another entry in cycle 1
    for (int r = 0; r < 4; r++) begin
      reset_cycles(2);
      fill_fetched(3);
      k = model.head + 3;
      step(redirect_stim(k));
      s = redirect_stim(k - 1 - (r % 2));
      s.rs_flush = (r >= 2);
      read_slot(s, k);
      step(s);
      n_held_restart++;
      s = idle_stim();
      s.wr_valid = 2'b11;
      read_slot(s, k);
      step(s);
      drain();
    end

    // Commit records for k in cycle 1, as record 0 or record 1
    for (int r = 0; r < 4; r++) begin
      reset_cycles(2);
      fill_fetched(3);
      k = model.head + (r % 2);
      step(redirect_stim(k));
      records = int'(k - model.head) + 1;
      s = idle_stim();
      add_commits(s, records);
      read_slot(s, k);
      if (r >= 2) begin
        s.wr_valid = 2'b11;
        s.rs_valid = 1;
        s.rs_flush = 1;
        s.rs_idx   = 5'(k + 1);
      end
      step(s);
      n_held_commit++;

      // Hold the records so every port compare sees them
      for (int i = 0; i < 3; i++) step(idle_stim());
      check(model.updq.size() == records, "records of the redirected entry are queued");
      drain();
    end
  endtask

  // FENCE.I as the last instruction of entry k
  task automatic test_fence_i();
    stim_t  s;
    longint k;
    $display("cycle %0d: directed, FENCE.I flush with the record of the entry before it", cycle);
    reset_cycles(2);
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < 4; i++) begin
        s          = idle_stim();
        s.wr_valid = 2'b11;
        s.verify   = 2'(model.tail - model.verified > 1 ? 2 : model.tail - model.verified);
        step(s);
      end
      for (int i = 0; i < 4; i++) begin
        s            = idle_stim();
        s.fetch_take = 2'(fetch_offered());
        s.verify     = 2'(model.tail - model.verified > 1 ? 2 : model.tail - model.verified);
        step(s);
      end

      // Flush k with records for r older entries in the same cycle
      k          = model.head + r;
      s          = idle_stim();
      s.rs_valid = 1;
      s.rs_flush = 1;
      s.rs_idx   = 5'(k);
      add_commits(s, r);
      step(s);
      settle();
      check(model.head == k && model.tail == k,
            "flush leaves k as the tail, its record never sent");
      check(ftq_tail === model.ptr(k), "ftq_tail names the flushed entry");

      // Refetch from k, then commit the new entry k
      s          = idle_stim();
      s.wr_valid = 2'b11;
      step(s);
      drain();
    end
  endtask

  // Update queue stalled while commit runs at two per cycle
  task automatic test_updq_stall();
    stim_t s;
    int    n;
    $display("cycle %0d: directed, update queue stalled under full-rate commit", cycle);
    reset_cycles(2);
    for (int i = 0; i < 400; i++) begin
      s = idle_stim();
      if (write_allowed()) s.wr_valid = 2'b11;
      if (model.verified < model.tail) s.verify = 2'((model.tail - model.verified > 1) ? 2 : 1);
      s.fetch_take = 2'(fetch_offered());
      n = committable();
      add_commits(s, (n > 2) ? 2 : n);
      step(s);
      check(!(model.updq.size() + model.live() > UPDQ_DEPTH),
            "a slot stays reserved for every live entry");
    end
    settle();
    // Ordinary pairs leave the two slots of a restart pair free
    check(model.updq.size() + model.live() == UPDQ_DEPTH - 2,
          "reservation fills the update queue up to the restart pair");
    check(ftq_alloc_ok === 1'b0, "allocation stops while the update queue is reserved");

    // Flush at the tail and commit the restart pair, which takes the last two slots
    s          = idle_stim();
    s.rs_valid = 1;
    s.rs_flush = 1;
    s.rs_idx   = 5'(model.tail);
    step(s);
    settle();
    check(ftq_restart_ok === 1'b1, "restart pair allowed into the reserved slots");
    s          = idle_stim();
    s.wr_valid = 2'b11;
    step(s);
    for (int i = 0; i < 20 && model.live() > 0; i++) begin
      s = idle_stim();
      if (model.verified < model.tail) s.verify = 2'((model.tail - model.verified > 1) ? 2 : 1);
      s.fetch_take = 2'(fetch_offered());
      n = committable();
      add_commits(s, (n > 2) ? 2 : n);
      step(s);
    end
    settle();
    check(model.updq.size() == UPDQ_DEPTH, $sformatf(
          "restart pair fills the update queue (%0d records)", model.updq.size()));
    drain();
  endtask

  task automatic finish_run();
    $display(
        "events: full %0d, restart waits %0d, restart proceeded %0d, update queue full %0d, alloc blocked by reservation %0d",
        n_full, n_restart_wait, n_restart_proceed, n_updq_full, n_alloc_block);
    $display(
        "events: flush with records %0d, redirect with records %0d, redirect with its own record %0d, overrides %0d",
        n_flush_cmt, n_redirect_cmt, n_redirect_same, n_override);
    $display("events: cycles past a wrap %0d, resets in traffic %0d, first-cycle accesses %0d",
             n_wrap, n_reset_traffic, n_first_access);
    $display("events: restarts after a redirect %0d, records after their redirect %0d",
             n_held_restart, n_held_commit);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_af_ftq: %0d checks failed", failed);
    $finish;
  endtask

  initial begin
    int cycles;
    stim_t s;
    drive(idle_stim());
    rst_n        = 1'b0;
    model        = new();
    passed       = 0;
    failed       = 0;
    reports      = 0;
    cycle        = 0;
    idle_cycles  = 0;
    stall_cycles = 0;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    trace = $test$plusargs("TRACE");
    set_profile("balanced");

    reset_cycles(3);

    if ($test$plusargs("NEG_RANGE")) begin
      $display("cycle %0d: negative test, out-of-range redirect", cycle);
      for (int i = 0; i < 6; i++) begin
        s          = idle_stim();
        s.wr_valid = 2'b11;
        step(s);
      end
      s          = idle_stim();
      s.rs_valid = 1;
      s.rs_flush = 0;
      s.rs_idx   = 5'(model.tail + 3);
      $display("cycle %0d: redirect for index %0d with live entries %0d to %0d", cycle, s.rs_idx,
               model.head, model.tail - 1);
      @(negedge clk);
      drive(s);
      for (int i = 0; i < 3; i++) begin
        @(negedge clk);
        drive(idle_stim());
      end
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // Accesses in the first cycle after reset
    $display("cycle %0d: directed, accesses in the first cycle after reset", cycle);
    first_cycle_access();
    reset_cycles(1);
    s          = idle_stim();
    s.rs_valid = 1;
    s.rs_flush = 1;
    step(s);
    settle();
    n_first_access++;
    check(ftq_tail === 6'd0 && ftq_restart_ok === 1'b1, "flush after reset leaves the FTQ empty");
    reset_cycles(1);
    s          = idle_stim();
    s.wr_valid = 2'b11;
    step(s);
    settle();
    n_first_access++;
    check(ftq_tail === 6'd2, "pair written in the first cycle after reset");

    test_full_redirect();
    test_fence_i();
    test_updq_stall();
    test_after_redirect();

    $display("cycle %0d: random traffic for %0d cycles", cycle, cycles);
    reset_cycles(2);
    run_random(cycles);
    drain();

    // Every listed case must have been reached
    check(n_full > 0, "reached a full FTQ");
    check(n_restart_wait > 0, "reached a restart that waits");
    check(n_restart_proceed >= 2, "restarts proceeded in the full-FTQ test");
    check(n_updq_full > 0, "reached a full update queue");
    check(n_alloc_block > 0, "reached allocation held by the update queue reservation");
    check(n_flush_cmt > 0, "reached a flush with commit records");
    check(n_redirect_cmt > 0, "reached a redirect with commit records");
    check(n_override > 0, "reached an override");
    check(n_wrap > 0, "reached pointer wrap-around");
    check(n_reset_traffic > 0, "reached a reset in traffic");
    check(n_first_access > 0, "reached an access in the first cycle after reset");
    check(n_held_restart == 8, "restarts in the cycle after a redirect");
    check(n_held_commit == 4, "commit records in the cycle after their redirect");
    finish_run();
  end

endmodule

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
