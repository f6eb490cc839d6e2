// Direction predictor unit testbench

`include "af_defines.vh"

module tb_af_tage;

  import tage_model_pkg::*;

  localparam int P = `AF_PC_W;
  localparam int U_RESET_LOG = 7;
  localparam int MAX_REPORTS = 12;
  localparam int POOL_BLOCKS = 6;
  localparam int POOL_HISTS = 6;

  // DUT ports
  logic           clk;
  logic           rst_n;
  logic [    1:0] tbl_rd_en;
  logic [   67:0] tbl_rd_block;
  logic [  127:0] tbl_rd_hist;
  logic           walk_valid;
  logic [    7:0] walk_row;
  logic           trn_valid;
  logic           trn_bank;
  logic [    3:0] trn_off;
  logic [    2:0] trn_len;
  logic [    2:0] trn_kind;
  logic           trn_taken;
  logic [  P-1:0] trn_target;
  logic           trn_wr;
  logic           btb_trn_hit;
  logic [   31:0] tage_rd_taken;
  logic [   31:0] tage_rd_quiet;
  logic           tage_wr_need;
  logic [    1:0] bim_wr_en;
  logic [    8:0] bim_wr_row;
  logic [   31:0] bim_wr_data;
  logic [    7:0] tag_wr_en;
  logic [   31:0] tag_wr_row;
  logic [  127:0] tag_wr_data;
  logic [    7:0] useful_wr_en;
  logic [   31:0] useful_wr_row;
  logic [    7:0] useful_wr_data;
  logic           useful_clear;

  af_tage #(
      .TAGE_U_RESET_LOG(U_RESET_LOG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_rd_en     (tbl_rd_en),
      .tbl_rd_block  (tbl_rd_block),
      .tbl_rd_hist   (tbl_rd_hist),
      .walk_valid    (walk_valid),
      .walk_row      (walk_row),
      .tage_rd_taken (tage_rd_taken),
      .tage_rd_quiet (tage_rd_quiet),
      .trn_valid     (trn_valid),
      .trn_bank      (trn_bank),
      .trn_off       (trn_off),
      .trn_kind      (trn_kind),
      .trn_taken     (trn_taken),
      .btb_trn_hit   (btb_trn_hit),
      .tage_wr_need  (tage_wr_need),
      .trn_wr        (trn_wr),
      .bim_wr_en     (bim_wr_en),
      .bim_wr_row    (bim_wr_row),
      .bim_wr_data   (bim_wr_data),
      .tag_wr_en     (tag_wr_en),
      .tag_wr_row    (tag_wr_row),
      .tag_wr_data   (tag_wr_data),
      .useful_wr_en  (useful_wr_en),
      .useful_wr_row (useful_wr_row),
      .useful_wr_data(useful_wr_data),
      .useful_clear  (useful_clear)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RAM writes only from the clear walk or a training write
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|{bim_wr_en, tag_wr_en, useful_wr_en, useful_clear}) |-> (walk_valid || trn_wr))
  else note_assert("table write without walk_valid or trn_wr");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({tage_wr_need, bim_wr_en, tag_wr_en, useful_wr_en, useful_clear}))
  else note_assert("need flag or write enable unknown");

  // A lookup is answered in the next cycle with known values
  assert property (@(posedge clk) disable iff (!rst_n)
                   tbl_rd_en[0] && !walk_valid |=> !$isunknown({tage_rd_taken[15:0], tage_rd_quiet[15:0]}))
  else note_assert("bank 0 lookup answered with unknown bits");

  assert property (@(posedge clk) disable iff (!rst_n)
                   tbl_rd_en[1] && !walk_valid |=> !$isunknown({tage_rd_taken[31:16], tage_rd_quiet[31:16]}))
  else note_assert("bank 1 lookup answered with unknown bits");

  // Training record
  typedef struct {
    bit [33:0]  block;
    bit [63:0]  hist;
    bit [3:0]   off;
    bit [2:0]   kind;
    bit         taken;
    bit         btb_hit;
  } record_t;

  tage_model model;
  int        seed;
  int        cycle;
  int        errors;
  int        passed;
  int        failed;
  string     known[$];
  bit        dirty        [2];
  bit        reset_taken;
  int        cond_trained;
  int        clear_seen_at;
  int        trainings;
  int        writes_seen;
  int        lookups;

  // Stimulus of the current cycle
  bit            rd_en        [2];
  bit [33:0]     rd_block     [2];
  bit [63:0]     rd_hist      [2];
  bit            walk;
  bit [7:0]      walk_at;
  bit            trn_v;
  record_t       trn_rec;
  bit            trn_b;
  bit [2:0]      trn_l;
  bit [P-1:0]    trn_t;
  bit            trn_w;

  // Outputs seen in the latest training write cycle
  bit [  1:0] seen_bim_en;
  bit [ 31:0] seen_bim_data;
  bit [  7:0] seen_tag_en;
  bit [127:0] seen_tag_data;
  bit [  7:0] seen_use_en;
  bit [  7:0] seen_use_data;
  bit         seen_need;

  // Pools that make blocks meet in rows and slots
  bit [33:0] blocks[2][POOL_BLOCKS];
  bit [63:0] hists[POOL_HISTS];
  bit [ 3:0] offsets[2][POOL_BLOCKS][3];
  bit        bias[2][POOL_BLOCKS][3];

  function automatic void note_assert(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("  cycle %0d: assertion: %s", cycle, text);
  endfunction

  function automatic void mismatch(string what, logic [127:0] seen, logic [127:0] expected);
    errors++;
    if (errors <= MAX_REPORTS) $display("  cycle %0d: %s is %h, expected %h", cycle, what, seen, expected);
  endfunction

  function automatic void expect_bits(string what, logic [127:0] seen, logic [127:0] expected);
    if (seen !== expected) mismatch(what, seen, expected);
  endfunction

  function automatic void clear_inputs();
    for (int b = 0; b < 2; b++) begin
      rd_en[b]    = 1'b0;
      rd_block[b] = '0;
      rd_hist[b]  = '0;
    end
    walk    = 1'b0;
    walk_at = '0;
    trn_v   = 1'b0;
    trn_w   = 1'b0;
  endfunction

  function automatic void drive();
    tbl_rd_en    = {rd_en[1], rd_en[0]};
    tbl_rd_block = {rd_block[1], rd_block[0]};
    tbl_rd_hist  = {rd_hist[1], rd_hist[0]};
    walk_valid   = walk;
    walk_row     = walk_at;
    trn_valid    = trn_v;
    trn_bank     = trn_b;
    trn_off      = trn_rec.off;
    trn_len      = trn_l;
    trn_kind     = trn_rec.kind;
    trn_taken    = trn_rec.taken;
    trn_target   = trn_t;
    btb_trn_hit  = trn_rec.btb_hit;
    trn_wr       = trn_w;
  endfunction

  // Compare lookups, the need flag and the write ports before the clock edge
  function automatic void check_outputs();
    bit [15:0] taken;
    bit [15:0] quiet;
    writes_t   w;

    for (int b = 0; b < 2; b++) begin
      if (model.rd[b].valid && !dirty[b]) begin
        model.predict(b, taken, quiet);
        if (tage_rd_taken[16*b+:16] !== taken || tage_rd_quiet[16*b+:16] !== quiet) begin
          errors++;
          if (errors <= MAX_REPORTS) begin
            $display("  cycle %0d: bank %0d block %h hist %h: taken %h quiet %h, expected taken %h quiet %h",
                     cycle, b, model.rd[b].block, model.rd[b].hist, tage_rd_taken[16*b+:16],
                     tage_rd_quiet[16*b+:16], taken, quiet);
          end
        end
      end
    end

    if (model.hold.active) begin
      if (tage_wr_need !== model.hold.need) mismatch("tage_wr_need", tage_wr_need, model.hold.need);
    end else if (!trn_v) begin
      if (tage_wr_need !== 1'b0) mismatch("tage_wr_need with no training held", tage_wr_need, 0);
    end

    if (walk) begin
      expect_bits("bim_wr_en in the walk", bim_wr_en, 2'b11);
      expect_bits("bim_wr_row in the walk", bim_wr_row, {1'b0, walk_at});
      expect_bits("bim_wr_data in the walk", bim_wr_data, 0);
      expect_bits("tag_wr_en in the walk", tag_wr_en, 8'hff);
      expect_bits("tag_wr_row in the walk", tag_wr_row, {4{walk_at}});
      expect_bits("tag_wr_data in the walk", tag_wr_data, 0);
      expect_bits("useful_wr_en in the walk", useful_wr_en, 0);
      expect_bits("useful_clear in the walk", useful_clear, 0);
      return;
    end

    w = trn_w ? model.train_writes() : '{default: '0};
    expect_bits("bim_wr_en", bim_wr_en, w.bim_en);
    if (w.bim_en != 0) begin
      expect_bits("bim_wr_row", bim_wr_row, w.bim_row);
      expect_bits("bim_wr_data", bim_wr_data, w.bim_data);
    end
    expect_bits("tag_wr_en", tag_wr_en, w.tag_en);
    for (int t = 0; t < TABLES; t++) begin
      if (w.tag_en[t] || w.tag_en[4+t]) begin
        expect_bits($sformatf("tag_wr_row of table %0d", t + 1), tag_wr_row[8*t+:8], w.tag_row[8*t+:8]);
        expect_bits($sformatf("tag_wr_data of table %0d", t + 1), tag_wr_data[32*t+:32],
                    w.tag_data[32*t+:32]);
      end
    end
    if (w.clear) begin
      // The clear's own useful write is left unchecked; the state after it is compared
      expect_bits("useful_clear", useful_clear, 1'b1);
      if (useful_clear === 1'b1) clear_seen_at = cond_trained;
    end else begin
      expect_bits("useful_clear", useful_clear, 1'b0);
      expect_bits("useful_wr_en", useful_wr_en, w.use_en);
      for (int t = 0; t < TABLES; t++) begin
        if (w.use_en[t] || w.use_en[4+t]) begin
          expect_bits($sformatf("useful_wr_row of table %0d", t + 1), useful_wr_row[8*t+:8],
                      w.use_row[8*t+:8]);
          expect_bits($sformatf("useful_wr_data of table %0d", t + 1), useful_wr_data[2*t+:2],
                      w.use_data[2*t+:2]);
        end
      end
    end

    if (trn_w) begin
      seen_bim_en   = bim_wr_en;
      seen_bim_data = bim_wr_data;
      seen_tag_en   = tag_wr_en;
      seen_tag_data = tag_wr_data;
      seen_use_en   = useful_wr_en;
      seen_use_data = useful_wr_data;
      seen_need     = tage_wr_need;
      if (|{bim_wr_en, tag_wr_en, useful_wr_en}) writes_seen++;
    end
  endfunction

  // Request one clock cycle with the planned stimulus
  bit step_request;

  task automatic step();
    step_request = 1'b1;
    wait (!step_request);
  endtask

  // Serve every cycle from one process. Verilator inlines a task at each
  // call, and the inlined copies of this body made the coverage build one
  // function of 60 MB of C++.
  initial begin : step_server
    writes_t w;
    forever begin
      wait (step_request);
      drive();
      #1;
      if (rst_n) check_outputs();
      else if (reset_taken && |{bim_wr_en, tag_wr_en, useful_wr_en, useful_clear} !== 1'b0) begin
        mismatch("table write during reset", {bim_wr_en, tag_wr_en, useful_wr_en, useful_clear}, 0);
      end
      @(posedge clk);
      reset_taken = !rst_n;
      if (!rst_n) begin
        model.reset();
        cond_trained = 0;
        dirty[0] = 1'b1;
        dirty[1] = 1'b1;
      end else begin
        if (trn_v) model.train(trn_b, trn_rec.off, trn_rec.kind, trn_rec.taken, trn_rec.btb_hit);
        if (walk) begin
          dirty[0] = 1'b1;
          dirty[1] = 1'b1;
        end
        if (trn_w && model.hold.active) begin
          w = model.train_writes();
          if (w.clear) begin
            dirty[0] = 1'b1;
            dirty[1] = 1'b1;
          end
          if (w.bim_en != 0 || w.tag_en != 0 || w.use_en != 0) dirty[model.hold.bank] = 1'b1;
        end
        model.apply_write(walk, walk_at, trn_w);

        // A lookup never meets a write of its bank, so only a useful clear of
        // this cycle differs, and the unit takes the useful bits after it
        for (int b = 0; b < 2; b++) begin
          if (rd_en[b]) begin
            model.lookup(b, rd_block[b], rd_hist[b]);
            dirty[b] = 1'b0;
            lookups++;
          end
        end
      end
      cycle++;
      #1;
      clear_inputs();
      step_request = 1'b0;
    end
  end

  // P1 reads of random pool blocks, never in a bank that is written this cycle
  function automatic void random_reads(bit [1:0] allowed);
    for (int b = 0; b < 2; b++) begin
      if (allowed[b] && $urandom_range(1, 0)) begin
        rd_en[b]    = 1'b1;
        rd_block[b] = blocks[b][$urandom_range(POOL_BLOCKS - 1, 0)];
        rd_hist[b]  = hists[$urandom_range(POOL_HISTS - 1, 0)];
      end
    end
  endfunction

  // Training of one record: lookup, compute, then a write when asked for
  task automatic train(record_t rec, bit busy = 1'b0, bit force_write = 1'b0);
    bit bank;
    bit [1:0] write_banks;
    bank               = rec.block[0];
    rd_en[bank]        = 1'b1;
    rd_block[bank]     = rec.block;
    rd_hist[bank]      = rec.hist;
    if (busy) random_reads(bank ? 2'b01 : 2'b10);
    step();

    trn_v   = 1'b1;
    trn_rec = rec;
    trn_b   = bank;
    trn_l   = 3'($urandom_range(4, 1));
    trn_t   = {$urandom(), $urandom()};
    if (busy) random_reads(2'b11);
    step();
    trainings++;
    if (rec.kind == KIND_COND) cond_trained++;

    if (busy) begin
      repeat ($urandom_range(2, 0)) begin
        random_reads(2'b11);
        step();
      end
    end

    if (model.hold.need || force_write || (busy && $urandom_range(3, 0) == 0)) begin
      trn_w = 1'b1;
      trn_b = bank;
      write_banks = bank ? 2'b10 : 2'b01;
      if (busy) random_reads(~write_banks);
      step();
    end
  endtask

  function automatic record_t make_record(bit [33:0] block, bit [63:0] hist, bit [3:0] off, bit taken,
                                          bit btb_hit = 1'b1, bit [2:0] kind = KIND_COND);
    record_t rec;
    rec.block   = block;
    rec.hist    = hist;
    rec.off     = off;
    rec.kind    = kind;
    rec.taken   = taken;
    rec.btb_hit = btb_hit;
    return rec;
  endfunction

  function automatic record_t random_record();
    record_t rec;
    int b, i, k;
    b           = $urandom_range(1, 0);
    i           = $urandom_range(POOL_BLOCKS - 1, 0);
    k           = $urandom_range(2, 0);
    rec.block   = blocks[b][i];
    rec.hist    = hists[$urandom_range(POOL_HISTS - 1, 0)];
    rec.off     = $urandom_range(9, 0) == 0 ? 4'($urandom_range(15, 0)) : offsets[b][i][k];
    rec.kind    = $urandom_range(99, 0) < 85 ? KIND_COND : 3'($urandom_range(5, 2));
    rec.taken   = $urandom_range(99, 0) < 85 ? bias[b][i][k] : !bias[b][i][k];
    rec.btb_hit = $urandom_range(9, 0) != 0;
    return rec;
  endfunction

  // Read one block and return what the unit answers in the next cycle
  task automatic look(bit [33:0] block, bit [63:0] hist, output bit [15:0] taken, output bit [15:0] quiet);
    rd_en[block[0]]    = 1'b1;
    rd_block[block[0]] = block;
    rd_hist[block[0]]  = hist;
    step();
    #1;
    taken = tage_rd_taken[16*block[0]+:16];
    quiet = tage_rd_quiet[16*block[0]+:16];
    step();
  endtask

  task automatic run_walk();
    for (int r = 0; r < 256; r++) begin
      walk    = 1'b1;
      walk_at = 8'(r);
      step();
    end
  endtask

  // Reset with random traffic held on the inputs, the walk only when asked
  task automatic reset_cycles(int count, bit with_walk = 1'b0);
    rst_n = 1'b0;
    for (int i = 0; i < count; i++) begin
      random_reads(2'b11);
      walk    = with_walk && $urandom_range(1, 0);
      walk_at = 8'($urandom());
      trn_v   = $urandom_range(1, 0);
      trn_w   = $urandom_range(1, 0);
      trn_rec = random_record();
      step();
    end
    rst_n = 1'b1;
  endtask

  task automatic fresh();
    reset_cycles(1);
    run_walk();
  endtask

  function automatic bit [15:0] slot_bits(bit [127:0] data, int t, int s);
    return data[32*t+16*s+:16];
  endfunction

  // Cases

  task automatic case_first_cycle();
    bit [15:0] taken, quiet;
    reset_cycles(2);
    run_walk();
    look(blocks[0][0], hists[1], taken, quiet);
    expect_bits("taken after the walk", taken, 0);
    expect_bits("quiet after the walk", quiet, 16'hffff);
    look(blocks[1][0], hists[0], taken, quiet);
    expect_bits("taken after the walk", taken, 0);
    expect_bits("quiet after the walk", quiet, 16'hffff);
  endtask

  task automatic case_alloc();
    bit [33:0] block;
    bit [63:0] hist;
    bit [3:0]  o, o2;
    bit [15:0] taken, quiet;
    bit [15:0] slot;
    fresh();
    block = blocks[0][0];
    hist  = hists[1];
    o     = offsets[0][0][0];
    o2    = offsets[0][0][1];
    look(block, hist, taken, quiet);
    expect_bits("taken before training", taken[o], 0);

    // Bimodal provider wrong: table 1, slot 0
    train(make_record(block, hist, o, 1'b1));
    expect_bits("bim_wr_en", seen_bim_en, 2'b01);
    expect_bits("bimodal counter", seen_bim_data[2*o+:2], 2'd1);
    expect_bits("tag_wr_en", seen_tag_en, 8'h01);
    expect_bits("table 1 slot 0", slot_bits(seen_tag_data, 0, 0), make_slot(table_tag(block, hist, 0), o, 3'd4));
    expect_bits("table 1 slot 1", slot_bits(seen_tag_data, 0, 1), 0);
    look(block, hist, taken, quiet);
    expect_bits("taken from table 1", taken[o], 1);

    // Table 1 provider wrong: its counter and table 2
    train(make_record(block, hist, o, 1'b0));
    expect_bits("tag_wr_en", seen_tag_en, 8'h03);
    slot = slot_bits(seen_tag_data, 0, 0);
    expect_bits("table 1 counter", slot[15:13], 3'd3);
    expect_bits("table 2 slot 0", slot_bits(seen_tag_data, 1, 0), make_slot(table_tag(block, hist, 1), o, 3'd3));
    look(block, hist, taken, quiet);
    expect_bits("taken from table 2", taken[o], 0);

    // Second branch of the row: the invalid slot 1
    train(make_record(block, hist, o2, 1'b1));
    expect_bits("tag_wr_en", seen_tag_en, 8'h01);
    expect_bits("table 1 slot 1", slot_bits(seen_tag_data, 0, 1), make_slot(table_tag(block, hist, 0), o2, 3'd4));
    expect_bits("table 1 slot 0 kept", slot_bits(seen_tag_data, 0, 0), make_slot(table_tag(block, hist, 0), o, 3'd3));

    // Mixed outcomes on three branches of two histories
    for (int i = 0; i < 300; i++) begin
      train(make_record(block, hists[1 + (i % 2)], offsets[0][0][$urandom_range(2, 0)], $urandom_range(99, 0) < 65));
    end
    for (int t = 0; t < TABLES; t++) begin
      if (model.allocs[t] == 0) mismatch($sformatf("allocations in table %0d reached", t + 1), 0, 1);
    end
  endtask

  // One branch climbs to table 4 and sets its useful bit there
  task automatic climb(bit [33:0] block, bit [63:0] hist, bit [3:0] off);
    train(make_record(block, hist, off, 1'b1));
    train(make_record(block, hist, off, 1'b0));
    train(make_record(block, hist, off, 1'b1));
    train(make_record(block, hist, off, 1'b0));
    train(make_record(block, hist, off, 1'b1));
    train(make_record(block, hist, off, 1'b1));
  endtask

  task automatic case_provider();
    bit [33:0] block;
    bit [63:0] hist;
    bit [3:0]  o;
    bit [15:0] taken, quiet;
    fresh();
    block = blocks[1][2];
    hist  = hists[2];
    o     = offsets[1][2][0];
    train(make_record(block, hist, o, 1'b1));
    look(block, hist, taken, quiet);
    expect_bits("taken, table 1 provider", taken[o], 1);
    train(make_record(block, hist, o, 1'b0));
    look(block, hist, taken, quiet);
    expect_bits("taken, table 2 provider", taken[o], 0);
    train(make_record(block, hist, o, 1'b1));
    look(block, hist, taken, quiet);
    expect_bits("taken, table 3 provider", taken[o], 1);
    train(make_record(block, hist, o, 1'b0));
    look(block, hist, taken, quiet);
    expect_bits("taken, table 4 provider", taken[o], 0);

    // Table 4 predicts taken over table 3's not taken
    train(make_record(block, hist, o, 1'b1));
    look(block, hist, taken, quiet);
    expect_bits("taken, table 4 over table 3", taken[o], 1);
    expect_bits("quiet, table 4 counter 4", quiet[o], 0);

    // Provider right, alternate wrong: useful bit set
    train(make_record(block, hist, o, 1'b1));
    expect_bits("useful_wr_en", seen_use_en, 8'h80);
    expect_bits("useful bits of table 4", seen_use_data[7:6], 2'b01);
    train(make_record(block, hist, o, 1'b1));
    train(make_record(block, hist, o, 1'b1));
    look(block, hist, taken, quiet);
    expect_bits("taken, counter 7", taken[o], 1);
    expect_bits("quiet, counter 7 and useful set", quiet[o], 1);
  endtask

  task automatic case_useful();
    bit [33:0] block;
    bit [63:0] hist;
    bit [3:0]  o, o2, o3;
    bit [2:0]  jump;
    fresh();
    block = blocks[0][4];
    hist  = hists[3];
    o     = 4'd1;
    o2    = 4'd6;
    o3    = 4'd11;
    climb(block, hist, o);
    climb(block, hist, o2);
    if (model.useful_sets != 2) mismatch("useful bits set by the climbs", model.useful_sets, 2);

    // Table 3 provider wrong with both slots of table 4 useful: clear them
    train(make_record(block, hist, o3, 1'b1));
    train(make_record(block, hist, o3, 1'b0));
    train(make_record(block, hist, o3, 1'b1));
    train(make_record(block, hist, o3, 1'b0));
    expect_bits("failed allocations", model.alloc_fails, 1);
    expect_bits("useful_wr_en after a failed allocation", seen_use_en, 8'h08);
    expect_bits("useful bits of table 4", seen_use_data[7:6], 2'b00);
    expect_bits("tag_wr_en after a failed allocation", seen_tag_en, 8'h04);

    // Periodic clear at the configured count of conditional trainings
    train(make_record(block, hist, o, 1'b1));
    clear_seen_at = -1;
    jump = 3'd2;
    while (cond_trained < (1 << U_RESET_LOG)) begin
      train(make_record(block, hist, o3, cond_trained % 2 == 0));
      train(make_record(block, hist, o2, 1'b1, 1'b1, jump));
    end
    expect_bits("conditional training with the useful clear", clear_seen_at, 1 << U_RESET_LOG);
    train(make_record(block, hist, o3, 1'b1));
  endtask

  task automatic case_bim_only();
    bit [33:0] block;
    bit [63:0] hist;
    bit [3:0]  o;
    fresh();
    block = blocks[0][3];
    hist  = hists[0];
    o     = offsets[0][3][0];
    train(make_record(block, hist, o, 1'b1, 1'b0));
    expect_bits("bim_wr_en, no BTB way", seen_bim_en, 2'b01);
    expect_bits("bimodal counter, no BTB way", seen_bim_data[2*o+:2], 2'd2);
    expect_bits("tag_wr_en, no BTB way", seen_tag_en, 0);
    expect_bits("useful_wr_en, no BTB way", seen_use_en, 0);
    train(make_record(block, hist, o, 1'b1, 1'b0), 1'b0, 1'b1);
    expect_bits("need, counter already 2", seen_need, 0);
    expect_bits("bim_wr_en, counter already 2", seen_bim_en, 0);
    train(make_record(block, hist, o, 1'b1));
    expect_bits("bimodal counter, right provider", seen_bim_data[2*o+:2], 2'd3);
    expect_bits("tag_wr_en, right provider", seen_tag_en, 0);
    train(make_record(block, hist, o, 1'b1, 1'b0));
    expect_bits("bimodal counter from 3, no BTB way", seen_bim_data[2*o+:2], 2'd2);
    train(make_record(block, hist, o, 1'b0, 1'b0), 1'b0, 1'b1);
    expect_bits("need, not taken without BTB way", seen_need, 0);
    expect_bits("writes, not taken without BTB way", {seen_bim_en, seen_tag_en, seen_use_en}, 0);
  endtask

  task automatic case_quiet();
    bit [33:0] block;
    bit [63:0] hist;
    bit [15:0] taken, quiet;
    fresh();
    block = blocks[1][1];
    hist  = hists[3];
    train(make_record(block, hist, 4'd2, 1'b1, 1'b0));
    train(make_record(block, hist, 4'd2, 1'b1));
    train(make_record(block, hist, 4'd9, 1'b1, 1'b0));
    train(make_record(block, hist, 4'd12, 1'b1, 1'b0));
    train(make_record(block, hist, 4'd12, 1'b0));
    look(block, hist, taken, quiet);
    expect_bits("taken at 2, 5, 9, 12", {taken[2], taken[5], taken[9], taken[12]}, 4'b1010);
    expect_bits("quiet at 2, 5, 9, 12", {quiet[2], quiet[5], quiet[9], quiet[12]}, 4'b1100);

    // Trainings that change nothing write nothing
    train(make_record(block, hist, 4'd2, 1'b1), 1'b0, 1'b1);
    expect_bits("need, saturated taken", seen_need, 0);
    expect_bits("writes, saturated taken", {seen_bim_en, seen_tag_en, seen_use_en}, 0);
    train(make_record(block, hist, 4'd5, 1'b0), 1'b0, 1'b1);
    expect_bits("need, saturated not taken", seen_need, 0);
    expect_bits("writes, saturated not taken", {seen_bim_en, seen_tag_en, seen_use_en}, 0);
    train(make_record(block, hist, 4'd9, 1'b1, 1'b1, 3'd2), 1'b0, 1'b1);
    expect_bits("need, jump", seen_need, 0);
    expect_bits("writes, jump", {seen_bim_en, seen_tag_en, seen_use_en}, 0);

    // Table 1 provider counted down to 0
    for (int i = 0; i < 3; i++) train(make_record(block, hist, 4'd12, 1'b0));
    look(block, hist, taken, quiet);
    expect_bits("taken and quiet at 12, counter 0", {taken[12], quiet[12]}, 2'b01);
  endtask

  task automatic case_walk();
    bit [15:0] taken, quiet;
    fresh();
    for (int i = 0; i < 200; i++) train(random_record(), 1'b1);
    reset_cycles(2);

    // Old rows in the first cycle after reset, then the walk
    rd_en[0]    = 1'b1;
    rd_block[0] = blocks[0][0];
    rd_hist[0]  = hists[1];
    rd_en[1]    = 1'b1;
    rd_block[1] = blocks[1][0];
    rd_hist[1]  = hists[2];
    step();
    step();
    run_walk();
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < POOL_BLOCKS; i++) begin
        for (int h = 0; h < POOL_HISTS; h += 2) begin
          look(blocks[b][i], hists[h], taken, quiet);
          expect_bits("taken after the walk", taken, 0);
          expect_bits("quiet after the walk", quiet, 16'hffff);
        end
      end
    end
  endtask

  // Walk, lookups and training writes held on the inputs during reset
  task automatic case_reset_inputs();
    fresh();
    for (int i = 0; i < 100; i++) train(random_record(), 1'b1);
    reset_cycles(8, 1'b1);
    run_walk();
    for (int i = 0; i < 100; i++) train(random_record(), 1'b1);
  endtask

  task automatic random_traffic(int records, int reset_every);
    for (int i = 0; i < records; i++) begin
      if (reset_every > 0 && $urandom_range(reset_every - 1, 0) == 0) begin
        reset_cycles($urandom_range(3, 1));
        if ($urandom_range(1, 0)) begin
          random_reads(2'b11);
          step();
        end
        run_walk();
      end
      train(random_record(), 1'b1);
      repeat ($urandom_range(3, 0)) begin
        random_reads(2'b11);
        step();
      end
    end
  endtask

  task automatic case_random();
    fresh();
    random_traffic(4000, 0);
    $display("  %0d trainings, %0d lookups, %0d writes; allocations %0d %0d %0d %0d, %0d failed",
             trainings, lookups, writes_seen, model.allocs[0], model.allocs[1], model.allocs[2],
             model.allocs[3], model.alloc_fails);
    $display("  %0d useful bits set, %0d periodic clears, %0d bimodal-only trainings",
             model.useful_sets, model.clears, model.bim_only);
  endtask

  task automatic case_random_resets();
    fresh();
    random_traffic(2000, 300);
  endtask

  task automatic run_case(string name);
    bit is_known;
    errors = 0;
    clear_inputs();
    model.clear_stats();
    case (name)
      "first_cycle":   case_first_cycle();
      "reset_inputs":  case_reset_inputs();
      "alloc":         case_alloc();
      "provider":      case_provider();
      "useful":        case_useful();
      "bim_only":      case_bim_only();
      "quiet":         case_quiet();
      "walk":          case_walk();
      "random":        case_random();
      "random_resets": case_random_resets();
      default:         $fatal(1, "unknown case %s", name);
    endcase
    is_known = 1'b0;
    foreach (known[i]) if (known[i] == name) is_known = 1'b1;
    if (errors == 0) begin
      $display("PASS %s (cycle %0d)", name, cycle);
      passed++;
    end else if (is_known) begin
      $display("KNOWN %s: %0d mismatches, listed as a known issue", name, errors);
    end else begin
      $display("FAIL %s: %0d mismatches", name, errors);
      failed++;
    end
  endtask

  function automatic void make_pools();
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < POOL_BLOCKS; i++) begin
        blocks[b][i]    = {$urandom(), $urandom()};
        blocks[b][i][0] = b[0];
        for (int k = 0; k < 3; k++) begin
          bit clash;
          do begin
            offsets[b][i][k] = 4'($urandom_range(15, 0));
            clash = 1'b0;
            for (int j = 0; j < k; j++) if (offsets[b][i][j] == offsets[b][i][k]) clash = 1'b1;
          end while (clash);
          bias[b][i][k] = $urandom_range(1, 0);
        end
      end

      // Same bimodal row and tagged rows with another tag, then another row
      blocks[b][1] = blocks[b][0] ^ (34'd1 << 20);
      blocks[b][2] = blocks[b][0] ^ (34'd1 << 12);
    end
    hists[0] = '0;
    for (int h = 1; h < POOL_HISTS; h++) hists[h] = {$urandom(), $urandom()};

    // Differs only in the history bits that table 4 alone folds
    hists[2] = hists[1] ^ (64'd1 << 40);
  endfunction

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
    make_pools();
    model  = new(U_RESET_LOG);
    cycle  = 0;
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    trn_rec = random_record();
    clear_inputs();
    drive();
    $display("tb_af_tage: seed %0d, useful bits cleared every %0d conditional trainings", seed,
             1 << U_RESET_LOG);
    names = '{"first_cycle", "alloc", "provider", "useful", "bim_only", "quiet", "walk", "random",
              "random_resets", "reset_inputs"};
    foreach (names[i]) run_case(names[i]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_af_tage: %0d cases failed", failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #20_000_000;
    $display("FAIL watchdog at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_af_tage: watchdog");
  end

endmodule
