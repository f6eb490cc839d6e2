// Anoa-IFU linked L0 BTB

`include "af_defines.vh"

module af_l0_btb #(
    parameter DUAL_TAKEN_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // Port 1 lookup
    input wire l0_rd1_valid,
    input wire l0_rd1_cam,
    input wire [`AF_L0_IDX_W-1:0] l0_rd1_idx,
    input wire [`AF_BLOCK_W-1:0] l0_rd1_block,
    input wire [`AF_OFF_W-1:0] l0_rd1_off,
    output wire l0_hit1,
    output wire [`AF_L0_IDX_W-1:0] l0_hit1_idx,
    output wire [`AF_OFF_W-1:0] l0_e1_end_off,
    output wire [2:0] l0_e1_hw_len,
    output wire [`AF_KIND_W-1:0] l0_e1_kind,
    output wire l0_e1_taken,
    output wire [`AF_PC_W-1:0] l0_e1_target,
    output wire l0_e1_link_valid,
    output wire [`AF_L0_IDX_W-1:0] l0_e1_link,

    // Port 2 lookup through port 1's link, tied low when not built
    input wire l0_rd2_en,
    output wire l0_hit2,
    output wire [`AF_L0_IDX_W-1:0] l0_hit2_idx,
    output wire [`AF_OFF_W-1:0] l0_e2_end_off,
    output wire [2:0] l0_e2_hw_len,
    output wire [`AF_KIND_W-1:0] l0_e2_kind,
    output wire l0_e2_taken,
    output wire [`AF_PC_W-1:0] l0_e2_target,
    output wire l0_e2_link_valid,
    output wire [`AF_L0_IDX_W-1:0] l0_e2_link,

    // Write requests: 0 and 1 from the update queue head, 2 from P2
    input wire [2:0] l0_wr_req,
    input wire [3*`AF_BLOCK_W-1:0] l0_wr_block,
    input wire [3*`AF_OFF_W-1:0] l0_wr_end_off,
    input wire [3*3-1:0] l0_wr_hw_len,
    input wire [3*`AF_KIND_W-1:0] l0_wr_kind,
    input wire [2:0] l0_wr_taken,
    input wire [3*`AF_PC_W-1:0] l0_wr_target,
    output wire [1:0] l0_upd_change,
    output wire [1:0] l0_wr_valid,
    output wire [2*`AF_L0_IDX_W-1:0] l0_wr_idx,
    output wire [1:0] l0_wr_alloc
);

  localparam PC_W = `AF_PC_W;
  localparam BLOCK_W = `AF_BLOCK_W;
  localparam BLOCK_LSB = PC_W - BLOCK_W;
  localparam OFF_W = `AF_OFF_W;
  localparam HW_LEN_W = 3;
  localparam KIND_W = `AF_KIND_W;
  localparam ENTRIES = `AF_L0_ENTRIES;
  localparam IDX_W = `AF_L0_IDX_W;
  localparam REQS = 3;
  localparam P2_REQ = 2;
  localparam [OFF_W-1:0] LAST_OFF = {OFF_W{1'b1}};

  // Entry storage, split by field
  reg [ENTRIES-1:0] valid_reg;
  reg [BLOCK_W-1:0] block_reg[0:ENTRIES-1];
  reg [OFF_W-1:0] end_off_reg[0:ENTRIES-1];
  reg [HW_LEN_W-1:0] hw_len_reg[0:ENTRIES-1];
  reg [KIND_W-1:0] kind_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] taken_reg;
  reg [PC_W-1:0] target_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] link_valid_reg;
  reg [IDX_W-1:0] link_reg[0:ENTRIES-1];
  reg [IDX_W-1:0] rr_ptr_reg;
  reg [IDX_W-1:0] rr_ptr_next;

  // Find the lowest set bit of an entry vector
  function [IDX_W-1:0] lowest;
    input [ENTRIES-1:0] vec;
    integer i;
    begin
      lowest = {IDX_W{1'b0}};
      for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
        if (vec[i]) lowest = i[IDX_W-1:0];
      end
    end
  endfunction

  // Encode a vector with at most one bit set
  function [IDX_W-1:0] encode;
    input [ENTRIES-1:0] vec;
    integer i;
    begin
      encode = {IDX_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (vec[i]) encode = encode | i[IDX_W-1:0];
      end
    end
  endfunction

  // Compare every entry with the port-1 block and every request's block and
  // target block
  wire [ENTRIES-1:0] rd1_match;
  wire [REQS*ENTRIES-1:0] req_hit_vec;
  wire [REQS*ENTRIES-1:0] req_link_vec;

  genvar e;
  genvar r;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_cam
      assign rd1_match[e] = valid_reg[e] && block_reg[e] == l0_rd1_block &&
          l0_rd1_off <= end_off_reg[e];
      for (r = 0; r < REQS; r = r + 1) begin : g_req
        assign req_hit_vec[r*ENTRIES+e] = valid_reg[e] &&
            block_reg[e] == l0_wr_block[r*BLOCK_W+:BLOCK_W];
        assign req_link_vec[r*ENTRIES+e] = valid_reg[e] &&
            block_reg[e] == l0_wr_target[r*PC_W+BLOCK_LSB+:BLOCK_W];
      end
    end
  endgenerate

  // Read port 1 through the compare of all blocks
  reg [OFF_W-1:0] cam_end_off;
  reg [HW_LEN_W-1:0] cam_hw_len;
  reg [KIND_W-1:0] cam_kind;
  reg cam_taken;
  reg [PC_W-1:0] cam_target;
  reg cam_link_valid;
  reg [IDX_W-1:0] cam_link;

  integer m;
  always @* begin
    cam_end_off = {OFF_W{1'b0}};
    cam_hw_len = {HW_LEN_W{1'b0}};
    cam_kind = {KIND_W{1'b0}};
    cam_taken = 1'b0;
    cam_target = {PC_W{1'b0}};
    cam_link_valid = 1'b0;
    cam_link = {IDX_W{1'b0}};
    for (m = 0; m < ENTRIES; m = m + 1) begin
      if (rd1_match[m]) begin
        cam_end_off = cam_end_off | end_off_reg[m];
        cam_hw_len = cam_hw_len | hw_len_reg[m];
        cam_kind = cam_kind | kind_reg[m];
        cam_taken = cam_taken | taken_reg[m];
        cam_target = cam_target | target_reg[m];
        cam_link_valid = cam_link_valid | link_valid_reg[m];
        cam_link = cam_link | link_reg[m];
      end
    end
  end

  wire cam_hit = |rd1_match;
  wire [IDX_W-1:0] cam_idx = encode(rd1_match);

  // Read port 1 at one entry. With a link that names the block, this equals
  // the compare of all blocks and keeps the wide compare off the P1 loop.
  wire idx_hit = valid_reg[l0_rd1_idx] && block_reg[l0_rd1_idx] == l0_rd1_block &&
      l0_rd1_off <= end_off_reg[l0_rd1_idx];

  assign l0_hit1 = l0_rd1_valid && (l0_rd1_cam ? cam_hit : idx_hit);
  assign l0_hit1_idx = l0_rd1_cam ? cam_idx : l0_rd1_idx;
  assign l0_e1_end_off = l0_rd1_cam ? cam_end_off : end_off_reg[l0_rd1_idx];
  assign l0_e1_hw_len = l0_rd1_cam ? cam_hw_len : hw_len_reg[l0_rd1_idx];
  assign l0_e1_kind = l0_rd1_cam ? cam_kind : kind_reg[l0_rd1_idx];
  assign l0_e1_taken = l0_rd1_cam ? cam_taken : taken_reg[l0_rd1_idx];
  assign l0_e1_target = l0_rd1_cam ? cam_target : target_reg[l0_rd1_idx];
  assign l0_e1_link_valid = l0_rd1_cam ? cam_link_valid : link_valid_reg[l0_rd1_idx];
  assign l0_e1_link = l0_rd1_cam ? cam_link : link_reg[l0_rd1_idx];

  // Read port 2 at port 1's link
  generate
    if (DUAL_TAKEN_EN != 0) begin : g_port2
      wire [IDX_W-1:0] idx2 = l0_e1_link;
      wire exit_ok = l0_e1_taken || l0_e1_end_off == LAST_OFF;
      wire [BLOCK_W-1:0] target_block = l0_e1_target[PC_W-1:BLOCK_LSB];
      wire [OFF_W-1:0] target_off = l0_e1_target[BLOCK_LSB-1:1];

      assign l0_hit2 = l0_rd2_en && l0_hit1 && exit_ok && l0_e1_link_valid && valid_reg[idx2] &&
          block_reg[idx2] == target_block && target_off <= end_off_reg[idx2];
      assign l0_hit2_idx = idx2;
      assign l0_e2_end_off = end_off_reg[idx2];
      assign l0_e2_hw_len = hw_len_reg[idx2];
      assign l0_e2_kind = kind_reg[idx2];
      assign l0_e2_taken = taken_reg[idx2];
      assign l0_e2_target = target_reg[idx2];
      assign l0_e2_link_valid = link_valid_reg[idx2];
      assign l0_e2_link = link_reg[idx2];
    end else begin : g_no_port2
      // Read the enable so that lint sees it used in this build too
      wire unused_rd2_en = l0_rd2_en;

      assign l0_hit2 = 1'b0;
      assign l0_hit2_idx = {IDX_W{1'b0}};
      assign l0_e2_end_off = {OFF_W{1'b0}};
      assign l0_e2_hw_len = {HW_LEN_W{1'b0}};
      assign l0_e2_kind = {KIND_W{1'b0}};
      assign l0_e2_taken = 1'b0;
      assign l0_e2_target = {PC_W{1'b0}};
      assign l0_e2_link_valid = 1'b0;
      assign l0_e2_link = {IDX_W{1'b0}};
    end
  endgenerate

  // Search each request's block and link
  reg [REQS-1:0] req_hit;
  reg [REQS*IDX_W-1:0] req_hit_idx;
  reg [REQS-1:0] req_link_found;
  reg [REQS*IDX_W-1:0] req_link_idx;

  integer q;
  always @* begin
    for (q = 0; q < REQS; q = q + 1) begin
      req_hit[q] = |req_hit_vec[q*ENTRIES+:ENTRIES];
      req_hit_idx[q*IDX_W+:IDX_W] = encode(req_hit_vec[q*ENTRIES+:ENTRIES]);
      req_link_found[q] = |req_link_vec[q*ENTRIES+:ENTRIES];
      req_link_idx[q*IDX_W+:IDX_W] = encode(req_link_vec[q*ENTRIES+:ENTRIES]);
    end
  end

  // Compare every entry with every request, so that the change decision does
  // not wait for the hit entry's fields to be selected. A valid link always
  // names the entry of its target's block (asserted), so an entry whose target
  // stays the same keeps its link, and only a link that is missing can change.
  wire [REQS*ENTRIES-1:0] req_same_vec;

  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_same
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        wire same_fields = end_off_reg[e] == l0_wr_end_off[r*OFF_W+:OFF_W] &&
            hw_len_reg[e] == l0_wr_hw_len[r*HW_LEN_W+:HW_LEN_W] &&
            kind_reg[e] == l0_wr_kind[r*KIND_W+:KIND_W] && taken_reg[e] == l0_wr_taken[r] &&
            target_reg[e] == l0_wr_target[r*PC_W+:PC_W];
        assign req_same_vec[r*ENTRIES+e] = same_fields &&
            (link_valid_reg[e] || !req_link_found[r]);
      end
    end
  endgenerate

  // Decide which requests change the L0
  wire [REQS-1:0] req_change;

  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_change
      assign req_change[r] = l0_wr_req[r] &&
          !(|(req_hit_vec[r*ENTRIES+:ENTRIES] & req_same_vec[r*ENTRIES+:ENTRIES]));
    end
  endgenerate

  // Pick the update write: request 1 only when request 0 changes nothing
  wire upd_sel = !req_change[0];
  wire upd_go = req_change[0] || req_change[1];
  wire [BLOCK_W-1:0] upd_block = l0_wr_block[upd_sel*BLOCK_W+:BLOCK_W];
  wire upd_hit = upd_sel ? req_hit[1] : req_hit[0];
  wire [IDX_W-1:0] upd_hit_idx = req_hit_idx[upd_sel*IDX_W+:IDX_W];
  wire upd_link_found = upd_sel ? req_link_found[1] : req_link_found[0];
  wire [IDX_W-1:0] upd_link_idx = req_link_idx[upd_sel*IDX_W+:IDX_W];

  // P2's write wins over an update write to the same block
  wire p2_go = req_change[P2_REQ];
  wire p2_hit = req_hit[P2_REQ];
  wire [IDX_W-1:0] p2_hit_idx = req_hit_idx[P2_REQ*IDX_W+:IDX_W];
  wire [BLOCK_W-1:0] p2_block = l0_wr_block[P2_REQ*BLOCK_W+:BLOCK_W];
  wire upd_apply = upd_go && !(p2_go && p2_block == upd_block);

  // Choose P2's victim first. It skips the entry that the update write hits.
  wire [ENTRIES-1:0] invalid = ~valid_reg;
  wire any_invalid = |invalid;
  wire [IDX_W-1:0] lowest_invalid = lowest(invalid);
  wire p2_alloc = p2_go && !p2_hit;
  wire [IDX_W-1:0] p2_rr = (upd_go && upd_hit && rr_ptr_reg == upd_hit_idx) ?
      rr_ptr_reg + 1'b1 : rr_ptr_reg;
  wire [IDX_W-1:0] p2_victim = any_invalid ? lowest_invalid : p2_rr;
  wire [IDX_W-1:0] p2_idx = p2_alloc ? p2_victim : p2_hit_idx;

  // Then the update write's victim, which skips P2's entry
  wire p2_took_invalid = p2_alloc && any_invalid;
  wire [ENTRIES-1:0] upd_invalid = invalid &
      ~({{(ENTRIES - 1) {1'b0}}, p2_took_invalid} << lowest_invalid);
  wire upd_any_invalid = |upd_invalid;
  wire [IDX_W-1:0] upd_lowest_invalid = lowest(upd_invalid);
  wire p2_took_rr = p2_alloc && !any_invalid;
  wire [IDX_W-1:0] upd_rr_base = p2_took_rr ? p2_victim + 1'b1 : rr_ptr_reg;
  wire [IDX_W-1:0] upd_rr = (p2_go && upd_rr_base == p2_idx) ? upd_rr_base + 1'b1 : upd_rr_base;
  wire upd_alloc = upd_apply && !upd_hit;
  wire [IDX_W-1:0] upd_victim = upd_any_invalid ? upd_lowest_invalid : upd_rr;
  wire [IDX_W-1:0] upd_idx = upd_alloc ? upd_victim : upd_hit_idx;

  // Advance the round-robin pointer past the last victim it supplied
  always @* begin
    if (upd_alloc && !upd_any_invalid) rr_ptr_next = upd_rr + 1'b1;
    else if (p2_took_rr) rr_ptr_next = p2_victim + 1'b1;
    else rr_ptr_next = rr_ptr_reg;
  end

  // Drop a new link that names a victim of this cycle
  wire upd_link_valid = upd_link_found && !(upd_alloc && upd_link_idx == upd_victim) &&
      !(p2_alloc && upd_link_idx == p2_victim);
  wire [IDX_W-1:0] p2_link_idx = req_link_idx[P2_REQ*IDX_W+:IDX_W];
  wire p2_link_valid = req_link_found[P2_REQ] && !(p2_alloc && p2_link_idx == p2_victim) &&
      !(upd_alloc && p2_link_idx == upd_victim);

  // Select the entries written, one-hot, so that the late change decision
  // only gates them
  wire [ENTRIES-1:0] one = {{(ENTRIES - 1) {1'b0}}, 1'b1};
  wire [ENTRIES-1:0] p2_victim_vec = one << p2_victim;
  wire [ENTRIES-1:0] upd_victim_vec = one << upd_victim;
  wire [ENTRIES-1:0] p2_target_vec = p2_hit ? req_hit_vec[P2_REQ*ENTRIES+:ENTRIES] : p2_victim_vec;
  wire [ENTRIES-1:0] req0_target_vec = req_hit[0] ? req_hit_vec[0+:ENTRIES] : upd_victim_vec;
  wire [ENTRIES-1:0] req1_target_vec = req_hit[1] ? req_hit_vec[ENTRIES+:ENTRIES] : upd_victim_vec;
  wire [ENTRIES-1:0] p2_write_vec = {ENTRIES{p2_go}} & p2_target_vec;
  wire [ENTRIES-1:0] upd_write_vec = {ENTRIES{upd_apply}} &
      (upd_sel ? req1_target_vec : req0_target_vec);

  // Write the entries
  integer w;
  always @(posedge clk) begin
    for (w = 0; w < ENTRIES; w = w + 1) begin
      if (p2_write_vec[w]) begin
        block_reg[w] <= p2_block;
        end_off_reg[w] <= l0_wr_end_off[P2_REQ*OFF_W+:OFF_W];
        hw_len_reg[w] <= l0_wr_hw_len[P2_REQ*HW_LEN_W+:HW_LEN_W];
        kind_reg[w] <= l0_wr_kind[P2_REQ*KIND_W+:KIND_W];
        target_reg[w] <= l0_wr_target[P2_REQ*PC_W+:PC_W];
        link_reg[w] <= p2_link_idx;
      end else if (upd_write_vec[w]) begin
        block_reg[w] <= upd_block;
        end_off_reg[w] <= l0_wr_end_off[upd_sel*OFF_W+:OFF_W];
        hw_len_reg[w] <= l0_wr_hw_len[upd_sel*HW_LEN_W+:HW_LEN_W];
        kind_reg[w] <= l0_wr_kind[upd_sel*KIND_W+:KIND_W];
        target_reg[w] <= l0_wr_target[upd_sel*PC_W+:PC_W];
        link_reg[w] <= upd_link_idx;
      end
    end
  end

  // Update the valid, taken and link bits. A link that names a victim is
  // cleared in the cycle of the victim's write.
  reg [ENTRIES-1:0] valid_next;
  reg [ENTRIES-1:0] taken_next;
  reg [ENTRIES-1:0] link_valid_next;

  integer b;
  always @* begin
    valid_next = valid_reg;
    taken_next = taken_reg;
    link_valid_next = link_valid_reg;
    for (b = 0; b < ENTRIES; b = b + 1) begin
      if (link_valid_reg[b] && ((upd_alloc && link_reg[b] == upd_victim) ||
                                (p2_alloc && link_reg[b] == p2_victim))) begin
        link_valid_next[b] = 1'b0;
      end
      if (p2_write_vec[b]) begin
        valid_next[b] = 1'b1;
        taken_next[b] = l0_wr_taken[P2_REQ];
        link_valid_next[b] = p2_link_valid;
      end else if (upd_write_vec[b]) begin
        valid_next[b] = 1'b1;
        taken_next[b] = upd_sel ? l0_wr_taken[1] : l0_wr_taken[0];
        link_valid_next[b] = upd_link_valid;
      end
    end
  end

  always @(posedge clk) begin
    taken_reg <= taken_next;
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      link_valid_reg <= {ENTRIES{1'b0}};
      rr_ptr_reg <= {IDX_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      link_valid_reg <= link_valid_next;
      rr_ptr_reg <= rr_ptr_next;
    end
  end

  // Report the writes
  assign l0_upd_change = req_change[1:0];
  assign l0_wr_valid = {p2_go, upd_apply};
  assign l0_wr_idx = {p2_idx, upd_idx};
  assign l0_wr_alloc = {p2_alloc, upd_alloc};

endmodule
