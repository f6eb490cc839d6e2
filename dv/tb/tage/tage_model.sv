// Direction predictor reference model

package tage_model_pkg;

  localparam int TABLES = 4;
  localparam bit [2:0] KIND_COND = 3'd1;

  // Rows and lookup values captured by a read of one bank
  typedef struct {
    bit        valid;
    bit [33:0] block;
    bit [63:0] hist;
    bit [31:0] bim_row;
    bit [31:0] tag_row [TABLES];
    bit [ 1:0] useful  [TABLES];
    bit [ 7:0] idx     [TABLES];
    bit [ 7:0] tag     [TABLES];
  } read_t;

  // Rows computed by a training, written by trn_wr
  typedef struct {
    bit        active;
    bit        bank;
    bit [ 8:0] bim_idx;
    bit [31:0] bim_new;
    bit        bim_need;
    bit [ 7:0] idx      [TABLES];
    bit [31:0] tag_new  [TABLES];
    bit        tag_need [TABLES];
    bit [ 1:0] use_new  [TABLES];
    bit        use_need [TABLES];
    bit        clear;
    bit        need;
  } hold_t;

  // Write ports of one cycle
  typedef struct {
    bit [  1:0] bim_en;
    bit [  8:0] bim_row;
    bit [ 31:0] bim_data;
    bit [  7:0] tag_en;
    bit [ 31:0] tag_row;
    bit [127:0] tag_data;
    bit [  7:0] use_en;
    bit [ 31:0] use_row;
    bit [  7:0] use_data;
    bit         clear;
  } writes_t;

  function automatic int hist_len(int t);
    return 8 << t;
  endfunction

  function automatic bit [7:0] fold(bit [63:0] hist, int len, int width);
    bit [63:0] masked;
    bit [ 7:0] result;
    masked = len == 64 ? hist : hist & ((64'd1 << len) - 64'd1);
    result = '0;
    for (int i = 0; i < len; i += width) begin
      result ^= 8'((masked >> i) & ((64'd1 << width) - 64'd1));
    end
    return result;
  endfunction

  function automatic bit [7:0] table_idx(bit [33:0] block, bit [63:0] hist, int t);
    bit [32:0] b;
    b = block[33:1];
    return b[7:0] ^ b[15:8] ^ fold(hist, hist_len(t), 8);
  endfunction

  function automatic bit [7:0] table_tag(bit [33:0] block, bit [63:0] hist, int t);
    bit [32:0] b;
    bit [ 7:0] folded;
    b      = block[33:1];
    folded = fold(hist, hist_len(t), 7);
    return b[15:8] ^ b[23:16] ^ {folded[6:0], 1'b0};
  endfunction

  function automatic bit [15:0] slot_of(bit [31:0] row, int s);
    return row[16*s+:16];
  endfunction

  function automatic bit [15:0] make_slot(bit [7:0] tag, bit [3:0] off, bit [2:0] ctr);
    return {ctr, off, tag, 1'b1};
  endfunction

  class tage_model;
    int unsigned period;
    bit   [31:0] bim         [2][512];
    bit   [31:0] tag_rows    [2][TABLES][256];
    bit   [ 1:0] useful      [2][TABLES][256];
    int unsigned cond_count;
    read_t       rd          [2];
    hold_t       hold;

    // Events reached, for the directed cases
    int          allocs      [TABLES];
    int          alloc_fails;
    int          useful_sets;
    int          useful_drops;
    int          bim_only;
    int          clears;

    function void clear_stats();
      foreach (allocs[t]) allocs[t] = 0;
      alloc_fails  = 0;
      useful_sets  = 0;
      useful_drops = 0;
      bim_only     = 0;
      clears       = 0;
    endfunction

    function new(int unsigned reset_log);
      period = 1 << reset_log;
      foreach (bim[b, r]) bim[b][r] = '0;
      foreach (tag_rows[b, t, r]) tag_rows[b][t][r] = '0;
      reset();
    endfunction

    // Control state only; the RAMs keep their rows
    function void reset();
      foreach (useful[b, t, r]) useful[b][t][r] = '0;
      cond_count = 0;
      rd[0].valid = 1'b0;
      rd[1].valid = 1'b0;
      hold.active = 1'b0;
    endfunction

    function void lookup(bit bank, bit [33:0] block, bit [63:0] hist);
      rd[bank].valid   = 1'b1;
      rd[bank].block   = block;
      rd[bank].hist    = hist;
      rd[bank].bim_row = bim[bank][block[9:1]];
      for (int t = 0; t < TABLES; t++) begin
        rd[bank].idx[t]     = table_idx(block, hist, t);
        rd[bank].tag[t]     = table_tag(block, hist, t);
        rd[bank].tag_row[t] = tag_rows[bank][t][rd[bank].idx[t]];
        rd[bank].useful[t]  = useful[bank][t][rd[bank].idx[t]];
      end
    endfunction

    // Slot of table t that hits at offset o, or -1
    function int hit_slot(read_t r, int t, bit [3:0] off);
      for (int s = 0; s < 2; s++) begin
        bit [15:0] slot;
        slot = slot_of(r.tag_row[t], s);
        if (slot[0] && slot[8:1] == r.tag[t] && slot[12:9] == off) return s;
      end
      return -1;
    endfunction

    // Provider and alternate: table number, or -1 for the bimodal counter
    function void providers(read_t r, bit [3:0] off, output int provider, output int provider_slot,
                            output int alternate, output int alternate_slot);
      provider       = -1;
      provider_slot  = -1;
      alternate      = -1;
      alternate_slot = -1;
      for (int t = TABLES - 1; t >= 0; t--) begin
        int s;
        s = hit_slot(r, t, off);
        if (s >= 0) begin
          if (provider < 0) begin
            provider      = t;
            provider_slot = s;
          end else if (alternate < 0) begin
            alternate      = t;
            alternate_slot = s;
          end
        end
      end
    endfunction

    function bit [2:0] tagged_ctr(read_t r, int t, int s);
      bit [15:0] slot;
      slot = slot_of(r.tag_row[t], s);
      return slot[15:13];
    endfunction

    function bit [1:0] bim_ctr(read_t r, bit [3:0] off);
      return r.bim_row[2*off+:2];
    endfunction

    function bit predicts(read_t r, int t, int s, bit [3:0] off);
      if (t < 0) return bim_ctr(r, off) >= 2;
      return tagged_ctr(r, t, s) >= 4;
    endfunction

    function void predict(bit bank, output bit [15:0] taken, output bit [15:0] quiet);
      for (int o = 0; o < 16; o++) begin
        int p, ps, a, as;
        bit dir;
        bit same_alt;
        providers(rd[bank], o, p, ps, a, as);
        dir      = predicts(rd[bank], p, ps, o);
        taken[o] = dir;
        if (p < 0) begin
          quiet[o] = dir ? bim_ctr(rd[bank], o) == 3 : bim_ctr(rd[bank], o) == 0;
        end else begin
          same_alt = predicts(rd[bank], a, as, o) == dir;
          quiet[o] = (dir ? tagged_ctr(rd[bank], p, ps) == 7 : tagged_ctr(rd[bank], p, ps) == 0)
              && (same_alt || rd[bank].useful[p][ps]);
        end
      end
    endfunction

    function bit any_useful();
      foreach (useful[b, t, r]) if (useful[b][t][r] != 0) return 1'b1;
      return 1'b0;
    endfunction

    // Compute and hold the new rows from the bank's latest read
    function void train(bit bank, bit [3:0] off, bit [2:0] kind, bit dir, bit btb_hit);
      read_t r;
      int p, ps, a, as;
      bit pred;
      r                = rd[bank];
      hold             = '{default: '0};
      hold.active      = 1'b1;
      hold.bank        = bank;
      hold.bim_idx     = r.block[9:1];
      hold.bim_new     = r.bim_row;
      for (int t = 0; t < TABLES; t++) begin
        hold.idx[t]     = r.idx[t];
        hold.tag_new[t] = r.tag_row[t];
        hold.use_new[t] = r.useful[t];
      end

      if (kind == KIND_COND) begin
        cond_count++;
        if (cond_count == period) begin
          cond_count = 0;
          hold.clear = 1'b1;
          clears++;
        end

        if (!btb_hit) begin
          if (dir) hold.bim_new[2*off+:2] = 2'd2;
          bim_only++;
        end else begin
          providers(r, off, p, ps, a, as);
          pred = predicts(r, p, ps, off);

          // Provider counter
          if (p < 0) begin
            bit [1:0] ctr;
            ctr = bim_ctr(r, off);
            if (dir && ctr != 3) ctr++;
            if (!dir && ctr != 0) ctr--;
            hold.bim_new[2*off+:2] = ctr;
          end else begin
            bit [2:0] ctr;
            ctr = tagged_ctr(r, p, ps);
            if (dir && ctr != 7) ctr++;
            if (!dir && ctr != 0) ctr--;
            hold.tag_new[p][16*ps+13+:3] = ctr;

            // Useful bit when the alternate disagrees
            if (predicts(r, a, as, off) != pred) begin
              hold.use_new[p][ps] = pred == dir;
              if (pred == dir && !r.useful[p][ps]) useful_sets++;
            end
          end

          // Allocation above a wrong provider
          if (pred != dir) begin
            int target_table;
            int target_slot;
            target_table = -1;
            for (int t = p + 1; t < TABLES && target_table < 0; t++) begin
              for (int s = 0; s < 2; s++) begin
                bit [15:0] slot;
                slot = slot_of(r.tag_row[t], s);
                if (!r.useful[t][s] && !slot[0] && target_table < 0) begin
                  target_table = t;
                  target_slot  = s;
                end
              end
              for (int s = 0; s < 2; s++) begin
                if (!r.useful[t][s] && target_table < 0) begin
                  target_table = t;
                  target_slot  = s;
                end
              end
            end
            if (target_table >= 0) begin
              hold.tag_new[target_table][16*target_slot+:16] =
                  make_slot(r.tag[target_table], off, dir ? 3'd4 : 3'd3);
              hold.use_new[target_table][target_slot] = 1'b0;
              allocs[target_table]++;
            end else if (p < TABLES - 1) begin
              for (int t = p + 1; t < TABLES; t++) hold.use_new[t] = 2'b00;
              alloc_fails++;
              useful_drops++;
            end
          end
        end
      end

      hold.bim_need = hold.bim_new != r.bim_row;
      hold.need     = hold.bim_need;
      for (int t = 0; t < TABLES; t++) begin
        hold.tag_need[t] = hold.tag_new[t] != r.tag_row[t];
        hold.use_need[t] = hold.use_new[t] != r.useful[t];
        hold.need |= hold.tag_need[t] | hold.use_need[t];
      end
      if (hold.clear) hold.need = 1'b1;
    endfunction

    // Write ports expected for a training write
    function writes_t train_writes();
      writes_t w;
      w = '{default: '0};
      if (!hold.active) return w;
      if (hold.bim_need) begin
        w.bim_en[hold.bank] = 1'b1;
        w.bim_row           = hold.bim_idx;
        w.bim_data          = hold.bim_new;
      end
      for (int t = 0; t < TABLES; t++) begin
        if (hold.tag_need[t]) begin
          w.tag_en[4*hold.bank+t] = 1'b1;
          w.tag_row[8*t+:8]       = hold.idx[t];
          w.tag_data[32*t+:32]    = hold.tag_new[t];
        end
        if (hold.use_need[t]) begin
          w.use_en[4*hold.bank+t] = 1'b1;
          w.use_row[8*t+:8]       = hold.idx[t];
          w.use_data[2*t+:2]      = hold.use_new[t];
        end
      end
      w.clear = hold.clear;
      return w;
    endfunction

    // Apply the writes of one clock edge; the periodic clear wins over the
    // training's own useful write
    function void apply_write(bit walk, bit [7:0] walk_row, bit trn_wr);
      if (walk) begin
        for (int b = 0; b < 2; b++) begin
          bim[b][walk_row]       = '0;
          bim[b][256+walk_row]   = '0;
          for (int t = 0; t < TABLES; t++) tag_rows[b][t][walk_row] = '0;
        end
      end
      if (trn_wr && hold.active) begin
        if (hold.bim_need) bim[hold.bank][hold.bim_idx] = hold.bim_new;
        for (int t = 0; t < TABLES; t++) begin
          if (hold.tag_need[t]) tag_rows[hold.bank][t][hold.idx[t]] = hold.tag_new[t];
          if (hold.use_need[t]) useful[hold.bank][t][hold.idx[t]] = hold.use_new[t];
        end
        if (hold.clear) foreach (useful[b, t, r]) useful[b][t][r] = '0;
        hold.active = 1'b0;
      end
    endfunction
  endclass

endpackage
