// Predecode unit test

`include "af_defines.vh"

module tb;

  parameter int ENTRIES = 3000;
  parameter int WATCHDOG = 2000;
  parameter int OVERRIDES = 800;

  localparam int LANES = `AF_DEC_LANES;
  localparam int PC_W = `AF_PC_W;
  localparam int PTR_W = `AF_FTQ_PTR_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rs_valid = 1'b0;
  logic bpu_ovr_valid = 1'b0;
  logic [PTR_W-1:0] bpu_ovr_idx = '0;
  logic [3:0] bpu_ovr_end_off = 4'd15;

  logic ic_pd_valid;
  logic pd_ic_ready;
  logic [255:0] ic_pd_data;
  logic [PC_W-1:0] ic_pd_pc;
  logic [3:0] ic_pd_start_off;
  logic [3:0] ic_pd_end_off;
  logic [PTR_W-1:0] ic_pd_ftq_idx;
  logic ic_pd_tail;
  logic ic_pd_first;
  logic [3:0] fetch_first_end_off = 4'd15;
  logic [1:0] ic_pd_fault;
  logic [2:0] ic_pd_way;
  logic ic_pd_evicted = 1'b0;
  logic ic_inv_valid = 1'b0;
  logic [5:0] ic_inv_set = '0;
  logic [2:0] ic_inv_way = '0;

  logic pd_dec_valid;
  logic dec_pd_ready;
  logic [LANES-1:0] pd_dec_inst_valid;
  logic [LANES*32-1:0] pd_dec_inst;
  logic [LANES*4-1:0] pd_dec_pc_off;
  logic [LANES-1:0] pd_dec_cross;
  logic [LANES*2-1:0] pd_dec_fault;
  logic [LANES-1:0] pd_dec_fault_hi;
  logic [PTR_W-1:0] pd_dec_ftq_idx;
  logic [PC_W-1:0] pd_dec_pc;
  logic pd_dec_done;
  logic pd_dec_entry_done;
  logic [2:0] pd_dec_way;
  logic pd_dec_first;
  logic pd_dec_evicted;

  af_predecode dut (.*);

  always #5 clk = ~clk;

  typedef struct {
    logic [15:0] hw[16];
    logic [PC_W-1:0] pc;
    int start_off;
    int end_off;
    int idx;
    bit tail;
    bit first;
    int fault;
    int serial;
  } access_t;

  typedef struct {
    int count;
    logic [31:0] inst[LANES];
    int pc_off[LANES];
    bit crosses[LANES];
    int fault[LANES];
    bit fault_hi[LANES];
    int idx;
    logic [PC_W-1:0] pc;
    bit done;
    bit entry_done;
    int serial;
  } group_t;

  access_t stimulus[$];
  group_t expected[$];
  logic [15:0] memory[logic [PC_W-1:0]][16];

  // Model state: the entry whose straddler waits for its second half
  bit open_valid;
  logic [15:0] open_half;
  int open_idx;
  logic [PC_W-1:0] open_pc;
  bit skip_valid;
  int skip_idx;
  logic [PC_W-1:0] skip_pc;

  int checked_groups;
  int errors;
  int restarts;

  // Generator state
  logic [PC_W-1:0] run_pc;
  int run_start;
  bit run_first;
  int first_end_off = 15;
  int next_idx;
  int base_idx;
  int access_count;
  int model_serial;
  int closed_owner;

  // Override state
  bit ovr_pending;
  bit have_taken;
  int last_taken_idx;
  int last_taken_serial;
  int trimmed_accesses;
  int ovr_count;
  int ovr_carry_dropped;
  int ovr_carry_kept;
  int ovr_carry_cut;
  int ovr_skip_dropped;
  int ovr_resume_dropped;
  int ovr_groups_dropped;
  int ovr_nothing_dropped;
  int held_withdrawn;

  function automatic bit younger(int p, int idx);
    int distance;
    distance = (p - idx + 64) % 64;
    return distance >= 1 && distance <= 32;
  endfunction

  // Fusion pair as the specification states it
  function automatic bit fusible(logic [31:0] head, logic [31:0] tail);
    logic [4:0] rd;
    bit lui;
    bit auipc;
    rd = head[11:7];
    lui = (head[1:0] == 2'b11 && head[6:0] == 7'h37) ||
        (head[1:0] == 2'b01 && head[15:13] == 3'b011 && rd != 5'd2 && {head[12], head[6:2]} != 0);
    auipc = head[1:0] == 2'b11 && head[6:0] == 7'h17;
    if (rd == 0 || !(lui || auipc)) return 0;
    if (lui) begin
      if (tail[1:0] == 2'b11)
        return tail[6:0] == 7'h13 && tail[14:12] == 0 && tail[11:7] == rd && tail[19:15] == rd;
      return tail[1:0] == 2'b01 && tail[15:13] == 3'b000 && tail[11:7] == rd;
    end
    if (tail[1:0] == 2'b11)
      return tail[6:0] == 7'h67 && tail[14:12] == 0 && tail[11:7] == rd && tail[19:15] == rd;
    return tail[1:0] == 2'b10 && tail[15:12] == 4'b1001 && tail[6:2] == 0 && tail[11:7] == 1 &&
        rd == 1;
  endfunction

  function automatic int weight(logic [31:0] raw);
    if (raw[1:0] == 2'b11) begin
      if (raw[6:0] == 7'h23 || raw[6:0] == 7'h27) return 2;
      if (raw[6:0] == 7'h2f && raw[31:27] != 5'b00010) return 2;
      return 1;
    end
    if ((raw[1:0] == 2'b00 || raw[1:0] == 2'b10) && raw[15:13] inside {3'b101, 3'b110, 3'b111})
      return 2;
    return 1;
  endfunction

  function automatic group_t empty_group(int idx, logic [PC_W-1:0] pc, bit done, bit entry_done);
    group_t g;
    g.count = 0;
    g.idx = idx;
    g.pc = pc;
    g.done = done;
    g.entry_done = entry_done;
    g.serial = model_serial;
    for (int k = 0; k < LANES; k++) begin
      g.inst[k] = 0;
      g.pc_off[k] = 0;
      g.crosses[k] = 0;
      g.fault[k] = 0;
      g.fault_hi[k] = 0;
    end
    return g;
  endfunction

  // Expected groups of one access, by a sequential scan
  task automatic model_access(access_t a);
    int scan;
    int starts[$];
    logic [31:0] words[$];
    int pos;
    bit carry;
    group_t g;

    model_serial = a.serial;
    closed_owner = -1;

    // A tail access of an entry without a straddler makes no group
    if (a.tail && !open_valid) return;

    scan = a.start_off;
    if (skip_valid && !a.tail && !open_valid) begin
      if (a.idx == skip_idx && a.pc[PC_W-1:5] == skip_pc[PC_W-1:5] && scan == 0) scan = 1;
      skip_valid = 0;
    end
    if (open_valid) begin
      closed_owner = open_idx;
      if (a.tail && a.idx == open_idx) begin
        g = empty_group(open_idx, open_pc, 1, 1);
        g.count = 1;
        g.inst[0] = a.fault ? 0 : {a.hw[0], open_half};
        g.pc_off[0] = 15;
        g.crosses[0] = 1;
        g.fault[0] = a.fault;
        g.fault_hi[0] = a.fault != 0;
        expected.push_back(g);
        skip_valid = 1;
        skip_idx = (open_idx + 1) % 64;
        skip_pc = a.pc;
        open_valid = 0;
        return;
      end
      g = empty_group(open_idx, open_pc, 0, 1);
      if (!a.tail && a.idx == ((open_idx + 1) % 64) && a.pc[PC_W-1:5] == open_pc[PC_W-1:5] + 1) begin
        g.count = 1;
        g.inst[0] = a.fault ? 0 : {a.hw[0], open_half};
        g.pc_off[0] = 15;
        g.crosses[0] = 1;
        g.fault[0] = a.fault;
        g.fault_hi[0] = a.fault != 0;
        scan = (a.start_off > 1) ? a.start_off : 1;
      end
      expected.push_back(g);
      open_valid = 0;
    end

    if (a.fault) begin
      g = empty_group(a.idx, a.pc, 1, 1);
      g.count = 1;
      g.pc_off[0] = a.start_off;
      g.fault[0] = a.fault;
      expected.push_back(g);
      return;
    end

    // Walk the instruction starts
    pos   = scan;
    carry = 0;
    while (pos <= a.end_off) begin
      if (a.hw[pos][1:0] == 2'b11) begin
        if (pos == 15) begin
          carry = 1;
          break;
        end
        starts.push_back(pos);
        words.push_back({a.hw[pos+1], a.hw[pos]});
        pos += 2;
      end else begin
        starts.push_back(pos);
        words.push_back({16'd0, a.hw[pos]});
        pos += 1;
      end
    end

    // Cut the instructions into groups
    do begin
      int uops;
      int n;
      uops = 0;
      n = 0;
      while (n < starts.size() && n < LANES && uops + weight(
          words[n]
      ) <= LANES) begin
        uops += weight(words[n]);
        n++;
      end
      if (n > 1 && n < starts.size() && fusible(words[n-1], words[n])) n--;
      g = empty_group(a.idx, a.pc, n == starts.size(), n == starts.size() && !carry);
      g.count = n;
      for (int k = 0; k < n; k++) begin
        g.inst[k]   = words[k];
        g.pc_off[k] = starts[k];
      end
      expected.push_back(g);
      for (int k = 0; k < n; k++) begin
        void'(starts.pop_front());
        void'(words.pop_front());
      end
    end while (starts.size() != 0);

    if (carry) begin
      open_valid = 1;
      open_half = a.hw[15];
      open_idx = a.idx;
      open_pc = a.pc;
    end
  endtask

  // Instruction mix with pairs, stores, AMOs and 32-bit words at odd offsets
  function automatic void fill_block(logic [PC_W-1:0] block_pc);
    logic [15:0] hw[16];
    int pos;
    pos = 0;
    while (pos < 16) begin
      int pick;
      logic [31:0] word;
      logic [4:0] rd;
      int len;
      pick = $urandom_range(0, 11);
      rd   = 5'($urandom_range(1, 31));
      len  = 2;
      case (pick)
        0, 1, 2: begin
          word = {16'd0, 16'($urandom)};
          if (word[1:0] == 2'b11) word[1:0] = 2'b01;
          len = 1;
        end
        3, 4: word = {$urandom} | 32'h3;
        5:
        word = {
          7'($urandom), 5'($urandom), 5'($urandom), 3'($urandom_range(0, 3)), 5'($urandom), 7'h23
        };
        6: word = {5'($urandom), 2'($urandom), 5'($urandom), 5'($urandom), 3'b010, rd, 7'h2f};
        7: word = {20'($urandom), rd, 7'h37};
        8: word = {12'($urandom), rd, 3'b000, rd, 7'h13};
        9: word = {20'($urandom), rd, 7'h17};
        10: word = {12'($urandom), rd, 3'b000, rd, 7'h67};
        default: begin
          if (rd == 2) rd = 3;
          word = $urandom_range(0, 1) ?
              {16'd0, 3'b011, 1'b1, rd, 5'h1f, 2'b01} : {16'd0, 3'b000, 1'b0, rd, 5'h04, 2'b01};
          len = 1;
        end
      endcase
      hw[pos] = word[15:0];
      if (len == 2 && pos < 15) hw[pos+1] = word[31:16];
      pos += len;
    end
    memory[block_pc] = hw;
  endfunction

  function automatic access_t make_access(logic [PC_W-1:0] block_pc, int start_off, int end_off,
                                          int idx, bit tail, bit first);
    access_t a;
    if (!memory.exists(block_pc)) fill_block(block_pc);
    a.hw = memory[block_pc];
    a.pc = block_pc | (PC_W'(start_off) << 1);
    a.start_off = start_off;
    a.end_off = end_off;
    a.idx = idx;
    a.tail = tail;
    a.first = first;
    a.fault = ($urandom_range(0, 39) == 0) ? $urandom_range(2, 3) : 0;
    if (a.fault) for (int k = 0; k < 16; k++) a.hw[k] = 0;
    a.serial = access_count;
    access_count++;
    return a;
  endfunction

  // Start a run at a random block
  task automatic start_run(bit first);
    run_pc = {$urandom, $urandom} & ~PC_W'(31) & ((PC_W'(1) << 20) - 1);
    run_start = $urandom_range(0, 15);
    run_first = first;
  endtask

  // Add one entry with its tail access or sequential successor
  task automatic add_entry();
    int end_off;
    access_t a;
    end_off = ($urandom_range(0, 2) == 0) ? $urandom_range(run_start, 15) : 15;
    a = make_access(run_pc, run_start, end_off, next_idx, 0, run_first);
    stimulus.push_back(a);

    // Fetch issues the first entry's access with end 15 and gives predecode
    // the real end apart, so a first entry that ends early may still get a
    // tail access, which then carries nothing
    if (run_first) first_end_off = end_off;
    if (run_first && end_off != 15 && $urandom_range(0, 1) == 0) begin
      stimulus.push_back(make_access(run_pc + 32, 0, 0, next_idx, 1, 1));
    end

    if (end_off == 15 && $urandom_range(0, 2) != 0) begin
      run_pc = run_pc + 32;
      run_start = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 15) : 0;
    end else begin
      if (end_off == 15) begin
        a = make_access(run_pc + 32, 0, 0, next_idx, 1, run_first);
        stimulus.push_back(a);
      end
      // A tail access may also precede the sequential successor
      if (end_off == 15 && $urandom_range(0, 1) == 0) begin
        run_pc = run_pc + 32;
        run_start = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 15) : 0;
      end else begin
        run_pc = {$urandom, $urandom} & ~PC_W'(31) & ((PC_W'(1) << 20) - 1);
        run_start = $urandom_range(0, 15);
      end
    end
    run_first = 0;
    next_idx = (next_idx + 1) % 64;
  endtask

  task automatic make_run(int entries);
    start_run(1);
    repeat (entries) add_entry();
  endtask

  // Drive the instruction cache side
  int valid_percent;
  int ready_percent;

  bit offered;
  bit head_modeled;
  int head_closed_owner;
  int withdraw_serial;

  bit directed = 0;

  always @(negedge clk) begin
    if (!directed) random_drive();
  end

  task automatic random_drive();
    bpu_ovr_valid = 0;
    bpu_ovr_end_off = 4'd15;
    fetch_first_end_off = 4'(first_end_off);

    // Withdraw a held access of a younger entry one cycle after its override
    if (withdraw_serial >= 0 && stimulus.size() != 0 && stimulus[0].serial == withdraw_serial) begin
      void'(stimulus.pop_front());
      head_modeled = 0;
      offered = 0;
    end
    withdraw_serial = -1;

    if (ovr_pending && rst_n && !rs_valid) begin
      int target;
      target = pick_override();

      // Skip an override that would withdraw the access that closed an older carry, because
      // whether predecode has already used its halfword 0 is timing, not specification.
      if (target >= 0 && offered && stimulus.size() != 0 && younger(stimulus[0].idx, target) &&
          head_closed_owner >= 0 && !younger(head_closed_owner, target))
        target = -1;

      if (target >= 0) begin
        bpu_ovr_valid = 1;
        bpu_ovr_idx = PTR_W'(target);
        ovr_pending = 0;

        // Now and then end the entry whose carry predecode holds below 15,
        // which takes its straddler away. Only while the model holds the
        // same carry and no access is first offered in this cycle, so that
        // the model cannot close the carry ahead of the override.
        if (open_valid && open_idx == target && open_pc[4:1] != 4'd15 && dut.open_valid_reg &&
            (stimulus.size() == 0 || head_modeled) &&
            dut.open_idx_reg == PTR_W'(target) && !dut.open_cut_reg && $urandom_range(0, 1) == 0)
          bpu_ovr_end_off = 4'($urandom_range(int'(open_pc[4:1]), 14));

        // Withdraw the accesses of younger entries, a held one only after this cycle
        while (stimulus.size() > (offered ? 1 : 0) && younger(stimulus[$].idx, target)) begin
          void'(stimulus.pop_back());
          trimmed_accesses++;
        end
        if (offered && stimulus.size() != 0 && younger(stimulus[0].idx, target)) begin
          withdraw_serial = stimulus[0].serial;
          trimmed_accesses++;
          held_withdrawn++;
        end
      end
    end

    if (!offered || stimulus.size() == 0) begin
      ic_pd_valid = 0;
      if (stimulus.size() != 0 && $urandom_range(1, 100) <= valid_percent) ic_pd_valid = 1;
    end
    if (stimulus.size() != 0) begin
      access_t a;
      a = stimulus[0];
      for (int k = 0; k < 16; k++) ic_pd_data[k*16+:16] = a.hw[k];
      ic_pd_pc = a.pc;
      ic_pd_start_off = 4'(a.start_off);
      ic_pd_end_off = a.first && !a.tail ? 4'd15 : 4'(a.end_off);
      ic_pd_ftq_idx = PTR_W'(a.idx);
      ic_pd_tail = a.tail;
      ic_pd_first = a.first;
      ic_pd_fault = 2'(a.fault);
      ic_pd_way = 3'(a.idx);
    end
    dec_pd_ready = ($urandom_range(1, 100) <= ready_percent);
  endtask

  // Compare one group that decode takes
  task automatic compare_group();
    group_t g;
    int count;
    count = $countones(pd_dec_inst_valid);
    if (expected.size() == 0) begin
      $error("group of entry %0d with no group expected", pd_dec_ftq_idx);
      errors++;
      return;
    end
    g = expected.pop_front();
    have_taken = 1;
    last_taken_idx = g.idx;
    last_taken_serial = g.serial;
    if (count != g.count || pd_dec_ftq_idx != PTR_W'(g.idx) || pd_dec_pc != g.pc ||
        pd_dec_done != g.done || pd_dec_entry_done != g.entry_done) begin
      $error(
          "group %0d: got entry %0d pc %h lanes %0d done %0d/%0d, expected entry %0d pc %h lanes %0d done %0d/%0d",
          checked_groups, pd_dec_ftq_idx, pd_dec_pc, count, pd_dec_done, pd_dec_entry_done, g.idx,
          g.pc, g.count, g.done, g.entry_done);
      errors++;
    end else begin
      for (int k = 0; k < g.count; k++) begin
        if (pd_dec_inst[k*32+:32] != g.inst[k] || pd_dec_pc_off[k*4+:4] != 4'(g.pc_off[k]) ||
            pd_dec_cross[k] != g.crosses[k] || pd_dec_fault[k*2+:2] != 2'(g.fault[k]) ||
            pd_dec_fault_hi[k] != g.fault_hi[k]) begin
          $error(
              "group %0d lane %0d: got %h off %0d cross %0d fault %0d/%0d, expected %h off %0d cross %0d fault %0d/%0d",
              checked_groups, k, pd_dec_inst[k*32+:32], pd_dec_pc_off[k*4+:4], pd_dec_cross[k],
              pd_dec_fault[k*2+:2], pd_dec_fault_hi[k], g.inst[k], g.pc_off[k], g.crosses[k],
              g.fault[k], g.fault_hi[k]);
          errors++;
        end
      end
    end
    checked_groups++;
  endtask

  // Choose an override index between the oldest entry in flight and the newest one issued
  function automatic int pick_override();
    int newest;
    int oldest;
    int span;
    int target;
    newest = (next_idx + 63) % 64;
    oldest = have_taken ? last_taken_idx : base_idx;
    span = (newest - oldest + 64) % 64;
    if (span > 8) begin
      oldest = (newest + 56) % 64;
      span = 8;
    end
    target = -1;
    case ($urandom_range(0, 5))
      0: if (open_valid) target = (open_idx + 63 - $urandom_range(0, 1)) % 64;
      1: if (open_valid) target = open_idx;
      2: if (skip_valid) target = (skip_idx + 63 - $urandom_range(0, 1)) % 64;
      3:
      if (expected.size() != 0)
        target = (expected[$urandom_range(0, expected.size() - 1)].idx + 63) % 64;
      4: target = newest;
      default: target = (oldest + $urandom_range(0, span)) % 64;
    endcase
    if (target >= 0 && (target - oldest + 64) % 64 > span) target = -1;
    return target;
  endfunction

  // Drop the model's work for entries younger than the override
  task automatic apply_override(int target, int end_off);
    group_t kept[$];
    int dropped;
    bit resume;
    bit work;
    bit carry_dropped;
    bit skip_dropped;
    logic [PC_W-1:0] carry_pc;
    logic [PC_W-1:0] skip_block;
    int skip_owner;

    work = expected.size() != 0 || open_valid || skip_valid || stimulus.size() != 0;
    dropped = 0;
    resume = 0;
    foreach (expected[k]) begin
      if (younger(expected[k].idx, target)) begin
        dropped++;
        if (have_taken && expected[k].serial == last_taken_serial) resume = 1;
      end else begin
        kept.push_back(expected[k]);
      end
    end
    expected = kept;

    // An override that ends the open entry below 15 drops its carry, and
    // predecode ends the entry with an empty group
    if (open_valid && open_idx == target && end_off != 15) begin
      expected.push_back(empty_group(open_idx, open_pc, 0, 1));
      open_valid = 0;
      ovr_carry_cut++;
    end

    carry_dropped = open_valid && younger(open_idx, target);
    carry_pc = open_pc;
    if (open_valid && open_idx == target) ovr_carry_kept++;
    if (carry_dropped) open_valid = 0;

    // An override that keeps end 15 (the port's value unless a carry is cut)
    // leaves the skip of the successor of a straddler of its own entry
    skip_owner = (skip_idx + 63) % 64;
    skip_dropped = skip_valid && younger(skip_idx, target) && !(skip_owner == target && end_off == 15);
    skip_block = skip_pc & ~PC_W'(31);
    if (skip_dropped) skip_valid = 0;

    ovr_count++;
    ovr_groups_dropped += dropped;
    if (carry_dropped) ovr_carry_dropped++;
    if (skip_dropped) ovr_skip_dropped++;
    if (resume) ovr_resume_dropped++;
    if (work && dropped == 0 && !carry_dropped && !skip_dropped && trimmed_accesses == 0)
      ovr_nothing_dropped++;
    trimmed_accesses = 0;

    if (have_taken && younger(last_taken_idx, target)) last_taken_idx = target;
    next_idx = (target + 1) % 64;

    // Continue where the dropped state would have resumed, so that leftover state shows
    start_run(0);
    if (carry_dropped && $urandom_range(0, 1) == 0) begin
      run_pc = (carry_pc & ~PC_W'(31)) + 32;
      run_start = 0;
    end else if (skip_dropped && skip_owner != target && $urandom_range(0, 1) == 0) begin
      run_pc = skip_block;
      run_start = 0;
    end else if (open_valid && open_idx == target && $urandom_range(0, 1) == 0) begin
      run_pc = (open_pc & ~PC_W'(31)) + 32;
      run_start = 0;
    end
  endtask

  // Model each access when first offered, compare groups, then apply an override of this cycle
  // Predecode may complete a carry from an access that it has not yet taken, so the model steps
  // on the offer rather than on the handshake.
  always @(posedge clk) begin
    if (!directed) random_model();
  end

  task automatic random_model();
    offered <= rst_n && ic_pd_valid && !pd_ic_ready && !rs_valid;
    if (rst_n && ic_pd_valid && !rs_valid && !head_modeled) begin
      model_access(stimulus[0]);
      head_modeled = 1;
      head_closed_owner = closed_owner;
    end
    if (rst_n && ic_pd_valid && pd_ic_ready && !rs_valid) begin
      void'(stimulus.pop_front());
      head_modeled = 0;
    end
    if (rst_n && pd_dec_valid && dec_pd_ready) compare_group();
    if (rst_n && bpu_ovr_valid) apply_override(int'(bpu_ovr_idx), int'(bpu_ovr_end_off));
  endtask

  // Directed cases: groups that decode takes, recorded as they leave
  group_t seen[$];
  always @(posedge clk) begin
    if (directed && rst_n && pd_dec_valid && dec_pd_ready) begin
      group_t g;
      g = empty_group(int'(pd_dec_ftq_idx), pd_dec_pc, pd_dec_done, pd_dec_entry_done);
      g.count = $countones(pd_dec_inst_valid);
      for (int k = 0; k < LANES; k++) begin
        g.inst[k] = pd_dec_inst[k*32+:32];
        g.pc_off[k] = int'(pd_dec_pc_off[k*4+:4]);
        g.crosses[k] = pd_dec_cross[k];
        g.fault[k] = int'(pd_dec_fault[k*2+:2]);
        g.fault_hi[k] = pd_dec_fault_hi[k];
      end
      seen.push_back(g);
    end
  end

  // Block of C.NOP halfwords, with the low half of a 32-bit ADDI at 15 when
  // asked
  function automatic access_t directed_access(logic [PC_W-1:0] block_pc, int start_off, int idx, bit tail,
                                              bit first, bit straddle, int fault);
    access_t a;
    for (int k = 0; k < 16; k++) a.hw[k] = 16'h0001;
    if (straddle) a.hw[15] = 16'h0013;
    if (tail) a.hw[0] = 16'h0000;
    if (fault != 0) for (int k = 0; k < 16; k++) a.hw[k] = 16'h0000;
    a.pc = block_pc | (PC_W'(start_off) << 1);
    a.start_off = tail ? 0 : start_off;
    a.end_off = (tail || first) ? 15 : 3;
    a.idx = idx;
    a.tail = tail;
    a.first = first;
    a.fault = fault;
    a.serial = 0;
    return a;
  endfunction

  // Expected group of C.NOPs at offsets first_off to last_off
  function automatic group_t nop_group(int idx, logic [PC_W-1:0] pc, int first_off, int last_off, bit done,
                                       bit entry_done);
    group_t g;
    g = empty_group(idx, pc, done, entry_done);
    for (int off = first_off; off <= last_off; off++) begin
      g.inst[g.count] = 32'h0000_0001;
      g.pc_off[g.count] = off;
      g.count++;
    end
    return g;
  endfunction

  // Offer one access from the next falling edge until predecode takes it
  task automatic offer_access(access_t a, int waits = 200);
    @(negedge clk);
    for (int k = 0; k < 16; k++) ic_pd_data[k*16+:16] = a.hw[k];
    ic_pd_valid = 1;
    ic_pd_pc = a.pc;
    ic_pd_start_off = 4'(a.start_off);
    ic_pd_end_off = 4'(a.end_off);
    ic_pd_ftq_idx = PTR_W'(a.idx);
    ic_pd_tail = a.tail;
    ic_pd_first = a.first;
    ic_pd_fault = 2'(a.fault);
    ic_pd_way = 3'd0;
    #1;
    while (!pd_ic_ready && waits > 0) begin
      @(negedge clk);
      #1;
      waits--;
    end
    @(negedge clk);
    ic_pd_valid = 0;
  endtask

  // Present an override for one cycle. Fetch control takes its end for the
  // first entry from the next cycle on.
  task automatic pulse_override(int idx, int end_off, bit first);
    @(negedge clk);
    bpu_ovr_valid = 1;
    bpu_ovr_idx = PTR_W'(idx);
    bpu_ovr_end_off = 4'(end_off);
    @(negedge clk);
    bpu_ovr_valid = 0;
    if (first) fetch_first_end_off = 4'(end_off);
  endtask

  task automatic directed_restart(int end_off);
    @(negedge clk);
    ic_pd_valid = 0;
    dec_pd_ready = 1;
    bpu_ovr_valid = 0;
    rs_valid = 1;
    @(negedge clk);
    rs_valid = 0;
    fetch_first_end_off = 4'(end_off);
    seen.delete();
  endtask

  // Compare the groups seen with the expected ones
  task automatic check_directed(string name, group_t want[$]);
    bit ok;
    repeat (10) @(posedge clk);
    ok = (seen.size() == want.size());
    for (int n = 0; ok && n < want.size(); n++) begin
      ok = seen[n].count == want[n].count && seen[n].idx % 64 == want[n].idx % 64 && seen[n].pc == want[n].pc &&
          seen[n].done == want[n].done && seen[n].entry_done == want[n].entry_done;
      for (int k = 0; ok && k < want[n].count; k++) begin
        ok = seen[n].inst[k] == want[n].inst[k] && seen[n].pc_off[k] == want[n].pc_off[k] &&
            seen[n].fault[k] == want[n].fault[k];
      end
    end
    if (!ok) begin
      $error("%s: groups differ from the specification", name);
      foreach (seen[n])
        $display("  seen %0d: entry %0d pc %h lanes %0d first off %0d done %0d/%0d", n, seen[n].idx, seen[n].pc,
                 seen[n].count, seen[n].pc_off[0], seen[n].done, seen[n].entry_done);
      foreach (want[n])
        $display("  want %0d: entry %0d pc %h lanes %0d first off %0d done %0d/%0d", n, want[n].idx, want[n].pc,
                 want[n].count, want[n].pc_off[0], want[n].done, want[n].entry_done);
      errors++;
    end else begin
      $display("%s: %0d groups as specified", name, want.size());
    end
  endtask

  // The first entry after a restart (index 5, block 0x4000 from offset 0) has
  // a 32-bit instruction at halfword 15, and its override lowers its end to
  // new_end. Where the override meets the entry: 0 after predecode kept the
  // carry, 1 before the access arrives, 2 between the access's two groups.
  // Its tail access arrives with the given fault, or not at all, and the
  // next entry (index 6) starts at halfword 0 of the next block. In stage 3
  // the tail completes the straddler first and the override keeps end 15,
  // so the next entry starts past the straddler's second half.
  task automatic directed_cut(string name, int stage, int new_end, bit send_tail, int tail_fault);
    group_t want[$];
    access_t first_access;
    access_t tail_access;
    access_t next_access;
    logic [PC_W-1:0] block;

    $display("test %s: starting", name);
    block = 39'h4000;
    first_access = directed_access(block, 0, 5, 0, 1, 1, 0);
    tail_access = directed_access(block + 32, 0, 5, 1, 1, 0, tail_fault);
    next_access = directed_access(block + 32, 0, 6, 0, 0, 0, 0);
    directed_restart(15);

    case (stage)
      0: begin
        offer_access(first_access);
        repeat (3) @(negedge clk);
        pulse_override(5, new_end, 1);
        want.push_back(nop_group(5, block, 0, 7, 0, 0));
        want.push_back(nop_group(5, block, 8, 14, 1, 0));
        want.push_back(empty_group(5, block, 0, 1));
      end
      1: begin
        fork
          pulse_override(5, new_end, 1);
          offer_access(first_access);
        join
        want.push_back(nop_group(5, block, 0, 7, 0, 0));
        want.push_back(nop_group(5, block, 8, new_end, 1, 1));
      end
      3: begin
        offer_access(first_access);
        offer_access(tail_access);
        pulse_override(5, new_end, 1);
        want.push_back(nop_group(5, block, 0, 7, 0, 0));
        want.push_back(nop_group(5, block, 8, 14, 1, 0));
        want.push_back(empty_group(5, block, 1, 1));
        want[$].count = 1;
        want[$].inst[0] = {tail_access.hw[0], first_access.hw[15]};
        want[$].pc_off[0] = 15;
      end
      default: begin
        dec_pd_ready = 0;
        fork
          offer_access(first_access);
          begin
            repeat (3) @(negedge clk);
            pulse_override(5, new_end, 1);
            dec_pd_ready = 1;
          end
        join
        want.push_back(nop_group(5, block, 0, 7, 0, 0));
        want.push_back(nop_group(5, block, 8, new_end, 1, 1));
      end
    endcase

    if (send_tail && stage != 3) offer_access(tail_access);
    offer_access(next_access);
    want.push_back(nop_group(6, block + 32, (stage == 3) ? 1 : 0, 3, 1, 1));
    check_directed(name, want);
  endtask

  task automatic drain(string phase);
    int idle;
    idle = 0;
    while ((stimulus.size() != 0 || expected.size() != 0) && idle < WATCHDOG) begin
      @(posedge clk);
      idle = (pd_dec_valid && dec_pd_ready) ? 0 : idle + 1;
    end
    if (idle >= WATCHDOG) begin
      $error("%s: watchdog, %0d accesses and %0d groups left", phase, stimulus.size(),
             expected.size());
      errors++;
      stimulus.delete();
      expected.delete();
    end
    $display("%s: %0d groups checked, %0d errors", phase, checked_groups, errors);
  endtask

  task automatic restart();
    @(negedge clk);
    rs_valid = 1;
    @(posedge clk);
    #1;
    rs_valid = 0;
    stimulus.delete();
    expected.delete();
    head_modeled = 0;
    open_valid = 0;
    skip_valid = 0;
    restarts++;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    next_idx = 0;
    base_idx = 0;
    access_count = 0;
    ovr_pending = 0;
    head_modeled = 0;
    withdraw_serial = -1;
    held_withdrawn = 0;
    have_taken = 0;
    trimmed_accesses = 0;
    open_valid = 0;
    skip_valid = 0;
    valid_percent = 100;
    ready_percent = 100;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;

    // Full rate
    make_run(ENTRIES);
    drain("full rate");

    // Gaps and backpressure
    valid_percent = 60;
    ready_percent = 50;
    make_run(ENTRIES);
    drain("backpressure");

    // Restarts under traffic
    for (int n = 0; n < 20; n++) begin
      make_run(40);
      repeat ($urandom_range(1, 60)) @(posedge clk);
      restart();
    end
    make_run(200);
    drain("restarts");

    // Reset under traffic
    make_run(100);
    repeat (30) @(posedge clk);
    #1 rst_n = 0;
    stimulus.delete();
    expected.delete();
    head_modeled = 0;
    open_valid = 0;
    skip_valid = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    make_run(200);
    drain("reset");

    // Overrides under traffic
    base_idx = next_idx;
    start_run(0);
    for (int n = 0; n < OVERRIDES; n++) begin
      int depth;
      depth = $urandom_range(0, 8);
      valid_percent = $urandom_range(0, 1) ? 100 : 70;
      ready_percent = $urandom_range(0, 2) == 0 ? 100 : $urandom_range(10, 40);
      repeat ($urandom_range(1, 16)) begin
        while (stimulus.size() < depth) add_entry();
        @(posedge clk);
        #1;
      end
      ovr_pending = 1;
      while (ovr_pending) begin
        @(posedge clk);
        #1;
      end
    end
    make_run(100);
    drain("overrides");
    $display(
        "overrides: %0d, carry dropped %0d, carry kept %0d, skip dropped %0d, resume dropped %0d, nothing dropped %0d, groups dropped %0d, held accesses withdrawn %0d",
        ovr_count, ovr_carry_dropped, ovr_carry_kept, ovr_skip_dropped, ovr_resume_dropped,
        ovr_nothing_dropped, ovr_groups_dropped, held_withdrawn);
    $display("overrides: carry cut %0d", ovr_carry_cut);
    if (ovr_carry_dropped == 0 || ovr_carry_kept == 0 || ovr_carry_cut == 0 || ovr_skip_dropped == 0 ||
        ovr_resume_dropped == 0 || ovr_nothing_dropped == 0) begin
      $error("overrides: a drop case was never reached");
      errors++;
    end

    // Directed overrides of the first entry after a restart
    drain("before directed cases");
    directed = 1;
    directed_cut("override_in_predecode_cuts_carry", 0, 10, 1, 0);
    directed_cut("override_in_predecode_no_tail", 0, 14, 0, 0);
    directed_cut("override_in_predecode_tail_fault", 0, 12, 1, 3);
    directed_cut("override_before_predecode", 1, 10, 1, 0);
    directed_cut("override_before_predecode_tail_fault", 1, 11, 1, 2);
    directed_cut("override_between_groups", 2, 9, 1, 0);
    directed_cut("override_keeps_end_after_tail", 3, 15, 1, 0);
    directed = 0;

    if (errors == 0 && checked_groups > 0) $display("PASS predecode: %0d groups", checked_groups);
    else $fatal(1, "FAIL predecode: %0d errors", errors);
    $finish;
  end

endmodule
