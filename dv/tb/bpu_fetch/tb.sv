// Prediction pipeline and fetch control smoke test

`include "af_defines.vh"

module tb;

  parameter int DUAL_TAKEN_EN = 1;
  parameter int UOP_CACHE_EN = 1;
  parameter int RANDOM_CYCLES = 20000;

  localparam int P = `AF_PC_W;
  localparam int PTR_W = `AF_FTQ_PTR_W;
  localparam int HIST_W = `AF_HIST_W;
  localparam int RAS_W = `AF_RAS_CKPT_W;
  localparam int DEPTH = `AF_FTQ_DEPTH;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [P-1:0] reset_pc;

  // Restart bus
  logic rs_valid;
  logic rs_flush;
  logic [4:0] rs_ftq_idx;
  logic [3:0] rs_pc_off;
  logic [2:0] rs_hw_len;
  logic [2:0] rs_kind;
  logic rs_taken;
  logic [P-1:0] rs_target;
  logic [1:0] rs_priv;
  logic ctrl_dual_dis;
  logic ctrl_uc_dis;

  // BPU and FTQ
  wire [1:0] bpu_wr_valid;
  wire [2*P-1:0] bpu_wr_start_pc;
  wire [2*4-1:0] bpu_wr_end_off;
  wire [1:0] bpu_wr_taken;
  wire [2*3-1:0] bpu_wr_kind;
  wire [2*P-1:0] bpu_wr_target;
  wire [2*`AF_META_W-1:0] bpu_wr_meta;
  wire [2*HIST_W-1:0] bpu_wr_hist;
  wire [2*RAS_W-1:0] bpu_wr_ras;
  wire [1:0] bpu_verify;
  wire [1:0] bpu_verify_quiet;
  wire bpu_walk;
  wire bpu_ovr_valid;
  wire [PTR_W-1:0] bpu_ovr_idx;
  wire [3:0] bpu_ovr_end_off;
  wire bpu_ovr_taken;
  wire [2:0] bpu_ovr_kind;
  wire [P-1:0] bpu_ovr_target;
  wire [`AF_META_W-1:0] bpu_ovr_meta;
  logic [PTR_W-1:0] ftq_tail;
  logic ftq_alloc_ok;
  logic ftq_restart_ok;
  logic [P-1:0] ftq_rs_start_pc;
  logic [HIST_W-1:0] ftq_rs_hist;
  logic [RAS_W-1:0] ftq_rs_ras;
  logic [1:0] ftq_upd_valid;
  logic [2*`AF_UPD_W-1:0] ftq_upd_rec;
  wire [1:0] bpu_upd_take;
  logic [1:0] upd_skip;

  // FTQ to fetch
  logic [1:0] ftq_fetch_valid;
  logic [PTR_W-1:0] ftq_fetch_idx;
  logic [2*P-1:0] ftq_fetch_start_pc;
  logic [2*4-1:0] ftq_fetch_end_off;
  wire [1:0] fetch_ftq_take;

  // Fetch to the instruction cache
  wire fetch_ic_valid;
  logic ic_fetch_ready;
  wire [P-1:0] fetch_ic_pc;
  wire [3:0] fetch_ic_start_off;
  wire [3:0] fetch_ic_end_off;
  wire [PTR_W-1:0] fetch_ic_ftq_idx;
  wire fetch_ic_tail;
  wire fetch_ic_first;

  // Micro-op cache lookups
  wire [1:0] fetch_uc_valid;
  logic uc_fetch_ready;
  wire [2*P-1:0] fetch_uc_pc;
  wire [2*4-1:0] fetch_uc_end_off;
  wire [2*PTR_W-1:0] fetch_uc_ftq_idx;
  wire fetch_uc_first;
  logic [1:0] uc_fetch_hit;
  logic [1:0] uc_fetch_spill;
  wire fetch_ic_kill;
  wire [3:0] fetch_first_end_off;
  wire [1:0] cur_priv;

  af_bpu #(
      .DUAL_TAKEN_EN(DUAL_TAKEN_EN)
  ) u_bpu (
      .clk            (clk),
      .rst_n          (rst_n),
      .reset_pc       (reset_pc),
      .rs_valid       (rs_valid),
      .rs_flush       (rs_flush),
      .rs_pc_off      (rs_pc_off),
      .rs_hw_len      (rs_hw_len),
      .rs_kind        (rs_kind),
      .rs_taken       (rs_taken),
      .rs_target      (rs_target),
      .ctrl_dual_dis  (ctrl_dual_dis),
      // The testbench drives the restart bus itself, also during the walk
      .flush_valid    (1'b0),
      .flush_target   ('0),
      .flush_priv     ('0),
      .boot_rs_valid  (),
      .boot_rs_target (),
      .boot_rs_priv   (),
      .ftq_tail       (ftq_tail),
      .ftq_alloc_ok   (ftq_alloc_ok),
      .ftq_restart_ok (ftq_restart_ok),
      .ftq_rs_start_pc(ftq_rs_start_pc),
      .ftq_rs_hist    (ftq_rs_hist),
      .ftq_rs_ras     (ftq_rs_ras),
      .bpu_wr_valid   (bpu_wr_valid),
      .bpu_wr_start_pc(bpu_wr_start_pc),
      .bpu_wr_end_off (bpu_wr_end_off),
      .bpu_wr_taken   (bpu_wr_taken),
      .bpu_wr_kind    (bpu_wr_kind),
      .bpu_wr_target  (bpu_wr_target),
      .bpu_wr_meta    (bpu_wr_meta),
      .bpu_wr_hist    (bpu_wr_hist),
      .bpu_wr_ras     (bpu_wr_ras),
      .bpu_verify     (bpu_verify),
      .bpu_verify_quiet(bpu_verify_quiet),
      .bpu_walk       (bpu_walk),
      .bpu_ovr_valid  (bpu_ovr_valid),
      .bpu_ovr_idx    (bpu_ovr_idx),
      .bpu_ovr_end_off(bpu_ovr_end_off),
      .bpu_ovr_taken  (bpu_ovr_taken),
      .bpu_ovr_kind   (bpu_ovr_kind),
      .bpu_ovr_target (bpu_ovr_target),
      .bpu_ovr_meta   (bpu_ovr_meta),
      .ftq_upd_valid  (ftq_upd_valid),
      .ftq_upd_skip   (upd_skip),
      .ftq_upd_rec    (ftq_upd_rec),
      .bpu_upd_take   (bpu_upd_take)
  );

  af_fetch #(
      .UOP_CACHE_EN(UOP_CACHE_EN)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .rs_valid          (rs_valid),
      .rs_flush          (rs_flush),
      .rs_target         (rs_target),
      .rs_priv           (rs_priv),
      .ctrl_uc_dis       (ctrl_uc_dis),
      .ftq_tail          (ftq_tail),
      .ftq_restart_ok    (ftq_restart_ok),
      .ftq_fetch_valid   (ftq_fetch_valid),
      .ftq_fetch_idx     (ftq_fetch_idx),
      .ftq_fetch_start_pc(ftq_fetch_start_pc),
      .ftq_fetch_end_off (ftq_fetch_end_off),
      .fetch_ftq_take    (fetch_ftq_take),
      .bpu_wr_end_off    (bpu_wr_end_off),
      .bpu_ovr_valid     (bpu_ovr_valid),
      .bpu_ovr_idx       (bpu_ovr_idx),
      .bpu_ovr_end_off   (bpu_ovr_end_off),
      .fetch_uc_valid    (fetch_uc_valid),
      .uc_fetch_ready    (uc_fetch_ready),
      .fetch_uc_pc       (fetch_uc_pc),
      .fetch_uc_end_off  (fetch_uc_end_off),
      .fetch_uc_ftq_idx  (fetch_uc_ftq_idx),
      .fetch_uc_first    (fetch_uc_first),
      .uc_fetch_hit      (uc_fetch_hit),
      .uc_fetch_spill    (uc_fetch_spill),
      .fetch_ic_kill     (fetch_ic_kill),
      .fetch_first_end_off(fetch_first_end_off),
      .fetch_ic_valid    (fetch_ic_valid),
      .ic_fetch_ready    (ic_fetch_ready),
      .fetch_ic_pc       (fetch_ic_pc),
      .fetch_ic_start_off(fetch_ic_start_off),
      .fetch_ic_end_off  (fetch_ic_end_off),
      .fetch_ic_ftq_idx  (fetch_ic_ftq_idx),
      .fetch_ic_tail     (fetch_ic_tail),
      .fetch_ic_first    (fetch_ic_first),
      .cur_priv          (cur_priv)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Path history hash and shift
  function automatic logic [HIST_W-1:0] hist_taken(input logic [HIST_W-1:0] h,
                                                   input logic [P-1:0] pc);
    logic [1:0] x = 2'b00;
    for (int k = 0; k <= 18; k++) x ^= pc[2*k+1+:2];
    return {h[HIST_W-3:0], x};
  endfunction

  function automatic logic [P-1:0] next_block(input logic [P-1:0] pc);
    return {pc[P-1:5] + 1'b1, 5'b00000};
  endfunction

  // FTQ model
  logic [P-1:0] q_start[DEPTH];
  logic [3:0] q_end[DEPTH];
  logic [HIST_W-1:0] q_hist[DEPTH];
  logic [RAS_W-1:0] q_ras[DEPTH];
  logic [PTR_W-1:0] q_head;
  logic [PTR_W-1:0] q_verified;
  logic [PTR_W-1:0] q_fetch;
  logic [PTR_W-1:0] q_fetched;
  logic [PTR_W-1:0] rs_ptr;
  logic room_stall;
  logic fetch_uc_first_cycle;
  logic first_write_due;
  logic [1:0] hit_done;
  logic [PTR_W-1:0] hit_done_idx[2];
  logic done_ptr[2*DEPTH];
  int stall_pct;
  int commit_pct;
  int ready_pct;
  int jumble_pct;
  bit pair_mode;

  function automatic int live(input logic [PTR_W-1:0] a, input logic [PTR_W-1:0] b);
    return int'(PTR_W'(a - b));
  endfunction

  always_comb begin
    int free;
    free = DEPTH - live(ftq_tail, q_head);
    ftq_alloc_ok = free >= 4 && !room_stall && !bpu_walk;
    ftq_restart_ok = free >= 2 && !room_stall && !bpu_walk;
    // The fetch pointer runs one past the verified pointer after a restart
    ftq_fetch_valid[0] = live(q_verified, q_fetch) inside {[1 : DEPTH]};
    ftq_fetch_valid[1] = live(q_verified, q_fetch) inside {[2 : DEPTH]};
    ftq_fetch_idx = q_fetch;
    ftq_fetch_start_pc = {q_start[5'(q_fetch+1)], q_start[5'(q_fetch)]};
    ftq_fetch_end_off = {q_end[5'(q_fetch+1)], q_end[5'(q_fetch)]};
    ftq_rs_start_pc = q_start[rs_ftq_idx];
    ftq_rs_hist = q_hist[rs_ftq_idx];
    ftq_rs_ras = q_ras[rs_ftq_idx];
  end

  // Store the entries as P1 wrote them, P1's pair of an override's cycle
  // after the overridden entry
  logic [PTR_W-1:0] wr_base;
  logic [P-1:0] w_start[DEPTH];
  always_comb wr_base = bpu_ovr_valid ? bpu_ovr_idx + 1'b1 : ftq_tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      ftq_tail <= '0;
      q_head <= '0;
      q_verified <= '0;
      q_fetch <= '0;
      q_fetched <= '0;
      first_write_due <= 1'b1;
      for (int i = 0; i < 2 * DEPTH; i++) done_ptr[i] = 1'b0;
    end else if (rs_valid) begin
      first_write_due <= 1'b1;
      for (int i = 0; i < 2 * DEPTH; i++) done_ptr[i] = 1'b0;
      if (rs_flush) begin
        ftq_tail <= rs_ptr;
        q_verified <= rs_ptr;
        q_fetch <= rs_ptr + 1'b1;
        q_fetched <= rs_ptr;
      end else begin
        ftq_tail <= rs_ptr + 1'b1;
        q_verified <= rs_ptr + 1'b1;
        q_fetch <= rs_ptr + PTR_W'(2);
        q_fetched <= rs_ptr + 1'b1;
        q_end[rs_ftq_idx] <= rs_pc_off;
      end
    end else begin
      // A replaced entry keeps the range that fetch control was given
      if (bpu_ovr_valid && q_start[5'(bpu_ovr_idx)] == w_start[5'(bpu_ovr_idx)])
        q_end[5'(bpu_ovr_idx)] <= bpu_ovr_end_off;
      for (int e = 0; e < 2; e++) begin
        if (bpu_wr_valid[e]) begin
          // Some entries are replaced by a taken-branch target with a random end,
          // so that fetch control also sees non-sequential entries.
          // Fetch control starts the first entry after a restart from the
          // restart bus, so that entry is never replaced
          if ($urandom_range(99) < jumble_pct && !(e == 0 && (fetch_uc_first_cycle || first_write_due))) begin
            logic [P-1:0] pc;
            pc = rand_pc();
            // Taken exits in blocks of alternating parity, which are looked
            // up in pairs
            if (pair_mode) begin
              pc[5] = wr_base[0] ^ e[0];
              if (pc[4:1] == 4'd15) pc[4:1] = 4'd14;
            end
            q_start[5'(wr_base+e)] <= pc;
            q_end[5'(wr_base+e)]   <= ($urandom_range(1) && !pair_mode) ? 4'd15 :
                                       4'($urandom_range(pc[4:1], pair_mode ? 14 : 15));
          end else begin
            q_start[5'(wr_base+e)] <= bpu_wr_start_pc[e*P+:P];
            q_end[5'(wr_base+e)]   <= bpu_wr_end_off[e*4+:4];
          end
          w_start[5'(wr_base+e)] <= bpu_wr_start_pc[e*P+:P];
          q_hist[5'(wr_base+e)] <= bpu_wr_hist[e*HIST_W+:HIST_W];
          q_ras[5'(wr_base+e)]  <= bpu_wr_ras[e*RAS_W+:RAS_W];
        end
      end
      ftq_tail <= wr_base + PTR_W'(bpu_wr_valid[0]) + PTR_W'(bpu_wr_valid[1]);
      if (bpu_wr_valid[0]) first_write_due <= 1'b0;
      q_verified <= bpu_ovr_valid ? wr_base : q_verified + PTR_W'(bpu_verify);
      q_fetch <= q_fetch + PTR_W'(fetch_ftq_take);
      // An entry is fetched once it is accessed or hits, and every older one is
      begin
        logic [PTR_W-1:0] fetched;
        fetched = q_fetched;
        if (fetch_ic_valid && ic_fetch_ready && !fetch_ic_tail) done_ptr[fetch_ic_ftq_idx] = 1'b1;
        for (int e = 0; e < 2; e++) if (hit_done[e]) done_ptr[hit_done_idx[e]] = 1'b1;
        for (int n = 0; n < 4; n++) begin
          if (done_ptr[fetched]) begin
            done_ptr[fetched] = 1'b0;
            fetched = fetched + 1'b1;
          end
        end
        q_fetched <= fetched;
      end
      // Commit up to two fetched entries
      if (live(q_fetched, q_head) >= 2 && $urandom_range(99) < commit_pct)
        q_head <= q_head + PTR_W'(2);
      else if (live(q_fetched, q_head) >= 1 && $urandom_range(99) < commit_pct)
        q_head <= q_head + 1'b1;
    end
  end

  // Instruction cache ready, forced high in cycle 1 of a restart
  logic rs_last;
  logic ready_draw;
  always @(posedge clk) rs_last <= rst_n && rs_valid;
  always_comb ic_fetch_ready = rs_last || ready_draw;
  always @(posedge clk) ready_draw <= $urandom_range(99) < ready_pct;
  always @(posedge clk) room_stall <= $urandom_range(99) < stall_pct;

  // Micro-op cache model. It takes lookups at random, and always the first of
  // a restart, and answers in the next cycle with random hits. Outside result
  // cycles it drives noise, which fetch control must ignore.
  int uc_ready_pct;
  int hit_pct;
  logic uc_ready_draw;
  logic [1:0] res_taken;
  logic [1:0] res_hit;
  logic res_first;
  logic kill_due;
  logic [PTR_W-1:0] res_idx[2];
  // Path records by pointer, so that a slot reused after a hit keeps them
  logic q_looked[2*DEPTH];
  logic q_hit[2*DEPTH];
  logic q_spill[2*DEPTH];
  logic [P-1:0] q_key[2*DEPTH];
  int lookups;
  int uc_hits;
  int kills;

  int uc_on_cycles;
  logic q_dis[2*DEPTH];

  always_comb fetch_uc_first_cycle = fetch_uc_first;
  always @(posedge clk) uc_on_cycles <= ctrl_uc_dis ? 0 : uc_on_cycles + 1;

  // Entries in fetch while CTRL bit 0 is set may take the decode path
  // without a lookup
  always @(posedge clk) begin
    for (int e = 0; e < 2; e++) if (fetch_ftq_take > e) q_dis[PTR_W'(q_fetch + e)] <= ctrl_uc_dis;
    if (ctrl_uc_dis) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (live(PTR_W'(q_fetched + i), q_fetch) inside {[1 : DEPTH]}) q_dis[PTR_W'(q_fetched + i)] <= 1'b1;
      end
    end
  end
  always @(posedge clk) uc_ready_draw <= $urandom_range(99) < uc_ready_pct;
  always_comb uc_fetch_ready = fetch_uc_first || uc_ready_draw;

  function automatic logic [P-5-1:0] block_of(input logic [P-1:0] pc);
    return pc[P-1:5];
  endfunction

  // The entry before idx takes the decode path and ends at offset 15, and
  // idx starts in the next block
  function automatic logic after_decode_end(input logic [PTR_W-1:0] idx);
    logic [PTR_W-1:0] prev;
    prev = idx - 1'b1;
    return q_end[5'(prev)] == 4'd15 &&
        block_of(q_start[5'(idx)]) == block_of(q_start[5'(prev)]) + 1'b1 &&
        !(q_looked[prev] && q_hit[prev]);
  endfunction

  always @(posedge clk) begin
    logic [1:0] taken;
    logic [1:0] hit;
    logic [1:0] spill;
    logic [PTR_W-1:0] idx;
    logic [4:0] slot;
    logic [PTR_W-1:0] prev;
    logic [P-1:0] key;
    logic [P-1:0] want;
    logic seq;
    hit_done <= 2'b00;
    if (!rst_n) begin
      res_taken <= 2'b00;
      res_first <= 1'b0;
      kill_due <= 1'b0;
      uc_fetch_hit <= 2'b00;
      uc_fetch_spill <= 2'b00;
      for (int i = 0; i < 2 * DEPTH; i++) begin
        q_looked[i] = 1'b0;
        q_hit[i] = 1'b0;
      end
    end else begin
      // Record the results of the cycle that ends
      // The kill follows a first hit by one cycle, unless a restart came between
      if (fetch_ic_kill !== kill_due)
        fail("kill differs from a hit of the first lookup of a restart one cycle before");
      kill_due <= res_taken[0] && res_first && res_hit[0] && !rs_valid;
      if (fetch_ic_kill) kills <= kills + 1;
      for (int e = 0; e < 2; e++) begin
        if (res_taken[e]) begin
          q_hit[res_idx[e]] = res_hit[e];
          q_spill[res_idx[e]] = uc_fetch_spill[e];
          if ($test$plusargs("trace")) $display("%0d result %0d hit %0d spill %0d", cycle, res_idx[e], res_hit[e], uc_fetch_spill[e]);
          if (res_hit[e] && !rs_valid) begin
            hit_done[e] <= 1'b1;
            hit_done_idx[e] <= res_idx[e];
          end
        end
      end

      // A restart discards every entry after it
      if (rs_valid) begin
        for (int i = 0; i < DEPTH; i++) q_looked[PTR_W'((rs_flush ? rs_ptr : rs_ptr + 1'b1) + i)] = 1'b0;
      end

      // Entries written in this cycle are new
      for (int e = 0; e < 2; e++) begin
        if (bpu_wr_valid[e] && !rs_valid) begin
          q_looked[PTR_W'(wr_base+e)] = 1'b0;
          q_hit[PTR_W'(wr_base+e)] = 1'b0;
        end
      end

      // Check the lookups taken in this cycle
      taken = fetch_uc_valid & {2{uc_fetch_ready}};
      if (fetch_uc_valid[1] && !fetch_uc_valid[0]) fail("lookup 1 without lookup 0");
      if (fetch_uc_valid != 2'b00 && (ctrl_uc_dis || !UOP_CACHE_EN))
        fail("lookup with the micro-op cache off");
      for (int e = 0; e < 2; e++) begin
        if (!taken[e]) continue;
        lookups <= lookups + 1;
        idx = fetch_uc_ftq_idx[e*PTR_W+:PTR_W];
        slot = 5'(idx);
        prev = idx - 1'b1;
        key = fetch_uc_pc[e*P+:P];
        if (fetch_uc_first) begin
          if (e != 0 || key !== first_target || idx !== ftq_tail ||
              fetch_uc_end_off[3:0] !== bpu_wr_end_off[3:0])
            fail("first lookup of a restart wrong");
        end else begin
          if (q_looked[idx]) fail($sformatf("entry %0d looked up twice", idx));
          seq = q_end[5'(prev)] == 4'd15 &&
              block_of(q_start[slot]) == block_of(q_start[5'(prev)]) + 1'b1;
          if (e == 1 && seq) fail("entry looked up with its predecessor that may spill into it");
          if (after_decode_end(idx))
            fail($sformatf("entry %0d looked up after a decode-path end (prev looked %0d hit %0d)", idx,
                           q_looked[prev], q_hit[prev]));
          want = q_start[slot];
          if (seq && q_start[slot][4:1] == 4'd0 && q_looked[prev] && q_hit[prev] && q_spill[prev])
            want[4:0] = 5'b00010;
          if (key !== want || fetch_uc_end_off[e*4+:4] !== q_end[slot])
            fail($sformatf("lookup %h to %0d of entry %0d, expected %h to %0d", key,
                           fetch_uc_end_off[e*4+:4], idx, want, q_end[slot]));
        end
        q_looked[idx] = 1'b1;
        q_key[idx] = key;
        if ($test$plusargs("trace")) $display("%0d lookup %0d key %h first %0d", cycle, idx, key, fetch_uc_first);
        hit[e] = $urandom_range(99) < hit_pct;
        spill[e] = hit[e] && fetch_uc_end_off[e*4+:4] == 4'd15 && $urandom_range(1);
        if (hit[e]) uc_hits <= uc_hits + 1;
        res_idx[e] <= idx;
      end
      if (taken == 2'b00) begin
        hit = 2'($urandom);
        spill = 2'($urandom);
      end
      res_taken <= rs_valid ? 2'b00 : taken;
      res_first <= fetch_uc_first;
      res_hit <= hit & taken;
      uc_fetch_hit <= hit;
      uc_fetch_spill <= spill;
    end
  end

  // Program of blocks that the update records train. Every record of a block
  // describes the same exit, so an L0 hit on a block must predict that exit.
  // It holds more blocks than the L0, so that entries are replaced.
  localparam int PROG_BLOCKS = 80;
  localparam logic [P-6:0] PROG_BASE = (P - 5)'(39'h00_8000_0000 >> 5);

  logic prog_taken[PROG_BLOCKS];
  logic prog_writes[PROG_BLOCKS];
  logic [3:0] prog_off[PROG_BLOCKS];
  logic [2:0] prog_hw_len[PROG_BLOCKS];
  logic [2:0] prog_kind[PROG_BLOCKS];
  logic [P-1:0] prog_target[PROG_BLOCKS];

  function automatic logic [P-1:0] prog_pc(input int b, input logic [3:0] off);
    return {PROG_BASE + (P - 5)'(b), off, 1'b0};
  endfunction

  function automatic int prog_index(input logic [P-1:0] pc);
    logic [P-6:0] rel;
    rel = pc[P-1:5] - PROG_BASE;
    return rel < PROG_BLOCKS ? int'(rel) : -1;
  endfunction

  task automatic make_program();
    for (int b = 0; b < PROG_BLOCKS; b++) begin
      int pick;
      pick = $urandom_range(9);
      prog_hw_len[b] = 3'($urandom_range(1, 2));
      prog_kind[b] = 3'($urandom_range(1, 5));
      prog_target[b] =
          prog_pc($urandom_range(PROG_BLOCKS - 1), 4'($urandom_range(3) == 0 ? $urandom : 0));
      if (pick < 7) begin
        // Taken exit, at any offset, a 4-byte one at 15 straddling
        prog_taken[b] = 1'b1;
        prog_off[b]   = 4'($urandom);
      end else if (pick < 9) begin
        // Not taken, last instruction reaching the block end
        prog_taken[b] = 1'b0;
        prog_off[b]   = 4'(16 - prog_hw_len[b] + $urandom_range(prog_hw_len[b] - 1));
      end else begin
        // Not taken inside the block, which trains nothing
        prog_taken[b] = 1'b0;
        prog_off[b]   = 4'($urandom_range(12));
      end
      prog_writes[b] = prog_taken[b] || 5'(prog_off[b]) + 5'(prog_hw_len[b]) >= 5'd16;
    end
  endtask

  // Expected entry of a program block in the L0, from the training rule
  function automatic logic [3:0] prog_end(input int b);
    logic [4:0] last;
    last = 5'(prog_off[b]) + 5'(prog_hw_len[b]) - 5'd1;
    return prog_taken[b] ? (last > 5'd15 ? 4'd15 : last[3:0]) : 4'd15;
  endfunction

  // Update records, of program blocks only while train_on is set. The fields
  // that training does not read stay random.
  logic train_on;
  always @(posedge clk) begin
    int pick;
    logic [`AF_UPD_W-1:0] rec;
    pick = train_on ? $urandom_range(2) : 0;
    ftq_upd_valid <= pick == 0 ? 2'b00 : pick == 1 ? 2'b01 : 2'b11;
    for (int r = 0; r < 2; r++) begin
      int b;
      b = $urandom_range(PROG_BLOCKS - 1);
      for (int w = 0; w < `AF_UPD_W; w += 32) rec[w+:32] = $urandom;
      rec[`AF_UPD_START_PC] = prog_pc(b, 4'($urandom_range(prog_off[b])));
      rec[`AF_UPD_TAKEN] = prog_taken[b];
      rec[`AF_UPD_OFF] = prog_off[b];
      rec[`AF_UPD_HWLEN] = prog_hw_len[b];
      rec[`AF_UPD_KIND] = prog_kind[b];
      rec[`AF_UPD_TARGET] = prog_taken[b] ? prog_target[b] :
          prog_pc(b, prog_off[b]) + P'(2 * prog_hw_len[b]);
      ftq_upd_rec[r*`AF_UPD_W+:`AF_UPD_W] <= rec;
    end
  end

  // Records that the main tables skip: quiet, and resolved as predicted
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      logic [`AF_UPD_W-1:0] rec;
      logic [4:0] last;
      logic [3:0] end_off;
      rec = ftq_upd_rec[r*`AF_UPD_W+:`AF_UPD_W];
      last = 5'(rec[`AF_UPD_OFF]) + 5'(rec[`AF_UPD_HWLEN]) - 5'd1;
      end_off = last > 5'd15 ? 4'd15 : last[3:0];
      upd_skip[r] = rec[`AF_UPD_META] >> `AF_META_QUIET & 1'b1 &&
          rec[`AF_UPD_TAKEN] == rec[`AF_UPD_PRED_TAKEN] &&
          (!rec[`AF_UPD_TAKEN] || (rec[`AF_UPD_KIND] == rec[`AF_UPD_PRED_KIND] &&
           rec[`AF_UPD_TARGET] == rec[`AF_UPD_PRED_TARGET] && end_off == rec[`AF_UPD_END_OFF]));
    end
  end

  // Expected state
  logic [P-1:0] exp_start;
  logic [HIST_W-1:0] exp_hist;
  logic [RAS_W-1:0] exp_ras;
  logic exp_ras_known;
  logic [5:0] take_wait;
  int overrides;
  int first_overrides;
  logic [PTR_W-1:0] first_ptr;
  logic exp_ckpt;
  logic [1:0] exp_priv;
  logic [PTR_W-1:0] exp_idx;
  logic exp_first_due;
  int first_due_cycle;
  logic [P-1:0] first_target;
  logic last_end15;
  logic first_end_due;
  logic [3:0] first_end;
  logic [PTR_W-1:0] last_idx;
  logic [P-1:0] last_pc;
  int writes;
  int hits;
  int pairs;
  int accesses;
  int tails;
  int restarts;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_start <= reset_pc;
      exp_hist <= '0;
      exp_ras <= '0;
      exp_ras_known <= 1'b1;
      take_wait <= '0;
      exp_ckpt <= 1'b0;
      exp_priv <= `AF_PRIV_M;
      exp_idx <= '0;
      exp_first_due <= 1'b0;
      first_end_due <= 1'b0;
      last_end15 <= 1'b0;
    end else begin
      // Update take: a record that the main tables skip is always taken, one
      // that trains them waits for the trainer, and record 1 goes along only
      // when both are skipped. Whether the L0 lets record 1 go along depends
      // on its contents, which the bound checker follows.
      // No record is taken during the clear walk
      if (bpu_upd_take > 2'(ftq_upd_valid[0]) + 2'(ftq_upd_valid[1]) ||
          (bpu_walk && bpu_upd_take != 2'd0) ||
          (!bpu_walk && ftq_upd_valid[0] && upd_skip[0] && bpu_upd_take == 2'd0) ||
          (bpu_upd_take == 2'd2 && !(upd_skip[0] && upd_skip[1])))
        fail($sformatf("bpu_upd_take %0d for records %b skipped %b", bpu_upd_take, ftq_upd_valid,
                       upd_skip));
      take_wait <= (!bpu_walk && ftq_upd_valid[0] && bpu_upd_take == 2'd0) ? take_wait + 1'b1 : '0;
      if (take_wait > 6'd20) fail("a record waited more than 20 cycles for the trainer");

      // Privilege
      if (cur_priv !== exp_priv) fail($sformatf("cur_priv %0d, expected %0d", cur_priv, exp_priv));

      if (rs_valid) begin
        restarts  <= restarts + 1;
        exp_start <= rs_target;
        if (rs_flush) exp_priv <= rs_priv;
        if (exp_ckpt) begin
          exp_hist <= (!rs_flush && rs_taken) ? hist_taken(
              q_hist[rs_ftq_idx], {q_start[rs_ftq_idx][P-1:5], rs_pc_off, 1'b0}
          ) : q_hist[rs_ftq_idx];
          exp_ras <= q_ras[rs_ftq_idx];
          exp_ras_known <= rs_flush || !rs_taken ||
              !(rs_kind inside {`AF_KIND_CALL, `AF_KIND_RET});
        end
        exp_idx <= rs_flush ? rs_ptr : rs_ptr + 1'b1;
        first_ptr <= rs_flush ? rs_ptr : rs_ptr + 1'b1;
        exp_first_due <= 1'b1;
        first_due_cycle <= cycle + 1;
        first_target <= rs_target;
        last_end15 <= 1'b0;
        if (bpu_wr_valid != 2'b00) fail("write in a restart cycle");
      end else begin
        logic [P-1:0] s;
        logic [HIST_W-1:0] h;
        logic [RAS_W-1:0] r;
        logic rk;
        int ob;
        // BPU writes. An entry that missed in the L0 is a fall-through block. A
        // hit predicts the trained exit of its program block. A pair needs its
        // second block on the other parity or on the same block.
        if (bpu_wr_valid == 2'b10) fail("entry 1 written without entry 0");
        if ((DUAL_TAKEN_EN == 0 || ctrl_dual_dis) && bpu_wr_valid[1])
          fail("second entry written with the second port off");
        if (bpu_wr_valid == 2'b11 && bpu_wr_start_pc[P+5] == bpu_wr_start_pc[5] &&
            bpu_wr_start_pc[2*P-1:P+5] != bpu_wr_start_pc[P-1:5])
          fail("pair of two different blocks of equal parity");
        // An override restarts P1 at its target, with the overridden entry's
        // checkpoints after its new exit. A taken exit of a program block is
        // the one its records train.
        s = exp_start;
        h = exp_hist;
        r = exp_ras;
        rk = exp_ras_known;
        if (bpu_ovr_valid) begin
          if ($test$plusargs("trace"))
            $display("%0d override %0d end %0d taken %0d kind %0d target %h", cycle, bpu_ovr_idx,
                     bpu_ovr_end_off, bpu_ovr_taken, bpu_ovr_kind, bpu_ovr_target);
          ob = prog_index(w_start[5'(bpu_ovr_idx)]);
          overrides <= overrides + 1;
          if (bpu_ovr_idx == first_ptr) first_overrides <= first_overrides + 1;
          s = bpu_ovr_target;
          h = q_hist[5'(bpu_ovr_idx)];
          r = q_ras[5'(bpu_ovr_idx)];
          rk = !bpu_ovr_taken || !(bpu_ovr_kind inside {`AF_KIND_CALL, `AF_KIND_RET});
          if (bpu_ovr_taken) begin
            if (ob < 0) fail($sformatf("override to a taken exit in untrained block %h",
                                       w_start[5'(bpu_ovr_idx)]));
            else h = hist_taken(h, prog_pc(ob, prog_off[ob]));
          end
          // Only a conditional exit keeps the BTB target. A return takes the
          // stack top, and the indirect table, whose short tags alias across
          // blocks, may give a jump or call another trained target.
          if (bpu_ovr_taken && ob >= 0 && (bpu_ovr_kind !== prog_kind[ob] ||
              (prog_kind[ob] == `AF_KIND_COND && bpu_ovr_target !== prog_target[ob])))
            fail($sformatf("override of %h does not take its trained exit", w_start[5'(bpu_ovr_idx)]));
        end
        if (bpu_wr_valid[0]) begin
          exp_ckpt <= 1'b1;
          for (int e = 0; e < 2; e++) begin
            if (bpu_wr_valid[e]) begin
              logic [P-1:0] start;
              logic [3:0] end_off;
              logic taken;
              logic [2:0] kind;
              logic [P-1:0] target;
              logic hit;
              int b;
              start = bpu_wr_start_pc[e*P+:P];
              if ($test$plusargs("trace"))
                $display("%0d write %0d start %h end %0d taken %0d kind %0d target %h hist %h",
                         cycle, wr_base + e, start, bpu_wr_end_off[e*4+:4], bpu_wr_taken[e],
                         bpu_wr_kind[e*3+:3], bpu_wr_target[e*P+:P], bpu_wr_hist[e*HIST_W+:HIST_W]);
              end_off = bpu_wr_end_off[e*4+:4];
              taken = bpu_wr_taken[e];
              kind = bpu_wr_kind[e*3+:3];
              target = bpu_wr_target[e*P+:P];
              hit = bpu_wr_meta[e*`AF_META_W+`AF_META_L0_HIT];
              b = prog_index(start);
              if (start !== s) fail($sformatf("entry %0d start %h, expected %h", e, start, s));
              if (e == 1 && !hit) fail("second entry without an L0 hit");
              if (!hit) begin
                if (end_off !== 4'd15 || taken !== 1'b0 || kind !== `AF_KIND_NONE ||
                    target !== next_block(
                        s
                    ) || bpu_wr_meta[e*`AF_META_W+:`AF_META_W] !== '0)
                  fail($sformatf("entry %0d missed but is not a fall-through of %h", e, s));
              end else if (b < 0 || !prog_writes[b]) begin
                fail($sformatf("entry %0d hit on %h, which no record trains", e, s));
              end else begin
                // A return takes its target from the return stack. P2 also
                // writes the L0: a decision with no exit (a conditional exit
                // predicted not taken, or a start offset above the exit)
                // leaves a fall-through entry of the block, and a jump or
                // call may carry the indirect table's target.
                logic fall;
                logic any_target;
                fall = end_off === 4'd15 && taken === 1'b0 && kind === `AF_KIND_NONE &&
                    target === next_block(s);
                any_target = prog_taken[b] && prog_kind[b] != `AF_KIND_COND;
                if (!fall && (end_off !== prog_end(
                        b
                    ) || taken !== prog_taken[b] ||
                        kind !== (prog_taken[b] ? prog_kind[b] : `AF_KIND_NONE) ||
                        (!any_target &&
                         target !== (prog_taken[b] ? prog_target[b] : next_block(
                        s
                    )))))
                  fail($sformatf("entry %0d at %h does not predict its trained exit", e, s));
                if (!fall && s[4:1] > prog_end(b)) fail($sformatf("entry %0d hit beyond its end", e));
                if (bpu_wr_meta[e*`AF_META_W+:`AF_META_W] & ~32'h3ff)
                  fail("metadata beyond the L0 fields");
              end
              if (bpu_wr_hist[e*HIST_W+:HIST_W] !== h)
                fail($sformatf("entry %0d hist %h, expected %h", e, bpu_wr_hist[e*HIST_W+:HIST_W], h
                     ));
              // The return-stack position and write pointer pass through a
              // restore and every entry without a call or return. The top
              // moves also when a committed call frees the slot it names.
              if (rk && bpu_wr_ras[e*RAS_W+7+:RAS_W-7] !== r[RAS_W-1:7])
                fail($sformatf(
                     "entry %0d ras %h, expected %h", e, bpu_wr_ras[e*RAS_W+:RAS_W], r));
              if (taken && kind inside {`AF_KIND_CALL, `AF_KIND_RET}) rk = 1'b0;
              // A taken exit shifts in the hash of its own first halfword
              if (hit && taken) h = hist_taken(h, prog_pc(b, prog_off[b]));
              s = target;
              writes <= writes + 1;
              if (hit) hits <= hits + 1;
            end
          end
          if (bpu_wr_valid[1]) pairs <= pairs + 1;
        end
        exp_start <= s;
        exp_hist <= h;
        exp_ras <= r;
        exp_ras_known <= rk;

        // Step the expected entry past hits, which take no access
        begin
          logic [PTR_W-1:0] skipped;
          skipped = exp_idx;
          for (int n = 0; n < 4 && q_looked[skipped] && q_hit[skipped] &&
                          live(ftq_tail, skipped) inside {[1 : DEPTH]}; n++)
            skipped = skipped + 1'b1;
          exp_idx <= skipped;
        end

        // Fetch accesses
        if (first_end_due && fetch_first_end_off !== first_end)
          fail($sformatf("first end %0d, expected %0d", fetch_first_end_off, first_end));
        first_end_due <= 1'b0;
        if (exp_first_due && ftq_restart_ok) begin
          exp_first_due <= 1'b0;
          first_end_due <= 1'b1;
          first_end <= bpu_wr_end_off[3:0];
          if (!(fetch_ic_valid && fetch_ic_first && !fetch_ic_tail && fetch_ic_pc === first_target &&
                fetch_ic_ftq_idx === ftq_tail && fetch_ic_start_off === first_target[4:1] &&
                fetch_ic_end_off === 4'd15))
            fail("first access after the restart missing or wrong");
          if (cycle == first_due_cycle && !ic_fetch_ready)
            fail("instruction cache model not ready in cycle 1");
        end
        if (exp_first_due && !ftq_restart_ok && fetch_ic_valid)
          fail("access before the FTQ has room for the restart");

        // An access of the first entry in the cycle of its hit or of the kill
        // that follows is dropped by the kill, so it is not counted
        if (fetch_ic_valid && ic_fetch_ready &&
            !(fetch_ic_first && (fetch_ic_kill || (res_taken[0] && res_first && res_hit[0])))) begin
          if ($test$plusargs("trace")) $display("%0d access %0d pc %h end %0d tail %0d first %0d", cycle, fetch_ic_ftq_idx, fetch_ic_pc, fetch_ic_end_off, fetch_ic_tail, fetch_ic_first);
          accesses <= accesses + 1;
          if (fetch_ic_tail) begin
            tails <= tails + 1;
            if (!last_end15 || fetch_ic_ftq_idx !== last_idx || fetch_ic_pc !== next_block(
                    last_pc
                ) || fetch_ic_start_off !== 4'd0)
              fail("tail access not after a range ending at offset 15");
            last_end15 <= 1'b0;
          end else begin
            logic [PTR_W-1:0] want_idx;
            logic [P-1:0] want_pc;
            // Entries that hit take the micro-op cache path and get no access
            want_idx = exp_idx;
            if (!fetch_ic_first) begin
              for (int n = 0; n < 2 * DEPTH && q_looked[want_idx] && q_hit[want_idx] &&
                              live(ftq_tail, want_idx) inside {[1 : DEPTH]}; n++)
                want_idx = want_idx + 1'b1;
            end
            want_pc = q_looked[want_idx] ? q_key[want_idx] : q_start[5'(want_idx)];
            // The successor of a spilling hit starts at halfword 1 on either path
            if (!q_looked[want_idx] && q_start[5'(want_idx)][4:1] == 4'd0 &&
                q_end[5'(want_idx-1'b1)] == 4'd15 && q_looked[want_idx-1'b1] && q_hit[want_idx-1'b1] &&
                q_spill[want_idx-1'b1] &&
                block_of(q_start[5'(want_idx)]) == block_of(q_start[5'(want_idx-1'b1)]) + 1'b1)
              want_pc[4:0] = 5'b00010;
            if (fetch_ic_ftq_idx !== want_idx)
              fail($sformatf("access of entry %0d, expected %0d (looked %0d hit %0d)", fetch_ic_ftq_idx,
                             want_idx, q_looked[want_idx], q_hit[want_idx]));
            if (!fetch_ic_first &&
                (fetch_ic_pc !== want_pc || fetch_ic_end_off !== q_end[5'(fetch_ic_ftq_idx)]))
              fail($sformatf(
                   "access %h to %0d, expected %h to %0d",
                   fetch_ic_pc,
                   fetch_ic_end_off,
                   want_pc,
                   q_end[5'(fetch_ic_ftq_idx)]
                   ));
            if (!fetch_ic_first && UOP_CACHE_EN && uc_on_cycles > 2 && !q_dis[fetch_ic_ftq_idx] &&
                !q_looked[fetch_ic_ftq_idx] && !after_decode_end(fetch_ic_ftq_idx))
              fail($sformatf("entry %0d took the decode path without a lookup", fetch_ic_ftq_idx));
            if (last_end15 && fetch_ic_pc[P-1:5] !== last_pc[P-1:5] + 1'b1)
              fail("tail skipped before a non-sequential block");
            exp_idx <= fetch_ic_ftq_idx + 1'b1;
            last_end15 <= fetch_ic_end_off == 4'd15;
            last_idx <= fetch_ic_ftq_idx;
            last_pc <= fetch_ic_pc;
          end
        end
        if (fetch_ic_kill) last_end15 <= 1'b0;

        // An override that ends the last accessed entry below 15 leaves it
        // without a straddler, also for an access in the override's cycle
        if (bpu_ovr_valid && bpu_ovr_end_off != 4'd15) begin
          if (fetch_ic_valid && ic_fetch_ready && !fetch_ic_tail) begin
            if (fetch_ic_ftq_idx == bpu_ovr_idx) last_end15 <= 1'b0;
          end else if (last_idx == bpu_ovr_idx) begin
            last_end15 <= 1'b0;
          end
        end
      end
    end
  end

  // First access of a restart to offset 15 must be followed by its tail in cycle 2
  logic [1:0] rs_hold;
  logic [1:0] rst_hold;
  logic room_hold;
  logic [3:0] off_hold[2];

  always @(posedge clk) begin
    rs_hold <= {rs_hold[0], rs_valid};
    rst_hold <= {rst_hold[0], rst_n};
    room_hold <= ftq_restart_ok;
    off_hold[0] <= rs_target[4:1];
    off_hold[1] <= off_hold[0];
    if (rst_n && &rst_hold && rs_hold == 2'b10 && room_hold && off_hold[1] == 4'd15) begin
      if (!(fetch_ic_valid && fetch_ic_tail && fetch_ic_first))
        fail("tail of a restart to offset 15 not issued in cycle 2");
    end
  end

  // Stimulus
  task automatic idle_bus();
    rs_valid <= 1'b0;
    rs_flush <= 1'b0;
    rs_ftq_idx <= '0;
    rs_pc_off <= '0;
    rs_hw_len <= '0;
    rs_kind <= '0;
    rs_taken <= 1'b0;
    rs_target <= '0;
    rs_priv <= '0;
    rs_ptr <= '0;
  endtask

  function automatic logic [P-1:0] rand_pc();
    return P'({$urandom, $urandom}) & {{(P - 1) {1'b1}}, 1'b0};
  endfunction

  function automatic logic [1:0] rand_priv();
    case ($urandom_range(
        2
    ))
      0: return `AF_PRIV_U;
      1: return `AF_PRIV_S;
      default: return `AF_PRIV_M;
    endcase
  endfunction

  // Present a redirect or flush for a fetched entry
  task automatic restart(input bit flush, input logic [P-1:0] target, input logic taken);
    logic [PTR_W-1:0] k;
    int span;
    // Read the FTQ model after this edge's updates
    #1;
    span = live(q_fetched, q_head);
    k = (span > 0) ? q_head + PTR_W'($urandom_range(span - 1)) : q_head;
    rs_valid <= 1'b1;
    rs_flush <= flush;
    rs_ptr <= k;
    rs_ftq_idx <= k[4:0];
    rs_pc_off <= 4'($urandom);
    rs_hw_len <= 3'($urandom_range(1, 2));
    rs_kind <= 3'($urandom_range(5));
    rs_taken <= taken;
    rs_target <= target;
    rs_priv <= flush ? rand_priv() : 2'b00;
    @(posedge clk);
    idle_bus();
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    idle_bus();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  int steady_accesses;
  logic [3:0] offsets[3] = '{4'd0, 4'd7, 4'd15};

  initial begin
    bit ok;
    reset_pc = 39'h00_8000_0040;
    ctrl_dual_dis <= 1'b0;
    ctrl_uc_dis = 1'b0;
    uc_ready_pct = 100;
    hit_pct = 0;
    lookups = 0;
    uc_hits = 0;
    kills = 0;
    stall_pct = 0;
    commit_pct = 100;
    ready_pct = 100;
    jumble_pct = 0;
    pair_mode = 1'b0;
    writes = 0;
    hits = 0;
    pairs = 0;
    train_on = 1'b0;
    overrides = 0;
    first_overrides = 0;
    make_program();
    accesses = 0;
    tails = 0;
    restarts = 0;
    idle_bus();

    for (int i = 0; i < DEPTH; i++) begin
      q_start[i] = '0;
      q_end[i]   = '0;
      q_hist[i]  = '0;
      q_ras[i]   = '0;
    end

    $display("tb: DUAL_TAKEN_EN %0d, seed-driven random traffic", DUAL_TAKEN_EN);
    $display("tb: reset, fetch from reset_pc %h", reset_pc);
    do_reset(4);
    // The first write comes right after the 256 cycles of the clear walk
    for (int c = 0; c < 256; c++) begin
      #1;
      if (bpu_wr_valid !== 2'b00) fail($sformatf("write in cycle %0d of the clear walk", c));
      @(posedge clk);
    end
    #1;
    if (bpu_wr_valid[0] !== 1'b1 || bpu_wr_start_pc[P-1:0] !== reset_pc)
      fail("no write at reset_pc in the first cycle after the clear walk");
    wait_cycles(60);

    $display("tb: steady sequential fetch, one access per cycle");
    steady_accesses = accesses;
    wait_cycles(200);
    if (accesses - steady_accesses != 200)
      fail($sformatf("%0d accesses in 200 cycles, expected 200", accesses - steady_accesses));
    if (tails != 0) fail($sformatf("%0d tail accesses in sequential fetch", tails));

    $display("tb: taken-branch entries that miss the micro-op cache, one access per cycle");
    jumble_pct = 100;
    pair_mode = 1'b1;
    wait_cycles(60);
    steady_accesses = accesses;
    wait_cycles(200);
    $display("tb: %0d accesses in 200 cycles", accesses - steady_accesses);
    if (accesses - steady_accesses < 190)
      fail($sformatf("%0d accesses in 200 cycles of missing lookups, at least 190 expected",
                     accesses - steady_accesses));
    jumble_pct = 0;
    pair_mode = 1'b0;

    $display("tb: restarts to offsets 0, 7 and 15");
    foreach (offsets[i]) begin
      logic [P-1:0] t;
      t = rand_pc();
      t[4:1] = offsets[i];
      restart(1'b0, t, 1'b1);
      wait_cycles(30);
    end

    $display("tb: flush in the first cycle after reset");
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    rs_valid <= 1'b1;
    rs_flush <= 1'b1;
    rs_ptr <= '0;
    rs_ftq_idx <= '0;
    rs_target <= 39'h00_0000_101e;
    rs_priv <= `AF_PRIV_S;
    @(posedge clk);
    idle_bus();
    wait_cycles(40);

    $display("tb: single entry per cycle with ctrl_dual_dis");
    ctrl_dual_dis <= 1'b1;
    wait_cycles(50);
    restart(1'b1, rand_pc(), 1'b0);
    wait_cycles(50);
    ctrl_dual_dis <= 1'b0;

    $display("tb: train the L0 on a program of %0d blocks, then predict through it", PROG_BLOCKS);
    train_on = 1'b1;
    wait_cycles(300);
    restart(1'b0, prog_pc($urandom_range(PROG_BLOCKS - 1), 4'd0), 1'b1);
    wait_cycles(1000);
    $display("tb: %0d L0 hits and %0d pairs so far", hits, pairs);

    $display("tb: random traffic, %0d cycles", RANDOM_CYCLES);
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % 500 == 0) begin
        ready_pct  = $urandom_range(30, 100);
        commit_pct = $urandom_range(5, 100);
        stall_pct  = $urandom_range(0, 3) == 0 ? $urandom_range(0, 60) : 0;
        ctrl_dual_dis <= $urandom_range(3) == 0;
        jumble_pct = $urandom_range(1) ? 30 : 0;
        hit_pct    = $urandom_range(3) == 0 ? 0 : $urandom_range(20, 95);
        uc_ready_pct = $urandom_range(40, 100);
        ctrl_uc_dis = $urandom_range(7) == 0;
      end
      if (c % 5000 == 4999) begin
        $display("tb: reset in mid traffic at cycle %0d", cycle);
        do_reset($urandom_range(1, 4));
        if ($urandom_range(1) == 1) begin
          rs_valid <= 1'b1;
          rs_flush <= 1'b1;
          rs_ptr <= '0;
          rs_ftq_idx <= '0;
          rs_target <= rand_pc();
          rs_priv <= rand_priv();
          @(posedge clk);
          idle_bus();
        end
      end else if ($urandom_range(99) < 4) begin
        logic [P-1:0] t;
        t = $urandom_range(1) ? rand_pc() : prog_pc($urandom_range(PROG_BLOCKS - 1), 4'($urandom));
        if ($urandom_range(3) == 0) t[4:1] = 4'd15;
        restart($urandom_range(3) == 0, t, 1'($urandom));
      end else begin
        @(posedge clk);
      end
      if (c % 5000 == 0)
        $display(
            "tb: cycle %0d, %0d writes, %0d accesses, %0d tails, %0d restarts",
            cycle,
            writes,
            accesses,
            tails,
            restarts
        );
    end
    stall_pct  = 0;
    ready_pct  = 100;
    commit_pct = 100;
    wait_cycles(100);

    ok = errors == 0 && writes > 1000 && accesses > 1000 && tails > 10 && restarts > 100 &&
        hits > 1000 && (DUAL_TAKEN_EN == 0 || pairs > 100) && overrides > 20 && first_overrides > 3 &&
        (UOP_CACHE_EN == 0 || (uc_hits > 1000 && kills > 10));
    $display(
        "tb: %0d writes, %0d L0 hits, %0d pairs, %0d accesses, %0d tails, %0d restarts, %0d errors",
        writes, hits, pairs, accesses, tails, restarts, errors);
    $display("tb: %0d lookups, %0d micro-op cache hits, %0d first hits with kill", lookups, uc_hits,
             kills);
    $display("tb: %0d P2 overrides, %0d of the first entry after a restart", overrides,
             first_overrides);
    // Checker assertions report through $error and the exit status
    if (ok) $display("tb: testbench checks passed");
    else $fatal(1, "tb: testbench checks failed");
    $finish;
  end

endmodule
