// Return stack unit testbench

`include "af_defines.vh"

module tb_af_ras;

  import ras_model_pkg::*;

  localparam int R = `AF_RAS_CKPT_W;
  localparam int MAX_LIVE = 40;
  localparam int MAX_REPORTS = 10;

  // DUT ports
  logic            clk;
  logic            rst_n;
  logic [PC_W-1:0] ras_top;
  logic [PC_W-1:0] ras_second;
  logic [   R-1:0] ras_ckpt;
  logic            ras_p1_valid;
  logic [     3:0] ras_p1_op;
  logic [2*PC_W-1:0] ras_p1_addr;
  logic [   R-1:0] ras_ckpt1;
  logic            ras_fix_valid;
  logic [   R-1:0] ras_fix_ckpt;
  logic [     1:0] ras_fix_op;
  logic [PC_W-1:0] ras_fix_addr;
  logic [     3:0] ras_cmt_op;
  logic [2*PC_W-1:0] ras_cmt_addr;

  af_ras dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ras_top      (ras_top),
      .ras_second   (ras_second),
      .ras_ckpt     (ras_ckpt),
      .ras_p1_valid (ras_p1_valid),
      .ras_p1_op    (ras_p1_op),
      .ras_p1_addr  (ras_p1_addr),
      .ras_ckpt1    (ras_ckpt1),
      .ras_fix_valid(ras_fix_valid),
      .ras_fix_ckpt (ras_fix_ckpt),
      .ras_fix_op   (ras_fix_op),
      .ras_fix_addr (ras_fix_addr),
      .ras_cmt_op   (ras_cmt_op),
      .ras_cmt_addr (ras_cmt_addr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Outputs are known whenever the unit is out of reset
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({ras_top, ras_second, ras_ckpt}))
  else note_assert("ras_top, ras_second or ras_ckpt unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ras_p1_valid |-> !$isunknown(ras_ckpt1))
  else note_assert("ras_ckpt1 unknown with ras_p1_valid");

  // Speculative entries of the path, oldest first
  typedef struct {
    ckpt_t         ckpt;
    ras_op_t       op;
    bit [PC_W-1:0] addr;
  } entry_t;

  ras_model model;
  entry_t   path[$];
  int       seed;
  int       cycle;
  int       errors;
  int       passed;
  int       failed;
  int       known_hits;
  string    known[$];
  int       pushes;
  int       pops;
  int       restores;
  int       commits;
  int       depth;
  int       max_depth;

  // Stimulus of the current cycle
  bit            p1_valid;
  ras_op_t       p1_op       [2];
  bit [PC_W-1:0] p1_addr     [2];
  bit            fix_valid;
  ckpt_t         fix_ckpt;
  ras_op_t       fix_op;
  bit [PC_W-1:0] fix_addr;
  ras_op_t       cmt_op      [2];
  bit [PC_W-1:0] cmt_addr    [2];
  bit [PC_W-1:0] last_addr;
  bit            fix_before;

  function automatic void note_assert(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("  cycle %0d: assertion: %s", cycle, text);
  endfunction

  function automatic void mismatch(string what, logic [63:0] seen, logic [63:0] expected);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("  cycle %0d: %s is %h, expected %h", cycle, what, seen, expected);
    end
  endfunction

  function automatic bit [PC_W-1:0] new_addr();
    bit [PC_W-1:0] addr;
    addr      = {$urandom(), $urandom()};
    addr[0]   = 1'b0;
    last_addr = addr;
    return addr;
  endfunction

  function automatic void clear_inputs();
    p1_valid  = 1'b0;
    fix_valid = 1'b0;
    fix_ckpt  = '0;
    fix_op    = OP_NONE;
    fix_addr  = '0;
    for (int i = 0; i < 2; i++) begin
      p1_op[i]    = OP_NONE;
      p1_addr[i]  = '0;
      cmt_op[i]   = OP_NONE;
      cmt_addr[i] = '0;
    end
  endfunction

  function automatic void drive();
    ras_p1_valid  = p1_valid;
    ras_p1_op     = {p1_op[1], p1_op[0]};
    ras_p1_addr   = {p1_addr[1], p1_addr[0]};
    ras_fix_valid = fix_valid;
    ras_fix_ckpt  = fix_ckpt;
    ras_fix_op    = fix_op;
    ras_fix_addr  = fix_addr;
    ras_cmt_op    = {cmt_op[1], cmt_op[0]};
    ras_cmt_addr  = {cmt_addr[1], cmt_addr[0]};
  endfunction

  // Compare the outputs with the model before the clock edge
  function automatic void check_outputs();
    ckpt_t expected1;
    if (ras_top !== model.top_addr(model.state)) mismatch("ras_top", ras_top, model.top_addr(model.state));
    if (ras_second !== model.second_addr(model.state)) begin
      mismatch("ras_second", ras_second, model.second_addr(model.state));
    end
    if (ras_ckpt !== model.state) begin
      mismatch("ras_ckpt", ras_ckpt, model.state);
    end
    if (p1_valid) begin
      expected1 = model.apply(model.state, p1_op[0], p1_addr[0], 1'b0);
      if (ras_ckpt1 !== expected1) begin
        mismatch("ras_ckpt1", ras_ckpt1, expected1);
      end
    end
  endfunction

  function automatic void expect_addr(string what, logic [PC_W-1:0] seen, bit [PC_W-1:0] expected);
    if (seen !== expected) mismatch(what, seen, expected);
  endfunction

  // Stimulus planning, applied in the order commit, restore, P1
  function automatic void plan_commit(int count);
    for (int r = 0; r < count && path.size() > 0; r++) begin
      cmt_op[r]   = path[0].op;
      cmt_addr[r] = path[0].addr;
      if (path[0].op != OP_NONE) commits++;
      void'(path.pop_front());
    end
  endfunction

  // A redirect keeps entry k with its resolved operation, a flush drops it
  function automatic void plan_fix(int k, bit redirect, ras_op_t op, bit [PC_W-1:0] addr);
    fix_valid = 1'b1;
    fix_ckpt  = path[k].ckpt;
    fix_op    = redirect ? op : OP_NONE;
    fix_addr  = addr;
    if (redirect) begin
      path[k].op   = op;
      path[k].addr = addr;
      while (path.size() > k + 1) void'(path.pop_back());
    end else begin
      while (path.size() > k) void'(path.pop_back());
    end
    restores++;
  endfunction

  function automatic void plan_p1(int count, ras_op_t op0, bit [PC_W-1:0] addr0, ras_op_t op1,
                                  bit [PC_W-1:0] addr1);
    entry_t entry;

    // P1 compares all L0 blocks in the cycle after a restore, so it writes one entry
    if (fix_before && count > 1) count = 1;
    p1_valid   = 1'b1;
    p1_op[0]   = op0;
    p1_addr[0] = addr0;
    p1_op[1]   = count > 1 ? op1 : OP_NONE;
    p1_addr[1] = count > 1 ? addr1 : '0;
    if (fix_valid) return;
    entry.ckpt = model.state;
    entry.op   = op0;
    entry.addr = addr0;
    path.push_back(entry);
    if (count > 1) begin
      entry.ckpt = model.apply(model.state, op0, addr0, 1'b0);
      entry.op   = op1;
      entry.addr = addr1;
      path.push_back(entry);
    end
    for (int i = 0; i < count; i++) begin
      if (p1_op[i] == OP_PUSH) pushes++;
      if (p1_op[i] == OP_POP) pops++;
    end
  endfunction

  // One clock cycle with the planned stimulus
  task automatic step();
    drive();
    #1;
    if (rst_n) check_outputs();
    @(posedge clk);
    if (!rst_n) begin
      model.reset();
      path.delete();
      depth = 0;
    end else begin
      model.clock(p1_valid, p1_op, p1_addr, fix_valid, fix_ckpt, fix_op, fix_addr, cmt_op, cmt_addr);
      for (int r = 0; r < 2; r++) begin
        if (cmt_op[r] == OP_PUSH) depth++;
        if (cmt_op[r] == OP_POP && depth > 0) depth--;
      end
      if (depth > max_depth) max_depth = depth;
    end
    cycle++;
    fix_before = rst_n && fix_valid;
    #1;
    clear_inputs();
  endtask

  task automatic push1(bit [PC_W-1:0] addr);
    plan_p1(1, OP_PUSH, addr, OP_NONE, '0);
    step();
  endtask

  task automatic pop1();
    plan_p1(1, OP_POP, '0, OP_NONE, '0);
    step();
  endtask

  task automatic drain_commits();
    while (path.size() > 0) begin
      plan_commit(2);
      step();
    end
  endtask

  // Reset with random traffic held on the inputs
  task automatic reset_cycles(int count);
    rst_n = 1'b0;
    for (int i = 0; i < count; i++) begin
      random_inputs();
      step();
    end
    rst_n = 1'b1;
  endtask

  function automatic void random_inputs();
    p1_valid  = $urandom_range(1, 0);
    fix_valid = $urandom_range(1, 0);
    fix_ckpt  = 19'($urandom());
    fix_op    = ras_op_t'($urandom_range(2, 0));
    fix_addr  = new_addr();
    for (int i = 0; i < 2; i++) begin
      p1_op[i]    = ras_op_t'($urandom_range(2, 0));
      p1_addr[i]  = new_addr();
      cmt_op[i]   = ras_op_t'($urandom_range(2, 0));
      cmt_addr[i] = new_addr();
    end
  endfunction

  function automatic ras_op_t pick_op(int push_pct, int pop_pct);
    int roll;
    roll = $urandom_range(99, 0);
    if (roll < push_pct) return OP_PUSH;
    if (roll < push_pct + pop_pct) return OP_POP;
    return OP_NONE;
  endfunction

  // Random traffic: commits of the oldest entries, restores to any live entry, P1 pairs
  task automatic random_cycle(int push_pct, int pop_pct);
    int count;
    if (path.size() > 0 && $urandom_range(99, 0) < 45) plan_commit($urandom_range(2, 1));
    if (path.size() > 0 && $urandom_range(99, 0) < 6) begin
      plan_fix($urandom_range(path.size() - 1, 0), $urandom_range(3, 0) != 0, pick_op(40, 40), new_addr());
    end
    if ($urandom_range(99, 0) < 75 && path.size() + 2 <= MAX_LIVE) begin
      count = $urandom_range(2, 1);
      plan_p1(count, pick_op(push_pct, pop_pct), new_addr(), pick_op(push_pct, pop_pct), new_addr());
    end
    step();
  endtask

  task automatic random_traffic(int cycles, int reset_every);
    int push_pct;
    int pop_pct;
    for (int c = 0; c < cycles; c++) begin
      if (c % 200 == 0) begin
        case ($urandom_range(2, 0))
          0: begin push_pct = 35; pop_pct = 35; end
          1: begin push_pct = 60; pop_pct = 15; end
          default: begin push_pct = 15; pop_pct = 60; end
        endcase
      end
      if (reset_every > 0 && $urandom_range(reset_every - 1, 0) == 0) begin
        reset_cycles($urandom_range(3, 1));
      end
      random_cycle(push_pct, pop_pct);
    end
  endtask

  // Cases

  task automatic case_first_cycle();
    bit [PC_W-1:0] a;
    reset_cycles(2);
    a = new_addr();
    plan_p1(2, OP_PUSH, a, OP_POP, '0);
    plan_commit(0);
    cmt_op[0] = OP_POP;
    drive();
    #1;
    if (ras_ckpt !== '0) mismatch("ras_ckpt after reset", ras_ckpt, 0);
    expect_addr("ras_top after reset", ras_top, '0);
    expect_addr("ras_second after reset", ras_second, '0);
    step();
    expect_addr("ras_top after push and pop", ras_top, '0);
    a = new_addr();
    push1(a);
    expect_addr("ras_top after push", ras_top, a);
  endtask

  task automatic case_nested_restore();
    bit [PC_W-1:0] a, b, c, d, e, f, x;
    reset_cycles(1);
    a = new_addr(); b = new_addr(); c = new_addr(); d = new_addr(); e = new_addr(); f = new_addr();
    push1(a);
    push1(b);
    expect_addr("ras_top", ras_top, b);
    expect_addr("ras_second", ras_second, a);

    // Wrong path from entry 2 on
    plan_p1(2, OP_PUSH, c, OP_PUSH, d);
    step();
    expect_addr("ras_top wrong path", ras_top, d);
    expect_addr("ras_second wrong path", ras_second, c);
    plan_p1(2, OP_POP, '0, OP_POP, '0);
    step();
    expect_addr("ras_top after two returns", ras_top, b);
    plan_p1(2, OP_POP, '0, OP_PUSH, e);
    step();
    expect_addr("ras_top after return and call", ras_top, e);
    expect_addr("ras_second after return and call", ras_second, a);
    plan_p1(2, OP_PUSH, f, OP_POP, '0);
    step();
    plan_p1(1, OP_POP, '0, OP_NONE, '0);
    step();
    plan_p1(1, OP_POP, '0, OP_NONE, '0);
    step();

    // Entry 2 resolves as no call
    plan_commit(1);
    plan_fix(1, 1'b1, OP_NONE, '0);
    step();
    expect_addr("ras_top after restore", ras_top, b);
    expect_addr("ras_second after restore", ras_second, a);
    pop1();
    expect_addr("ras_top after pop", ras_top, a);
    pop1();
    expect_addr("ras_top after popping the last", ras_top, '0);

    // Restore to entry 1 again, now resolved as a call
    x = new_addr();
    plan_fix(1, 1'b1, OP_PUSH, x);
    step();
    expect_addr("ras_top after restore with call", ras_top, x);
    expect_addr("ras_second after restore with call", ras_second, b);
    drain_commits();
    expect_addr("ras_top after commit", ras_top, x);
    expect_addr("ras_second after commit", ras_second, b);
  endtask

  task automatic case_wrap();
    bit [PC_W-1:0] addr[33];
    bit [PC_W-1:0] deep[36];
    reset_cycles(1);

    // Pushes commit two cycles behind
    for (int i = 0; i < 33; i++) begin
      addr[i] = new_addr();
      if (path.size() > 2) plan_commit(1);
      push1(addr[i]);
      expect_addr("ras_top while pushing", ras_top, addr[i]);
    end
    drain_commits();
    expect_addr("ras_top after 33 commits", ras_top, addr[32]);
    for (int i = 1; i <= 32; i++) begin
      pop1();
      expect_addr("ras_top while popping", ras_top, i == 32 ? addr[32] : addr[32-i]);
    end

    // Speculative pushes deeper than the committed stack
    drain_commits();
    for (int i = 0; i < 36; i++) begin
      deep[i] = new_addr();
      push1(deep[i]);
    end
    expect_addr("ras_second with 36 live", ras_second, deep[34]);
    for (int i = 0; i < 35; i++) pop1();
    expect_addr("ras_top after 35 pops", ras_top, deep[0]);
    drain_commits();
  endtask

  task automatic case_pair();
    bit [PC_W-1:0] a, b, c;
    reset_cycles(1);
    a = new_addr(); b = new_addr(); c = new_addr();
    push1(a);

    // Call then return in one pair
    plan_p1(2, OP_PUSH, b, OP_POP, '0);
    step();
    expect_addr("ras_top after call and return", ras_top, a);

    // Return then call in one pair
    plan_p1(2, OP_POP, '0, OP_PUSH, c);
    step();
    expect_addr("ras_top after return and call", ras_top, c);
    expect_addr("ras_second after return and call", ras_second, '0);

    // Both records committed in one cycle
    plan_commit(2);
    step();
    plan_commit(2);
    step();
    plan_commit(2);
    plan_p1(2, OP_PUSH, b, OP_POP, '0);
    step();
    drain_commits();
    expect_addr("ras_top after commits", ras_top, c);
  endtask

  task automatic case_commit_interleave();
    bit [PC_W-1:0] a[8];
    reset_cycles(1);
    for (int i = 0; i < 8; i++) a[i] = new_addr();
    push1(a[0]);
    push1(a[1]);
    pop1();
    push1(a[2]);

    // Each cycle commits the oldest record while P1 pushes or pops
    for (int i = 3; i < 8; i++) begin
      plan_commit(1);
      plan_p1(1, (i % 2) ? OP_PUSH : OP_POP, a[i], OP_NONE, '0);
      step();
    end
    for (int i = 0; i < 40; i++) random_cycle(40, 40);
    drain_commits();
    for (int i = 0; i < 6; i++) pop1();
    drain_commits();
  endtask

  task automatic case_freed_top();
    bit [PC_W-1:0] a, b, c;
    reset_cycles(1);
    a = new_addr(); b = new_addr(); c = new_addr();
    push1(c);
    drain_commits();

    // Entry 0 calls, entry 1 and 2 follow; entry 1's top is entry 0's slot
    plan_p1(2, OP_PUSH, a, OP_NONE, '0);
    step();
    push1(b);
    plan_commit(1);
    step();

    // Restore to entry 1 after entry 0's slot was freed
    plan_fix(0, 1'b1, OP_NONE, '0);
    step();
    expect_addr("ras_top after restore to a freed top", ras_top, a);
    expect_addr("ras_second after restore to a freed top", ras_second, c);
    pop1();
    expect_addr("ras_top after pop", ras_top, c);

    // Restore in the cycle in which the top's slot is freed
    reset_cycles(1);
    plan_p1(2, OP_PUSH, a, OP_NONE, '0);
    step();
    push1(b);
    plan_commit(1);
    plan_fix(0, 1'b1, OP_NONE, '0);
    step();
    expect_addr("ras_top after restore as the top is freed", ras_top, a);
    push1(c);
    expect_addr("ras_second after push", ras_second, a);
    drain_commits();
  endtask

  // P1 operations in one cycle, then a restore in the next cycle or in the same one,
  // to the newest entry or an older one, as a redirect, a flush or an override
  task automatic restore_after_ops(bit same_cycle);
    ras_op_t ops[4][2];
    ops[0] = '{OP_PUSH, OP_NONE};
    ops[1] = '{OP_POP, OP_NONE};
    ops[2] = '{OP_PUSH, OP_POP};
    ops[3] = '{OP_POP, OP_PUSH};
    for (int v = 0; v < 4; v++) begin
      for (int target = 0; target < 3; target++) begin
        if (path.size() + 2 > MAX_LIVE) begin
          plan_commit(2);
          step();
          plan_commit(2);
          step();
        end
        if (!same_cycle) begin
          plan_p1(2, ops[v][0], new_addr(), ops[v][1], new_addr());
          step();
        end
        if (path.size() > 0) begin
          case (target)
            0: plan_fix(path.size() - 1, 1'b1, pick_op(40, 40), new_addr());
            1: plan_fix(path.size() - 1, 1'b0, OP_NONE, '0);
            default: plan_fix($urandom_range(path.size() - 1, 0), 1'b1, ops[v][0], new_addr());
          endcase
        end

        // The restore wins over P1's operations of its own cycle
        if (same_cycle) plan_p1(2, ops[v][0], new_addr(), ops[v][1], new_addr());
        step();
        plan_p1(1, OP_PUSH, new_addr(), OP_NONE, '0);
        step();
        plan_p1(2, OP_POP, '0, OP_POP, '0);
        step();
      end
    end
  endtask

  // Restores meeting P1's operations with the stack empty, then full
  task automatic case_restore_op();
    reset_cycles(1);
    restore_after_ops(1'b0);
    restore_after_ops(1'b1);
    drain_commits();

    // Committed stack full and wrapped, speculative pool at the live limit
    for (int i = 0; i < 34; i++) begin
      push1(new_addr());
      plan_commit(1);
      step();
    end
    drain_commits();
    while (path.size() + 2 <= MAX_LIVE) push1(new_addr());
    restore_after_ops(1'b0);
    restore_after_ops(1'b1);
    drain_commits();
  endtask

  // Three restores in consecutive cycles, each presented while the one before
  // is held: a redirect of the newest entry, a redirect of the entry after a
  // call, whose top is the call's slot, and a flush of that entry. With
  // free_top the call commits in the cycle of the second restore, which frees
  // that slot. With fill, calls after the pair bring the live entries to the
  // limit before the first restore.
  int chain_live;

  task automatic restore_chain(bit free_top, bit fill);
    bit [PC_W-1:0] a;
    ras_op_t ops[3];
    int after_call;
    ops = '{OP_PUSH, OP_POP, OP_NONE};
    for (int v = 0; v < 3; v++) begin
      if (free_top) drain_commits();
      while (path.size() + 4 > MAX_LIVE) begin
        plan_commit(2);
        step();
      end
      a = new_addr();
      push1(a);
      plan_p1(2, OP_NONE, '0, OP_PUSH, new_addr());
      step();
      after_call = path.size() - 2;
      while (fill && path.size() + 2 <= MAX_LIVE) push1(new_addr());
      if (path.size() > chain_live) chain_live = path.size();

      // Redirect of the newest entry, P1's pair in the same cycle dropped
      plan_fix(path.size() - 1, 1'b1, ops[v], new_addr());
      plan_p1(2, OP_POP, '0, OP_POP, '0);
      step();

      // Redirect of the entry after the call, the call committing with it
      if (free_top) begin
        plan_commit(1);
        after_call--;
      end
      plan_fix(after_call, 1'b1, ops[(v + 1) % 3], new_addr());
      plan_p1(1, OP_PUSH, new_addr(), OP_NONE, '0);
      step();

      // Flush of that entry while the redirect is held
      plan_fix(path.size() - 1, 1'b0, OP_NONE, '0);
      plan_p1(1, OP_POP, '0, OP_NONE, '0);
      step();
      expect_addr("ras_top after three restores", ras_top, a);

      // One entry in the held cycle, then pairs
      plan_p1(2, OP_PUSH, new_addr(), OP_POP, '0);
      step();
      expect_addr("ras_top after the held cycle's call", ras_top, last_addr);
      plan_p1(2, OP_POP, '0, OP_POP, '0);
      step();
    end
  endtask

  // Restore chains with the stack empty, then wrapped with the live entries
  // at the limit
  task automatic case_restore_chain();
    reset_cycles(1);
    restore_chain(1'b0, 1'b0);
    restore_chain(1'b1, 1'b0);
    drain_commits();
    for (int i = 0; i < 34; i++) begin
      push1(new_addr());
      plan_commit(1);
      step();
    end
    drain_commits();
    chain_live = 0;
    restore_chain(1'b0, 1'b1);
    drain_commits();
    restore_chain(1'b1, 1'b1);
    drain_commits();
    $display("  wrapped stack: up to %0d entries live at the first restore of a chain", chain_live);
  endtask

  task automatic case_reset_traffic();
    reset_cycles(1);
    for (int i = 0; i < 300; i++) random_cycle(45, 30);
    reset_cycles($urandom_range(3, 1));
    plan_p1(2, OP_PUSH, new_addr(), OP_PUSH, new_addr());
    cmt_op[0] = OP_POP;
    drive();
    #1;
    if (ras_ckpt !== '0) mismatch("ras_ckpt after reset", ras_ckpt, 0);
    expect_addr("ras_top after reset", ras_top, '0);
    step();
    expect_addr("ras_second after the first pair", ras_second, path[0].addr);
    for (int i = 0; i < 300; i++) random_cycle(35, 35);
  endtask

  task automatic case_random();
    reset_cycles(1);
    random_traffic(20000, 0);
    $display("  %0d pushes, %0d pops, %0d restores, %0d committed, committed depth up to %0d",
             pushes, pops, restores, commits, max_depth);
  endtask

  task automatic case_random_resets();
    reset_cycles(1);
    random_traffic(10000, 500);
  endtask

  task automatic run_case(string name);
    bit is_known;
    errors = 0;
    clear_inputs();
    case (name)
      "first_cycle":       case_first_cycle();
      "nested_restore":    case_nested_restore();
      "wrap":              case_wrap();
      "pair":              case_pair();
      "commit_interleave": case_commit_interleave();
      "freed_top":         case_freed_top();
      "restore_op":        case_restore_op();
      "restore_chain":     case_restore_chain();
      "reset_traffic":     case_reset_traffic();
      "random":            case_random();
      "random_resets":     case_random_resets();
      default:             $fatal(1, "unknown case %s", name);
    endcase
    is_known = 1'b0;
    foreach (known[i]) if (known[i] == name) is_known = 1'b1;
    if (errors == 0) begin
      $display("PASS %s (cycle %0d)", name, cycle);
      passed++;
    end else if (is_known) begin
      $display("KNOWN %s: %0d mismatches, listed as a known issue", name, errors);
      known_hits++;
    end else begin
      $display("FAIL %s: %0d mismatches", name, errors);
      failed++;
    end
  endtask

  initial begin
    string names[$];
    string list;
    int    start;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("known=%s", list)) begin
      start = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          if (i > start) known.push_back(list.substr(start, i - 1));
          start = i + 1;
        end
      end
    end
    model  = new();
    cycle  = 0;
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    clear_inputs();
    drive();
    $display("tb_af_ras: seed %0d", seed);
    names = '{"first_cycle", "nested_restore", "wrap", "pair", "commit_interleave", "freed_top",
              "restore_op", "restore_chain", "reset_traffic", "random", "random_resets"};
    foreach (names[i]) run_case(names[i]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_af_ras: %0d cases failed", failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #50_000_000;
    $display("FAIL watchdog at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_af_ras: watchdog");
  end

endmodule
