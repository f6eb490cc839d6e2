// Micro-op cache checker

`include "af_defines.vh"

module af_uop_cache_chk #(
    parameter int SKID_ENTRY_W = `AF_UC_ENTRY_UOPS * `AF_UOP_W + `AF_OFF_W + `AF_FTQ_PTR_W +
    `AF_PC_W
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 rs_valid,
    input logic                                 rs_flush,
    input logic [              `AF_FLUSH_W-1:0] rs_flush_kind,
    input logic                                 bpu_ovr_valid,
    input logic [            `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input logic [                          1:0] fetch_uc_valid,
    input logic                                 uc_fetch_ready,
    input logic [               2*`AF_PC_W-1:0] fetch_uc_pc,
    input logic                                 fetch_uc_first,
    input logic [                          1:0] uc_fetch_hit,
    input logic [                          1:0] uc_uq_valid,
    input logic                                 uq_uc_take,
    input logic [          2*`AF_FTQ_PTR_W-1:0] uc_uq_ftq_idx,
    input logic [               2*`AF_PC_W-1:0] uc_uq_pc,
    input logic [                         15:0] uc_uq_uop_valid,
    input logic [                         15:0] uc_uq_uop_ent,
    input logic [             16*`AF_UOP_W-1:0] uc_uq_uop,
    input logic [                          1:0] uc_lk_valid,
    input logic                                 uc_fill_valid,
    input logic [                `AF_OFF_W-1:0] uc_fill_count,
    input logic [           2*`AF_UC_WAY_W-1:0] uc_fill_way,
    input logic [                          1:0] bank_read,
    input logic                                 fill_bank,
    input logic [            2*`AF_UC_WAYS-1:0] tag_wr_en,
    input logic [                          1:0] data_wr_pick,
    input logic [                          2:0] skid_count,
    input logic [                          2:0] skid_head,
    input logic [           5*SKID_ENTRY_W-1:0] skid_entries,
    input logic [          2*`AF_FTQ_PTR_W-1:0] lk_idx,
    input logic [2*`AF_UC_SETS*`AF_UC_WAYS-1:0] valid_bits,
    input logic [2*`AF_UC_SETS*`AF_UC_WAYS-1:0] line_hi_bits,
    input logic [2*`AF_UC_SETS*`AF_UC_WAYS*`AF_IC_WAY_W-1:0] ic_way_bits,
    input logic                                 write_due,
    input logic                                 ic_uc_inv_valid,
    input logic [             `AF_IC_SET_W-1:0] ic_uc_inv_set,
    input logic [             `AF_IC_WAY_W-1:0] ic_uc_inv_way
);

  localparam int I = `AF_FTQ_PTR_W;
  localparam int P = `AF_PC_W;
  localparam int WAYS = `AF_UC_WAYS;
  localparam int SKID_DEPTH = 5;

  function automatic logic younger(input logic [I-1:0] idx, input logic [I-1:0] base);
    logic [I-1:0] diff;
    diff = idx - base;
    return (diff != '0) && !diff[I-1];
  endfunction

  wire clear = rs_valid && rs_flush &&
      (rs_flush_kind == `AF_FLUSH_FENCEI || rs_flush_kind == `AF_FLUSH_XLATE);
  wire offer_take = uc_uq_valid[0] && uq_uc_take;
  wire [1:0] bank_writes = {|tag_wr_en[WAYS+:WAYS], |tag_wr_en[0+:WAYS]};

  // Lookups from fetch
  a_lookup_order :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_uc_valid[1] |-> fetch_uc_valid[0]);

  a_lookup_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_uc_valid == 2'b11 && fetch_uc_pc[5] == fetch_uc_pc[P+5] |->
      fetch_uc_pc[P-1:5] == fetch_uc_pc[2*P-1:P+5])
  else $error("af_uop_cache_chk: two lookups of one bank name different blocks");

  a_first_never_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_uc_valid[0] && fetch_uc_first |-> uc_fetch_ready);

  a_hit_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) (uc_fetch_hit & ~uc_lk_valid) == 2'b00);

  // Room behind the offer for every lookup in flight
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_count + uc_lk_valid[0] + uc_lk_valid[1] <= SKID_DEPTH)
  else $error("af_uop_cache_chk: skid overflow");

  // Offer toward the queue
  a_offer_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_uq_valid[1] |-> uc_uq_valid[0] && uc_uq_ftq_idx[I+:I] == uc_uq_ftq_idx[0+:I] + 1'b1);

  // Lanes contiguous, entry 0's lanes first
  wire [15:0] lead_lanes = uc_uq_uop_valid & ~uc_uq_uop_ent;

  a_offer_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (uc_uq_uop_valid & (uc_uq_uop_valid + 1'b1)) == '0 &&
      (lead_lanes & (lead_lanes + 1'b1)) == '0 && (uc_uq_uop_ent & ~uc_uq_uop_valid) == '0);

  // An entry may bring no micro-op when its requested end is below its key
  // start, so only entry 1's lanes are tied to its valid bit
  a_offer_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      (uc_uq_uop_valid == '0 || uc_uq_valid[0]) &&
      ((uc_uq_uop_ent & uc_uq_uop_valid) == '0 || uc_uq_valid[1]));

  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_uq_valid[0] && !uq_uc_take && !rs_valid |=>
      $stable(
      uc_uq_valid
  ) && $stable(
      uc_uq_ftq_idx
  ) && $stable(
      uc_uq_pc
  ) && $stable(
      uc_uq_uop_valid
  ) && $stable(
      uc_uq_uop_ent
  ) && $stable(
      uc_uq_uop
  ))
  else $error("af_uop_cache_chk: offer changed while not taken");

  a_quiet_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid |=> uc_uq_valid == 2'b00);

  // Fetch sends only entries that P2 has passed, and the first entry after a
  // restart, so no entry held here is younger than an override
  function automatic logic skid_younger(input logic [I-1:0] base);
    logic [2:0] slot;
    skid_younger = 1'b0;
    for (int n = 0; n < SKID_DEPTH; n++) begin
      slot = 3'((int'(skid_head) + n) % SKID_DEPTH);
      if (n < int'(skid_count) && younger(skid_entries[slot*SKID_ENTRY_W+P+:I], base))
        skid_younger = 1'b1;
    end
  endfunction

  a_nothing_younger_than_override :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_ovr_valid |->
      !(uc_uq_valid[0] && younger(
      uc_uq_ftq_idx[0+:I], bpu_ovr_idx
  )) && !(uc_uq_valid[1] && younger(
      uc_uq_ftq_idx[I+:I], bpu_ovr_idx
  )) && !(uc_lk_valid[0] && younger(
      lk_idx[0+:I], bpu_ovr_idx
  )) && !(uc_lk_valid[1] && younger(
      lk_idx[I+:I], bpu_ovr_idx
  )) && !skid_younger(
      bpu_ovr_idx
  ))
  else $error("af_uop_cache_chk: entry younger than an override held");

  // Entries held at one time are all live in the FTQ, so each one must be
  // younger than the one before it: the offer, the skid from its head, and
  // the lookups in their result cycle. A compare with an entry already taken
  // would not hold, because many decode-path entries may pass in between.
  function automatic logic held_in_order();
    logic         seen;
    logic [I-1:0] prev;
    logic [  2:0] slot;
    logic [I-1:0] idx;
    held_in_order = 1'b1;
    seen = 1'b0;
    prev = '0;
    for (int n = 0; n < 2 + SKID_DEPTH + 2; n++) begin
      logic present;
      present = 1'b0;
      idx = '0;
      if (n < 2) begin
        present = uc_uq_valid[n];
        idx = uc_uq_ftq_idx[n*I+:I];
      end else if (n < 2 + SKID_DEPTH) begin
        slot = 3'((int'(skid_head) + n - 2) % SKID_DEPTH);
        present = (n - 2) < int'(skid_count);
        idx = skid_entries[slot*SKID_ENTRY_W+P+:I];
      end else begin
        present = uc_lk_valid[n-2-SKID_DEPTH];
        idx = lk_idx[(n-2-SKID_DEPTH)*I+:I];
      end
      if (present) begin
        if (seen && !younger(idx, prev)) held_in_order = 1'b0;
        seen = 1'b1;
        prev = idx;
      end
    end
  endfunction

  a_held_ftq_order :
  assert property (@(posedge clk) disable iff (!rst_n) held_in_order())
  else $error("af_uop_cache_chk: entries held out of FTQ order");

  // Fill writes
  a_one_fill_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bank_writes != 2'b11);

  a_fill_ways :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      tag_wr_en
  ) <= 2 && (uc_fill_valid == (tag_wr_en != '0)));

  a_fill_two_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_fill_valid && uc_fill_count > `AF_UC_WAY_UOPS |->
      uc_fill_way[0+:3] != uc_fill_way[3+:3]);

  a_fill_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_fill_valid |-> uc_fill_count >= 1 && uc_fill_count <= `AF_UC_ENTRY_UOPS);

  a_no_fill_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> tag_wr_en == '0)
  else $error("af_uop_cache_chk: fill written in the cycle of a clear");

  a_fill_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) uc_fill_valid |-> !bank_read[fill_bank])
  else $error("af_uop_cache_chk: fill written in a bank that a lookup takes");

  // The data RAM address follows the write pick, so the pick must be set
  // in each write of a bank and clear in each read of it
  a_data_addr_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_writes & ~data_wr_pick) == 2'b00) && ((bank_read & data_wr_pick) == 2'b00))
  else $error("af_uop_cache_chk: data RAM address picks the wrong set");

  // The data RAM address ignores first lookups. No fill is chosen from a
  // restart until fetch presents a lookup, so none is due at the first one.
  a_no_write_at_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_due && fetch_uc_first))
  else $error("af_uop_cache_chk: fill write due in the cycle of a first lookup");

  // A clear wins over a fill in its cycle
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> valid_bits == '0)
  else $error("af_uop_cache_chk: entry valid after a clear");

  // No valid entry names an evicted line from the second cycle after its
  // notice. A fill from the line's new contents cannot be written that soon.
  logic [1:0] notice_valid;
  logic [2*`AF_IC_SET_W-1:0] notice_set;
  logic [2*`AF_IC_WAY_W-1:0] notice_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_valid <= 2'b00;
    end else begin
      notice_valid <= {notice_valid[0], ic_uc_inv_valid};
    end
    notice_set <= {notice_set[0+:`AF_IC_SET_W], ic_uc_inv_set};
    notice_way <= {notice_way[0+:`AF_IC_WAY_W], ic_uc_inv_way};
  end

  function automatic logic names_line(input logic [`AF_IC_SET_W-1:0] set,
                                      input logic [`AF_IC_WAY_W-1:0] way);
    int slot;
    names_line = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int entry_way = 0; entry_way < WAYS; entry_way++) begin
        slot = (bank * `AF_UC_SETS + int'(set[`AF_IC_SET_W-2:0])) * WAYS + entry_way;
        if (valid_bits[slot] && line_hi_bits[slot] == set[`AF_IC_SET_W-1] &&
            ic_way_bits[slot*`AF_IC_WAY_W+:`AF_IC_WAY_W] == way) begin
          names_line = 1'b1;
        end
      end
    end
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && notice_valid[1]) begin
      a_evicted_gone :
      assert (!names_line(
          notice_set[`AF_IC_SET_W+:`AF_IC_SET_W], notice_way[`AF_IC_WAY_W+:`AF_IC_WAY_W]
      ))
      else $error("af_uop_cache_chk: entry of an evicted line valid two cycles after its notice");
    end
  end

  // Nothing offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> uc_uq_valid == 2'b00);

  // Exercise
  c_pair_taken :
  cover property (@(posedge clk) disable iff (!rst_n) uc_uq_valid == 2'b11 && uq_uc_take);

  c_pair_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      uc_uq_valid == 2'b11 && uq_uc_take ##1 uc_uq_valid == 2'b11 && uq_uc_take);

  c_two_way_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      uc_fill_valid && uc_fill_count > `AF_UC_WAY_UOPS);

  c_fill_held_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_uc_valid[0] && !uc_fetch_ready);

endmodule

bind af_uop_cache af_uop_cache_chk u_uop_cache_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rs_valid       (rs_valid),
    .rs_flush       (rs_flush),
    .rs_flush_kind  (rs_flush_kind),
    .bpu_ovr_valid  (bpu_ovr_valid),
    .bpu_ovr_idx    (bpu_ovr_idx),
    .fetch_uc_valid (fetch_uc_valid),
    .uc_fetch_ready (uc_fetch_ready),
    .fetch_uc_pc    (fetch_uc_pc),
    .fetch_uc_first (fetch_uc_first),
    .uc_fetch_hit   (uc_fetch_hit),
    .uc_uq_valid    (uc_uq_valid),
    .uq_uc_take     (uq_uc_take),
    .uc_uq_ftq_idx  (uc_uq_ftq_idx),
    .uc_uq_pc       (uc_uq_pc),
    .uc_uq_uop_valid(uc_uq_uop_valid),
    .uc_uq_uop_ent  (uc_uq_uop_ent),
    .uc_uq_uop      (uc_uq_uop),
    .uc_lk_valid    (uc_lk_valid),
    .uc_fill_valid  (uc_fill_valid),
    .uc_fill_count  (uc_fill_count),
    .uc_fill_way    (uc_fill_way),
    .bank_read      (bank_read),
    .fill_bank      (w_bank_reg),
    .tag_wr_en      (tag_wr_en),
    .data_wr_pick   (data_wr_pick),
    .skid_count     (skid_count),
    .skid_head      (u_out.skid_head_reg),
    .skid_entries   (u_out.skid_reg),
    .lk_idx         (lk_idx_reg),
    .valid_bits     (valid_reg),
    .line_hi_bits   (line_hi_reg),
    .ic_way_bits    (ic_way_reg),
    .write_due      (write_reg),
    .ic_uc_inv_valid(ic_uc_inv_valid),
    .ic_uc_inv_set  (ic_uc_inv_set),
    .ic_uc_inv_way  (ic_uc_inv_way)
);
