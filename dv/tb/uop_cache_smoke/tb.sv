// Micro-op cache directed smoke test

`include "af_defines.vh"

module tb;

  localparam int P = `AF_PC_W;
  localparam int I = `AF_FTQ_PTR_W;
  localparam int U = `AF_UOP_W;
  localparam int WATCHDOG = 20000;

  // DUT ports
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            rs_valid = 1'b0;
  logic            rs_flush = 1'b0;
  logic [     1:0] rs_flush_kind = '0;
  logic            bpu_ovr_valid = 1'b0;
  logic [   I-1:0] bpu_ovr_idx = '0;
  logic [     1:0] cur_priv = `AF_PRIV_M;
  logic            ctrl_uc_dis = 1'b0;
  logic            ctrl_coarse_dis = 1'b0;
  logic [     1:0] fetch_uc_valid = '0;
  logic            uc_fetch_ready;
  logic [ 2*P-1:0] fetch_uc_pc = '0;
  logic [     7:0] fetch_uc_end_off = '0;
  logic [ 2*I-1:0] fetch_uc_ftq_idx = '0;
  logic            fetch_uc_first = 1'b0;
  logic [     1:0] uc_fetch_hit;
  logic [     1:0] uc_fetch_spill;
  logic [     1:0] uc_uq_valid;
  logic            uq_uc_take = 1'b1;
  logic [ 2*I-1:0] uc_uq_ftq_idx;
  logic [ 2*P-1:0] uc_uq_pc;
  logic [    15:0] uc_uq_uop_valid;
  logic [    15:0] uc_uq_uop_ent;
  logic [16*U-1:0] uc_uq_uop;
  logic            dec_uq_valid = 1'b0;
  logic [     7:0] dec_uq_uop_valid = '0;
  logic [ 8*U-1:0] dec_uq_uop = '0;
  logic [   I-1:0] dec_uq_ftq_idx = '0;
  logic [   P-1:0] dec_uq_pc = '0;
  logic            dec_uq_done = 1'b0;
  logic            dec_uq_entry_done = 1'b0;
  logic [     2:0] dec_uq_way = '0;
  logic            dec_uq_first = 1'b0;
  logic            dec_uq_evicted = 1'b0;
  logic            uq_dec_take = 1'b1;
  logic [    11:0] ftq_align_end_off = '0;
  logic            ic_uc_inv_valid = 1'b0;
  logic [     5:0] ic_uc_inv_set = '0;
  logic [     2:0] ic_uc_inv_way = '0;
  logic [     2:0] uc_status_escape;
  logic            uc_status_train;
  logic [     7:0] uc_status_epoch;

  af_uop_cache dut (.*);

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $finish;
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endfunction

  // One-micro-op instructions tagged by an id
  function automatic logic [U-1:0] uop(input int id, input int off, input int len, input bit fused);
    logic [U-1:0] value = '0;
    value[31:0] = id;
    value[`AF_UOP_PCOFF] = off[3:0];
    value[`AF_UOP_HWLEN] = len[2:0];
    value[`AF_UOP_LAST] = 1'b1;
    value[`AF_UOP_FUSED] = fused;
    return value;
  endfunction

  // Send one decode-path group of consecutive 16-bit instructions
  task automatic group(input int idx, input logic [P-1:0] pc, input int count, input int first_off,
                       input int end_off, input bit entry_done, input int base_id,
                       input bit keep_valid = 1'b0);
    logic [7:0] lanes_valid;
    logic [8*U-1:0] lanes;
    dec_uq_valid      <= 1'b1;
    dec_uq_ftq_idx    <= idx[I-1:0];
    dec_uq_pc         <= pc;
    dec_uq_way        <= pc[13] ? 3'd1 : 3'd0;
    dec_uq_entry_done <= entry_done;
    dec_uq_done       <= entry_done;
    ftq_align_end_off <= {8'd0, end_off[3:0]};
    lanes_valid = '0;
    lanes = '0;
    for (int lane = 0; lane < count; lane++) begin
      lanes_valid[lane] = 1'b1;
      lanes[lane*U+:U]  = uop(base_id + lane, first_off + lane, 1, 1'b0);
    end
    dec_uq_uop_valid <= lanes_valid;
    dec_uq_uop       <= lanes;
    @(posedge clk);
    if (!keep_valid) dec_uq_valid <= 1'b0;
  endtask

  // Wait until the buffer is empty
  task automatic drain_fills();
    repeat (2) @(posedge clk);
    while (dut.u_fill.slot_valid_reg != '0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Present lookups until taken, then read the result cycle
  logic [1:0] hit;
  logic [1:0] spill;
  task automatic lookup(input logic [P-1:0] pc0, input int end0, input int idx0, input bit two,
                        input logic [P-1:0] pc1, input int end1);
    fetch_uc_valid   <= {two, 1'b1};
    fetch_uc_pc      <= {pc1, pc0};
    fetch_uc_end_off <= {end1[3:0], end0[3:0]};
    fetch_uc_ftq_idx <= {idx0[I-1:0] + 1'b1, idx0[I-1:0]};
    @(posedge clk);
    while (!uc_fetch_ready) @(posedge clk);
    fetch_uc_valid <= '0;
    #1;
    hit   = uc_fetch_hit;
    spill = uc_fetch_spill;
  endtask

  // Offered entries, recorded as they are taken
  int taken_idx[$];
  int taken_count[$];
  int taken_first_id[$];
  always @(posedge clk) begin
    if (rst_n && !rs_valid && uc_uq_valid[0] && uq_uc_take) begin
      for (int entry = 0; entry < 2; entry++) begin
        if (uc_uq_valid[entry]) begin
          int lanes;
          int first;
          lanes = 0;
          first = -1;
          for (int lane = 0; lane < 16; lane++) begin
            if (uc_uq_uop_valid[lane] && uc_uq_uop_ent[lane] == entry[0]) begin
              if (first < 0) first = int'(uc_uq_uop[lane*U+:32]);
              lanes++;
            end
          end
          taken_idx.push_back(int'(uc_uq_ftq_idx[entry*I+:I]));
          taken_count.push_back(lanes);
          taken_first_id.push_back(first);
        end
      end
    end
  end

  int fills = 0;
  int fill_cycles[$];
  int fills_mark;
  logic [P-1:0] last_fill_pc;
  int last_fill_end;
  int last_fill_count;
  always @(posedge clk) begin
    if (dut.uc_fill_valid) begin
      fills++;
      fill_cycles.push_back(cycle);
      last_fill_pc    <= dut.uc_fill_pc;
      last_fill_end   <= int'(dut.uc_fill_end_off);
      last_fill_count <= int'(dut.uc_fill_count);
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("== fill of three micro-ops from offset 1, end 3");
    group(1, 39'h1000, 3, 1, 3, 1'b1, 100);
    drain_fills();
    check(fills == 1, "one fill written");
    check(last_fill_pc == 39'h1002 && last_fill_end == 3 && last_fill_count == 3,
          "fill key start 1, end 3, three micro-ops");

    $display("== fills of back-to-back entries with both banks idle");
    begin
      int fills_before;
      int sent_at[4];
      fills_before = fills;
      fill_cycles.delete();
      for (int entry = 0; entry < 4; entry++) begin
        sent_at[entry] = cycle;
        group(50 + entry, 39'h4000 + 39'(entry * 'h40), 2, 0, 1, 1'b1, 600 + 10 * entry, entry < 3);
      end
      repeat (12) @(posedge clk);
      check(fills == fills_before + 4, "four fills written, none dropped");
      if (fill_cycles.size() == 4) begin
        check(fill_cycles[0] - sent_at[0] <= 6, $sformatf(
              "first fill written %0d cycles after its group", fill_cycles[0] - sent_at[0]));
        for (int entry = 1; entry < 4; entry++) begin
          check(fill_cycles[entry] - fill_cycles[entry-1] <= 2, $sformatf(
                "fill %0d written %0d cycles after the one before",
                entry,
                fill_cycles[entry] - fill_cycles[entry-1]
                ));
        end
      end
    end

    $display("== lookups of that entry");
    taken_idx.delete();
    lookup(39'h1002, 3, 2, 1'b0, '0, 0);
    check(hit == 2'b01 && spill == 2'b00, "hit at the entry's end");
    lookup(39'h1002, 2, 3, 1'b0, '0, 0);
    check(hit == 2'b01, "hit below the entry's end");
    lookup(39'h1000, 3, 4, 1'b0, '0, 0);
    check(hit == 2'b00, "miss on another key start");
    lookup(39'h1002, 4, 5, 1'b0, '0, 0);
    check(hit == 2'b00, "miss past the entry's end");
    repeat (4) @(posedge clk);
    check(taken_idx.size() == 2, "two entries offered");
    if (taken_idx.size() == 2) begin
      check(taken_idx[0] == 2 && taken_count[0] == 3 && taken_first_id[0] == 100,
            "first hit delivers three micro-ops");
      check(taken_idx[1] == 3 && taken_count[1] == 2 && taken_first_id[1] == 100,
            "second hit delivers the two at or below end 2");
    end

    $display("== two-way entry of ten micro-ops in the odd bank");
    fills_mark = fills;
    group(6, 39'h1020, 8, 0, 15, 1'b0, 200, 1'b1);
    group(6, 39'h1020, 2, 8, 15, 1'b1, 208);
    drain_fills();
    check(fills == fills_mark + 1 && last_fill_count == 10, "ten micro-op fill written");
    taken_idx.delete();
    taken_count.delete();
    lookup(39'h1002, 3, 7, 1'b1, 39'h1020, 15);
    check(hit == 2'b11, "both lookups of a cycle hit");
    repeat (4) @(posedge clk);
    check(taken_idx.size() == 2 && taken_count.size() == 2, "both entries offered");
    if (taken_count.size() == 2) begin
      check(taken_idx[0] == 7 && taken_idx[1] == 8, "entries in FTQ order");
      check(taken_count[0] == 3 && taken_count[1] == 10, "both ways of the entry delivered");
    end

    $display("== spilling entry and its successor at key start 1");
    dec_uq_valid      <= 1'b1;
    dec_uq_ftq_idx    <= 6'd10;
    dec_uq_pc         <= 39'h2000;
    dec_uq_way        <= 3'd1;
    dec_uq_entry_done <= 1'b1;
    ftq_align_end_off <= 12'd15;
    dec_uq_uop_valid  <= 8'h03;
    dec_uq_uop        <= {{6 * U{1'b0}}, uop(301, 15, 2, 1'b0), uop(300, 13, 2, 1'b0)};
    @(posedge clk);
    dec_uq_valid <= 1'b0;
    group(11, 39'h2020, 2, 1, 3, 1'b1, 400);
    drain_fills();
    lookup(39'h201a, 15, 12, 1'b1, 39'h2020, 3);
    check(hit == 2'b11 && spill == 2'b01, "spilling hit and its successor hit");
    check(dut.uc_lk_pc[P+1+:4] == 4'd1, "successor compared at key start 1");
    lookup(39'h201a, 14, 14, 1'b0, '0, 0);
    check(hit == 2'b01 && spill == 2'b00, "no spill below end 15");

    $display("== two entries per cycle back to back");
    repeat (4) @(posedge clk);
    rs_valid <= 1'b1;
    @(posedge clk);
    rs_valid <= 1'b0;
    taken_idx.delete();
    fetch_uc_valid   <= 2'b11;
    fetch_uc_pc      <= {39'h2022, 39'h201a};
    fetch_uc_end_off <= {4'd3, 4'd15};
    for (int step = 0; step < 200; step++) begin
      fetch_uc_ftq_idx <= {6'(2 * step + 1), 6'(2 * step)};
      @(posedge clk);
    end
    fetch_uc_valid <= '0;
    repeat (6) @(posedge clk);
    check(taken_idx.size() == 400, $sformatf("400 entries in 200 cycles (got %0d)", taken_idx.size()
          ));

    $display("== random backpressure keeps order and content");
    rs_valid <= 1'b1;
    @(posedge clk);
    rs_valid <= 1'b0;
    taken_idx.delete();
    taken_count.delete();
    begin
      int next_idx;
      int sent;
      next_idx = 0;
      sent = 0;
      fork
        begin
          for (int step = 0; step < 400; step++) begin
            uq_uc_take <= $urandom_range(0, 2) != 0;
            @(posedge clk);
          end
          uq_uc_take <= 1'b1;
        end
        begin
          fetch_uc_pc      <= {39'h2022, 39'h201a};
          fetch_uc_end_off <= {4'd3, 4'd15};
          while (sent < 300) begin
            fetch_uc_valid   <= 2'b11;
            fetch_uc_ftq_idx <= {6'(next_idx + 1), 6'(next_idx)};
            @(posedge clk);
            if (uc_fetch_ready) begin
              next_idx += 2;
              sent += 2;
            end
          end
          fetch_uc_valid <= '0;
        end
      join
      repeat (20) @(posedge clk);
      check(taken_idx.size() == sent, "every hit entry taken once");
      for (int n = 0; n < taken_idx.size(); n++) begin
        if (taken_idx[n] != (n % 64) || taken_count[n] != 2) begin
          check(1'b0, $sformatf("entry %0d index %0d count %0d", n, taken_idx[n], taken_count[n]));
          break;
        end
      end
    end

    $display("== entries that do not fit sixteen lanes together go alone");
    rs_valid <= 1'b1;
    @(posedge clk);
    rs_valid <= 1'b0;
    taken_idx.delete();
    taken_count.delete();
    begin
      int next_idx;
      int pairs;
      next_idx = 0;
      pairs = 0;
      fetch_uc_pc      <= {39'h1020, 39'h1020};
      fetch_uc_end_off <= {4'd15, 4'd15};
      while (next_idx < 40) begin
        fetch_uc_valid   <= 2'b11;
        fetch_uc_ftq_idx <= {6'(next_idx + 1), 6'(next_idx)};
        @(posedge clk);
        if (uc_uq_valid == 2'b11) pairs++;
        if (uc_fetch_ready) next_idx += 2;
      end
      fetch_uc_valid <= '0;
      repeat (20) @(posedge clk);
      check(pairs == 0, "no pair of two ten-micro-op entries");
      check(taken_idx.size() == 40, "every entry of the one-block loop taken");
      for (int n = 0; n < taken_idx.size(); n++) begin
        if (taken_idx[n] != n || taken_count[n] != 10) begin
          check(1'b0, $sformatf("entry %0d index %0d count %0d", n, taken_idx[n], taken_count[n]));
          break;
        end
      end
    end

    $display("== a fill is written while a one-block loop keeps its bank busy");
    begin
      int fills_before;
      int held;
      fills_before = fills;
      held = 0;
      fetch_uc_pc      <= {39'h2022, 39'h2022};
      fetch_uc_end_off <= {4'd3, 4'd3};
      fetch_uc_valid   <= 2'b11;
      fork
        group(30, 39'h1060, 4, 0, 3, 1'b1, 500);
        for (int step = 0; step < 40; step++) begin
          fetch_uc_ftq_idx <= {6'(40 + 2 * step + 1), 6'(40 + 2 * step)};
          @(posedge clk);
          if (!uc_fetch_ready) held++;
        end
      join
      check(fills == fills_before + 1, "fill of the busy bank written while the loop runs");
      fetch_uc_valid <= '0;
      repeat (10) @(posedge clk);
      check(held > 0, "lookups held while the fill takes its bank");
    end

    $display("== eviction notice of the line of block 0x1000");
    ic_uc_inv_valid <= 1'b1;
    ic_uc_inv_set   <= 6'h00;
    ic_uc_inv_way   <= 3'd0;
    @(posedge clk);
    ic_uc_inv_valid <= 1'b0;
    @(posedge clk);
    lookup(39'h1002, 3, 20, 1'b1, 39'h1020, 15);
    check(hit == 2'b00, "both entries of the line invalidated");
    lookup(39'h201a, 15, 22, 1'b0, '0, 0);
    check(hit == 2'b01, "entry of another line still hits");

    $display("== FENCE.I clears the cache");
    rs_valid      <= 1'b1;
    rs_flush      <= 1'b1;
    rs_flush_kind <= `AF_FLUSH_FENCEI;
    @(posedge clk);
    rs_valid <= 1'b0;
    rs_flush <= 1'b0;
    lookup(39'h201a, 15, 1, 1'b1, 39'h2022, 3);
    check(hit == 2'b00, "no hit after the clear");

    $display("== fill of the first entry after a restart that P2 overrode");
    rs_valid <= 1'b1;
    @(posedge clk);

    // Miss on the first lookup, which fetch presents after every restart
    rs_valid       <= 1'b0;
    fetch_uc_first <= 1'b1;
    lookup(39'h6000, 15, 20, 1'b0, '0, 0);
    fetch_uc_first <= 1'b0;
    check(hit == 2'b00, "first lookup after the restart misses");
    bpu_ovr_valid <= 1'b1;
    bpu_ovr_idx   <= 6'd20;
    @(posedge clk);
    bpu_ovr_valid <= 1'b0;
    repeat (3) @(posedge clk);
    fills_mark = fills;
    dec_uq_first <= 1'b1;
    group(20, 39'h6000, 4, 0, 3, 1'b1, 700);
    dec_uq_first <= 1'b0;
    drain_fills();
    check(fills == fills_mark, "no fill of the overridden first entry");
    lookup(39'h6000, 3, 21, 1'b0, '0, 0);
    check(hit == 2'b00, "overridden first entry misses");

    $display("== fill of a first entry after a restart whose successor P2 overrode");
    rs_valid <= 1'b1;
    @(posedge clk);

    // Miss on the first lookup, which fetch presents after every restart
    rs_valid       <= 1'b0;
    fetch_uc_first <= 1'b1;
    lookup(39'h6000, 15, 30, 1'b0, '0, 0);
    fetch_uc_first <= 1'b0;
    check(hit == 2'b00, "first lookup after the restart misses");
    bpu_ovr_valid <= 1'b1;
    bpu_ovr_idx   <= 6'd31;
    @(posedge clk);
    bpu_ovr_valid <= 1'b0;
    repeat (3) @(posedge clk);
    fills_mark = fills;
    dec_uq_first <= 1'b1;
    group(30, 39'h6000, 4, 0, 3, 1'b1, 700);
    dec_uq_first <= 1'b0;
    drain_fills();
    check(fills == fills_mark + 1, "fill of the first entry written");
    lookup(39'h6000, 3, 32, 1'b0, '0, 0);
    check(hit == 2'b01, "first entry hits after its fill");

    $display("== a group marked as read before its line's eviction starts no fill");
    fills_mark = fills;
    dec_uq_evicted <= 1'b1;
    group(41, 39'h7000, 3, 0, 3, 1'b1, 800);
    dec_uq_evicted <= 1'b0;
    drain_fills();
    check(fills == fills_mark, "no fill of the marked entry");
    lookup(39'h7000, 3, 42, 1'b0, '0, 0);
    check(hit == 2'b00, "marked entry misses");
    group(43, 39'h7000, 3, 0, 3, 1'b1, 800);
    drain_fills();
    check(fills == fills_mark + 1, "fill of the same entry unmarked written");
    lookup(39'h7000, 3, 44, 1'b0, '0, 0);
    check(hit == 2'b01, "unmarked entry hits after its fill");

    $display("== complete fills are kept over overrides and a restart");
    fills_mark = fills;
    group(50, 39'h8000, 3, 0, 2, 1'b1, 900);
    bpu_ovr_valid <= 1'b1;
    bpu_ovr_idx   <= 6'd52;
    @(posedge clk);
    bpu_ovr_valid <= 1'b0;
    @(posedge clk);
    bpu_ovr_valid <= 1'b1;
    @(posedge clk);
    bpu_ovr_valid <= 1'b0;
    group(53, 39'h8040, 2, 1, 2, 1'b1, 910);
    rs_valid <= 1'b1;
    @(posedge clk);
    rs_valid       <= 1'b0;
    fetch_uc_first <= 1'b1;
    lookup(39'h9000, 15, 54, 1'b0, '0, 0);
    fetch_uc_first <= 1'b0;
    drain_fills();
    check(fills == fills_mark + 2, "both fills written after the overrides and the restart");
    lookup(39'h8000, 2, 55, 1'b0, '0, 0);
    check(hit == 2'b01, "entry filled over the overrides hits");
    lookup(39'h8042, 2, 56, 1'b0, '0, 0);
    check(hit == 2'b01, "entry filled over the restart hits");

    $display("== a clear drops a fill that completes in its cycle");
    fills_mark = fills;
    group(57, 39'h8080, 3, 0, 2, 1'b1, 920);
    rs_valid      <= 1'b1;
    rs_flush      <= 1'b1;
    rs_flush_kind <= `AF_FLUSH_FENCEI;
    @(posedge clk);
    rs_valid <= 1'b0;
    rs_flush <= 1'b0;
    drain_fills();
    check(fills == fills_mark, "no fill written after the clear");
    lookup(39'h8080, 2, 58, 1'b0, '0, 0);
    check(hit == 2'b00, "entry of the cleared fill misses");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("af_uop_cache smoke test failed");
    $finish;
  end

endmodule
