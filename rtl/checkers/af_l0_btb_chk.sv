// Linked L0 BTB checker

`include "af_defines.vh"

module af_l0_btb_chk #(
    parameter int DUAL_TAKEN_EN = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      l0_rd1_valid,
    input logic                      l0_rd1_cam,
    input logic [  `AF_L0_IDX_W-1:0] l0_rd1_idx,
    input logic [   `AF_BLOCK_W-1:0] l0_rd1_block,
    input logic [     `AF_OFF_W-1:0] l0_rd1_off,
    input logic                      l0_hit1,
    input logic [  `AF_L0_IDX_W-1:0] l0_hit1_idx,
    input logic [     `AF_OFF_W-1:0] l0_e1_end_off,
    input logic [               2:0] l0_e1_hw_len,
    input logic [     `AF_OFF_W-1:0] l0_e1_next_off,
    input logic [    `AF_KIND_W-1:0] l0_e1_kind,
    input logic                      l0_e1_taken,
    input logic [      `AF_PC_W-1:0] l0_e1_target,
    input logic                      l0_e1_link_valid,
    input logic [  `AF_L0_IDX_W-1:0] l0_e1_link,
    input logic                      l0_rd2_en,
    input logic [  `AF_L0_IDX_W-1:0] l0_rd2_idx,
    input logic                      l0_hit2,
    input logic [  `AF_L0_IDX_W-1:0] l0_hit2_idx,
    input logic [     `AF_OFF_W-1:0] l0_e2_end_off,
    input logic [               2:0] l0_e2_hw_len,
    input logic [     `AF_OFF_W-1:0] l0_e2_next_off,
    input logic [    `AF_KIND_W-1:0] l0_e2_kind,
    input logic                      l0_e2_taken,
    input logic [      `AF_PC_W-1:0] l0_e2_target,
    input logic                      l0_e2_link_valid,
    input logic [  `AF_L0_IDX_W-1:0] l0_e2_link,
    input logic [               2:0] l0_wr_req,
    input logic [ 3*`AF_BLOCK_W-1:0] l0_wr_block,
    input logic [   3*`AF_OFF_W-1:0] l0_wr_end_off,
    input logic [           3*3-1:0] l0_wr_hw_len,
    input logic [   3*`AF_OFF_W-1:0] l0_wr_next_off,
    input logic [  3*`AF_KIND_W-1:0] l0_wr_kind,
    input logic [               2:0] l0_wr_taken,
    input logic [    3*`AF_PC_W-1:0] l0_wr_target,
    input logic [               1:0] l0_upd_change,
    input logic [               1:0] l0_wr_valid,
    input logic [2*`AF_L0_IDX_W-1:0] l0_wr_idx,
    input logic [               1:0] l0_wr_alloc,
    input logic [`AF_L0_ENTRIES-1:0] valid,
    input logic [   `AF_BLOCK_W-1:0] block           [`AF_L0_ENTRIES],
    input logic [     `AF_OFF_W-1:0] end_off         [`AF_L0_ENTRIES],
    input logic [               2:0] hw_len          [`AF_L0_ENTRIES],
    input logic [     `AF_OFF_W-1:0] next_off        [`AF_L0_ENTRIES],
    input logic [    `AF_KIND_W-1:0] kind            [`AF_L0_ENTRIES],
    input logic [`AF_L0_ENTRIES-1:0] taken,
    input logic [      `AF_PC_W-1:0] target          [`AF_L0_ENTRIES],
    input logic [`AF_L0_ENTRIES-1:0] link_valid,
    input logic [  `AF_L0_IDX_W-1:0] link            [`AF_L0_ENTRIES],
    input logic [  `AF_L0_IDX_W-1:0] rr_ptr,
    input logic [  `AF_L0_IDX_W-1:0] rr_plus1,
    input logic [  `AF_L0_IDX_W-1:0] rr_plus2,
    input logic [`AF_L0_ENTRIES-1:0] rr_vec,
    input logic [    `AF_L0_IDX_W:0] fill,
    input logic [  `AF_L0_IDX_W-1:0] fill_plus1,
    input logic [`AF_L0_ENTRIES-1:0] fill_vec
);

  localparam int PC_W = `AF_PC_W;
  localparam int BLOCK_W = `AF_BLOCK_W;
  localparam int BLOCK_LSB = PC_W - BLOCK_W;
  localparam int OFF_W = `AF_OFF_W;
  localparam int HW_LEN_W = 3;
  localparam int KIND_W = `AF_KIND_W;
  localparam int ENTRIES = `AF_L0_ENTRIES;
  localparam int IDX_W = `AF_L0_IDX_W;
  localparam int P2_REQ = 2;

  // Entry contents compared as one word
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [OFF_W-1:0] end_off;
    logic [HW_LEN_W-1:0] hw_len;
    logic [OFF_W-1:0] next_off;
    logic [KIND_W-1:0] kind;
    logic taken;
    logic [PC_W-1:0] target;
  } entry_t;

  entry_t cur[ENTRIES];
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      cur[e] = '{block[e], end_off[e], hw_len[e], next_off[e], kind[e], taken[e], target[e]};
    end
  end

  function automatic entry_t request(input int r);
    return
    '{
        l0_wr_block[r*BLOCK_W+:BLOCK_W],
        l0_wr_end_off[r*OFF_W+:OFF_W],
        l0_wr_hw_len[r*HW_LEN_W+:HW_LEN_W],
        l0_wr_next_off[r*OFF_W+:OFF_W],
        l0_wr_kind[r*KIND_W+:KIND_W],
        l0_wr_taken[r],
        l0_wr_target[r*PC_W+:PC_W]
    }
    ;
  endfunction

  // Previous cycle's entries and writes
  entry_t prev[ENTRIES];
  logic [ENTRIES-1:0] prev_valid;
  logic [ENTRIES-1:0] prev_link_valid;
  logic [IDX_W-1:0] prev_link[ENTRIES];
  logic [1:0] wrote;
  logic [IDX_W-1:0] wrote_idx[2];
  logic [1:0] wrote_alloc;
  entry_t wrote_entry[2];
  logic [1:0] changed;
  logic [ENTRIES-1:0] prev_invalid;
  logic live;

  // Requests held for their write cycle
  logic upd_sel;
  logic [2:0] held_req;
  entry_t held[3];
  always_ff @(posedge clk) begin
    held_req <= rst_n ? {l0_wr_req[2], l0_wr_req[1] && !l0_upd_change[0], l0_wr_req[0]} : 3'b000;
    for (int r = 0; r < 3; r++) held[r] <= request(r);
  end

  always_ff @(posedge clk) begin
    live <= rst_n;
    prev <= cur;
    prev_valid <= valid;
    prev_link_valid <= link_valid;
    prev_link <= link;
    wrote <= l0_wr_valid;
    wrote_idx[0] <= l0_wr_idx[IDX_W-1:0];
    wrote_idx[1] <= l0_wr_idx[2*IDX_W-1:IDX_W];
    wrote_alloc <= l0_wr_alloc;
    wrote_entry[0] <= held[int'(upd_sel)];
    wrote_entry[1] <= held[P2_REQ];
    changed <= l0_upd_change;
    prev_invalid <= ~valid;
  end

  // Full compare of port 1, written out from the lookup rule
  logic cam_hit;
  logic [IDX_W-1:0] cam_idx;
  always_comb begin
    cam_hit = 1'b0;
    cam_idx = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid[e] && block[e] == l0_rd1_block && l0_rd1_off <= end_off[e]) begin
        cam_hit = 1'b1;
        cam_idx = IDX_W'(e);
      end
    end
  end

  // Every antecedent also samples rst_n. disable iff sees the current value of
  // rst_n, so it misses a one-cycle reset that ends at the sampling edge.

  // One entry per block, and every link names the entry of its target's block
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic duplicate;
    always_comb begin
      duplicate = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (j != e && valid[j] && block[j] == block[e]) duplicate = 1'b1;
      end
    end

    a_one_per_block :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && valid[e] |-> !duplicate)
    else $error("af_l0_btb_chk: entry %0d shares its block with another entry", e);

    if (e > 0) begin : g_prefix
      a_valid_prefix :
      assert property (@(posedge clk) disable iff (!rst_n) rst_n && valid[e] |-> valid[e-1])
      else $error("af_l0_btb_chk: entry %0d is valid above an invalid entry", e);
    end

    a_link_target :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && link_valid[e] |->
        valid[e] && valid[link[e]] && block[link[e]] == target[e][PC_W-1:BLOCK_LSB])
    else $error("af_l0_btb_chk: link of entry %0d does not name its target's block", e);

    // Only the written entries change, apart from links cleared for a victim
    a_untouched :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && live && !(wrote[0] && wrote_idx[0] == IDX_W'(e)) &&
        !(wrote[1] && wrote_idx[1] == IDX_W'(e)) |->
        valid[e] == prev_valid[e] && (!valid[e] || cur[e] == prev[e]) &&
        (!link_valid[e] || prev_link_valid[e] && link[e] == prev_link[e]))
    else $error("af_l0_btb_chk: entry %0d changed without a write", e);

    a_link_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && live && prev_link_valid[e] && !link_valid[e] &&
        !(wrote[0] && wrote_idx[0] == IDX_W'(e)) && !(wrote[1] && wrote_idx[1] == IDX_W'(e)) |->
        (wrote[0] && wrote_alloc[0] && wrote_idx[0] == prev_link[e]) ||
        (wrote[1] && wrote_alloc[1] && wrote_idx[1] == prev_link[e]))
    else $error("af_l0_btb_chk: link of entry %0d cleared without its target's eviction", e);
  end

  // Writes carry their request and happen only on a change
  for (genvar p = 0; p < 2; p++) begin : g_port
    a_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && live && wrote[p] |-> valid[wrote_idx[p]] && cur[wrote_idx[p]] == wrote_entry[p])
    else $error("af_l0_btb_chk: write port %0d left entry %0d unlike its request", p, wrote_idx[p]);

    // A victim is the lowest invalid entry when there is one for this port.
    // With both ports allocating, P2 takes the lowest invalid entry first.
    a_victim :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && live && wrote[p] && wrote_alloc[p] && |prev_invalid &&
        (p == 1 || !(wrote[1] && wrote_alloc[1]) || $countones(
        prev_invalid
    ) > 1) |-> prev_invalid[wrote_idx[p]])
    else $error("af_l0_btb_chk: write port %0d allocated a valid entry with one free", p);
  end

  a_victim_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_wr_valid[0] && l0_wr_alloc[0] && !l0_wr_alloc[1] && |(~valid) |->
      (~valid & ((ENTRIES'(1) << l0_wr_idx[IDX_W-1:0]) - 1'b1)) == '0)
  else $error("af_l0_btb_chk: update victim is not the lowest invalid entry");

  a_victim_rr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_wr_valid[0] && l0_wr_alloc[0] && !l0_wr_valid[1] && &valid |->
      l0_wr_idx[IDX_W-1:0] == rr_ptr ##1 rr_ptr == $past(
      rr_ptr
  ) + 1'b1)
  else $error("af_l0_btb_chk: update victim is not at the round-robin pointer");

  // Copies of the pointer and the fill count follow them
  a_victim_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> rr_plus1 == rr_ptr + 1'b1 && rr_plus2 == rr_ptr + 2'd2 &&
      rr_vec == ENTRIES'(1) << rr_ptr && fill_plus1 == IDX_W'(fill) + 1'b1 &&
      fill_vec == ENTRIES'(1) << IDX_W'(fill))
  else $error("af_l0_btb_chk: a victim candidate copy differs from its pointer");

  // Requests and reports agree
  a_change_req :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> (l0_upd_change & ~l0_wr_req[1:0]) == '0)
  else $error("af_l0_btb_chk: change reported for an idle request");


  // Whether a request finds its entry already as the write would leave it,
  // link included
  function automatic logic unchanged(input entry_t want);
    logic found = 1'b0;
    logic [IDX_W-1:0] found_idx = '0;
    logic same = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid[e] && block[e] == want.target[PC_W-1:BLOCK_LSB]) begin
        found = 1'b1;
        found_idx = IDX_W'(e);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid[e] && cur[e] == want &&
          (link_valid[e] ? found && link[e] == found_idx : !found)) begin
        same = 1'b1;
      end
    end
    return same;
  endfunction

  logic [2:0] req_unchanged;
  logic [2:0] held_unchanged;
  logic [2:0] held_change;
  always_comb begin
    for (int r = 0; r < 3; r++) begin
      req_unchanged[r] = unchanged(request(r));
      held_unchanged[r] = unchanged(held[r]);
      held_change[r] = held_req[r] && !held_unchanged[r];
    end
  end

  // The update port writes request 0 when it changes the L0 in the write
  // cycle, else request 1
  assign upd_sel = !held_change[0];

  // The change report of the request cycle is judged on the entries then
  for (genvar r = 0; r < 2; r++) begin : g_change
    a_change :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && l0_wr_req[r] |-> l0_upd_change[r] == !req_unchanged[r])
    else $error("af_l0_btb_chk: request %0d change report differs from the entries", r);
  end

  // Writes happen in the write cycle exactly on a change, judged on the
  // entries as they are then, before that cycle's victims. A write whose new
  // link is dropped for naming the other port's victim may therefore leave
  // its entry as it was.
  a_upd_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> l0_wr_valid[0] == (held_change[1:0] != 2'b00 && !(l0_wr_valid[1] &&
      held[P2_REQ].block == held[int'(upd_sel)].block)))
  else $error("af_l0_btb_chk: update write does not follow the change of its held requests");

  a_upd_hit_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_wr_valid[0] && !l0_wr_alloc[0] |-> !held_unchanged[upd_sel])
  else $error("af_l0_btb_chk: update port overwrote an entry its request leaves unchanged");

  a_p2_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> l0_wr_valid[1] == held_change[P2_REQ])
  else $error("af_l0_btb_chk: P2 write differs from its held request's change");

  a_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_wr_valid == 2'b11 |-> l0_wr_idx[IDX_W-1:0] != l0_wr_idx[2*IDX_W-1:IDX_W])
  else $error("af_l0_btb_chk: both write ports on one entry");

  // Port 1 reads the entry it names, and a miss in compare mode is a true miss
  entry_t port1_entry;
  assign port1_entry = '{
          l0_rd1_block,
          l0_e1_end_off,
          l0_e1_hw_len,
          l0_e1_next_off,
          l0_e1_kind,
          l0_e1_taken,
          l0_e1_target
      };

  a_hit1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_hit1 |->
      l0_rd1_valid && valid[l0_hit1_idx] && block[l0_hit1_idx] == l0_rd1_block &&
      l0_rd1_off <= end_off[l0_hit1_idx] &&
      cur[l0_hit1_idx] == port1_entry && l0_e1_link_valid == link_valid[l0_hit1_idx] &&
      (!l0_e1_link_valid || l0_e1_link == link[l0_hit1_idx]))
  else $error("af_l0_btb_chk: port 1 hit does not match its entry");

  a_miss1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_rd1_valid && l0_rd1_cam && !l0_hit1 |-> !cam_hit)
  else $error("af_l0_btb_chk: port 1 missed a valid entry of the block");

  // Port 2 follows port 1's link, with its own compare, and is idle in a
  // cycle that compares all blocks
  if (DUAL_TAKEN_EN != 0) begin : g_port2
    a_rd2_idx :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && l0_rd2_en && l0_rd1_valid && !l0_rd1_cam && link_valid[l0_rd1_idx] |->
        l0_rd2_idx == link[l0_rd1_idx])
    else $error("af_l0_btb_chk: port-2 index is not the link of port 1's entry");

    wire [IDX_W-1:0] linked = l0_e1_link;
    entry_t port2_entry;
    assign port2_entry = '{
            l0_e1_target[PC_W-1:BLOCK_LSB],
            l0_e2_end_off,
            l0_e2_hw_len,
            l0_e2_next_off,
            l0_e2_kind,
            l0_e2_taken,
            l0_e2_target
        };
    wire expect_hit2 = l0_rd2_en && !l0_rd1_cam && l0_hit1 && (l0_e1_taken || l0_e1_end_off == '1) &&
        l0_e1_link_valid && valid[linked] && block[linked] == l0_e1_target[PC_W-1:BLOCK_LSB] &&
        l0_e1_target[BLOCK_LSB-1:1] <= end_off[linked];

    a_hit2 :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> l0_hit2 == expect_hit2)
    else $error("af_l0_btb_chk: port 2 hit differs from the linked entry's compare");

    a_hit2_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && l0_hit2 |->
        l0_hit2_idx == linked &&
        cur[linked] == port2_entry && l0_e2_link_valid == link_valid[linked] &&
        (!l0_e2_link_valid || l0_e2_link == link[linked]))
    else $error("af_l0_btb_chk: port 2 fields differ from the linked entry");
  end else begin : g_no_port2
    a_no_hit2 :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !l0_hit2)
    else $error("af_l0_btb_chk: port 2 hit in a build without it");
  end

endmodule

bind af_l0_btb af_l0_btb_chk #(
    .DUAL_TAKEN_EN(DUAL_TAKEN_EN)
) u_l0_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .l0_rd1_valid    (l0_rd1_valid),
    .l0_rd1_cam      (l0_rd1_cam),
    .l0_rd1_idx      (l0_rd1_idx),
    .l0_rd1_block    (l0_rd1_block),
    .l0_rd1_off      (l0_rd1_off),
    .l0_hit1         (l0_hit1),
    .l0_hit1_idx     (l0_hit1_idx),
    .l0_e1_end_off   (l0_e1_end_off),
    .l0_e1_hw_len    (l0_e1_hw_len),
    .l0_e1_next_off  (l0_e1_next_off),
    .l0_e1_kind      (l0_e1_kind),
    .l0_e1_taken     (l0_e1_taken),
    .l0_e1_target    (l0_e1_target),
    .l0_e1_link_valid(l0_e1_link_valid),
    .l0_e1_link      (l0_e1_link),
    .l0_rd2_en       (l0_rd2_en),
    .l0_rd2_idx      (l0_rd2_idx),
    .l0_hit2         (l0_hit2),
    .l0_hit2_idx     (l0_hit2_idx),
    .l0_e2_end_off   (l0_e2_end_off),
    .l0_e2_hw_len    (l0_e2_hw_len),
    .l0_e2_next_off  (l0_e2_next_off),
    .l0_e2_kind      (l0_e2_kind),
    .l0_e2_taken     (l0_e2_taken),
    .l0_e2_target    (l0_e2_target),
    .l0_e2_link_valid(l0_e2_link_valid),
    .l0_e2_link      (l0_e2_link),
    .l0_wr_req       (l0_wr_req),
    .l0_wr_block     (l0_wr_block),
    .l0_wr_end_off   (l0_wr_end_off),
    .l0_wr_hw_len    (l0_wr_hw_len),
    .l0_wr_next_off  (l0_wr_next_off),
    .l0_wr_kind      (l0_wr_kind),
    .l0_wr_taken     (l0_wr_taken),
    .l0_wr_target    (l0_wr_target),
    .l0_upd_change   (l0_upd_change),
    .l0_wr_valid     (l0_wr_valid),
    .l0_wr_idx       (l0_wr_idx),
    .l0_wr_alloc     (l0_wr_alloc),
    .valid           (valid_reg),
    .block           (block_reg),
    .end_off         (end_off_reg),
    .hw_len          (hw_len_reg),
    .next_off        (next_off_reg),
    .kind            (kind_reg),
    .taken           (taken_reg),
    .target          (target_reg),
    .link_valid      (link_valid_reg),
    .link            (link_reg),
    .rr_ptr          (rr_ptr_reg),
    .rr_plus1        (rr_plus1_reg),
    .rr_plus2        (rr_plus2_reg),
    .rr_vec          (rr_vec_reg),
    .fill            (fill_reg),
    .fill_plus1      (fill_plus1_reg),
    .fill_vec        (fill_vec_reg)
);

// ---------------------------------------------------------------------------
// Block ownership and links, as stated for the formal proof of af_l0_btb
// ---------------------------------------------------------------------------

module af_l0_btb_owner_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`AF_L0_ENTRIES-1:0] valid,
    input logic [   `AF_BLOCK_W-1:0] block     [`AF_L0_ENTRIES],
    input logic [     `AF_OFF_W-1:0] end_off   [`AF_L0_ENTRIES],
    input logic                    l0_hit1,
    input logic                    l0_e1_link_valid,
    input logic [  `AF_L0_IDX_W-1:0] l0_e1_link
);

  localparam int ENTRIES = `AF_L0_ENTRIES;
  localparam int STARTS = 1 << `AF_OFF_W;

  // The start offsets that hit an entry, which are those at or below its end
  function automatic logic [STARTS-1:0] start_range(input logic [`AF_OFF_W-1:0] end_off);
    for (int start = 0; start < STARTS; start++) start_range[start] = start <= end_off;
  endfunction

  // Two valid entries of one block never share a start offset
  logic overlap;
  always_comb begin
    overlap = 1'b0;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (valid[a] && valid[b] && block[a] == block[b] &&
            (start_range(end_off[a]) & start_range(end_off[b])) != '0) begin
          overlap = 1'b1;
        end
      end
    end
  end

  a_owner_one_range :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !overlap)
  else $error("af_l0_btb_owner_sva: two valid entries of one block share a start offset");

  // A link that port 1 hands on names a valid entry
  a_owner_link_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && l0_hit1 && l0_e1_link_valid |-> valid[l0_e1_link])
  else $error("af_l0_btb_owner_sva: port 1 followed a link to invalid entry %0d", l0_e1_link);

endmodule

bind af_l0_btb af_l0_btb_owner_sva u_l0_btb_owner_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid           (valid_reg),
    .block           (block_reg),
    .end_off         (end_off_reg),
    .l0_hit1         (l0_hit1),
    .l0_e1_link_valid(l0_e1_link_valid),
    .l0_e1_link      (l0_e1_link)
);
