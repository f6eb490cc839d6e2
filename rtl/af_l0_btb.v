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
    output wire [`AF_OFF_W-1:0] l0_e1_next_off,
    output wire [`AF_KIND_W-1:0] l0_e1_kind,
    output wire l0_e1_taken,
    output wire [`AF_PC_W-1:0] l0_e1_target,
    output wire l0_e1_link_valid,
    output wire [`AF_L0_IDX_W-1:0] l0_e1_link,
    output wire [`AF_L0_IDX_W-1:0] l0_e1_next_link,

    // Port 2 lookup through port 1's link, tied low when not built
    input wire l0_rd2_en,
    input wire [`AF_L0_IDX_W-1:0] l0_rd2_idx,
    output wire l0_hit2,
    output wire [`AF_L0_IDX_W-1:0] l0_hit2_idx,
    output wire [`AF_OFF_W-1:0] l0_e2_end_off,
    output wire [2:0] l0_e2_hw_len,
    output wire [`AF_OFF_W-1:0] l0_e2_next_off,
    output wire [`AF_KIND_W-1:0] l0_e2_kind,
    output wire l0_e2_taken,
    output wire [`AF_PC_W-1:0] l0_e2_target,
    output wire l0_e2_link_valid,
    output wire [`AF_L0_IDX_W-1:0] l0_e2_link,
    output wire [`AF_PC_W-1:0] l0_e2_start,
    output wire l0_e2_after_ret,
    output wire [`AF_L0_IDX_W-1:0] l0_e2_next_link,

    // Write requests: 0 and 1 from the update queue head, 2 from P2
    input wire [2:0] l0_wr_req,
    input wire [3*`AF_BLOCK_W-1:0] l0_wr_block,
    input wire [3*`AF_OFF_W-1:0] l0_wr_end_off,
    input wire [3*3-1:0] l0_wr_hw_len,
    input wire [3*`AF_OFF_W-1:0] l0_wr_next_off,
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
  reg [OFF_W-1:0] next_off_reg[0:ENTRIES-1];
  reg [KIND_W-1:0] kind_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] taken_reg;
  reg [PC_W-1:0] target_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] link_valid_reg;
  reg [IDX_W-1:0] link_reg[0:ENTRIES-1];
  reg [IDX_W-1:0] rr_ptr_reg;
  reg [IDX_W-1:0] rr_ptr_next;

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
  wire [REQS*ENTRIES-1:0] look_hit_vec;
  wire [REQS*ENTRIES-1:0] look_link_vec;

  genvar e;
  genvar r;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_cam
      assign rd1_match[e] = valid_reg[e] && block_reg[e] == l0_rd1_block &&
          l0_rd1_off <= end_off_reg[e];
      for (r = 0; r < REQS; r = r + 1) begin : g_req
        assign look_hit_vec[r*ENTRIES+e] = valid_reg[e] &&
            block_reg[e] == l0_wr_block[r*BLOCK_W+:BLOCK_W];
        assign look_link_vec[r*ENTRIES+e] = valid_reg[e] &&
            block_reg[e] == l0_wr_target[r*PC_W+BLOCK_LSB+:BLOCK_W];
      end
    end
  endgenerate

  // Read port 1 through the compare of all blocks
  reg [OFF_W-1:0] cam_end_off;
  reg [HW_LEN_W-1:0] cam_hw_len;
  reg [OFF_W-1:0] cam_next_off;
  reg [KIND_W-1:0] cam_kind;
  reg cam_taken;
  reg [PC_W-1:0] cam_target;
  reg cam_link_valid;
  reg [IDX_W-1:0] cam_link;

  integer m;
  always @* begin
    cam_end_off = {OFF_W{1'b0}};
    cam_hw_len = {HW_LEN_W{1'b0}};
    cam_next_off = {OFF_W{1'b0}};
    cam_kind = {KIND_W{1'b0}};
    cam_taken = 1'b0;
    cam_target = {PC_W{1'b0}};
    cam_link_valid = 1'b0;
    cam_link = {IDX_W{1'b0}};
    for (m = 0; m < ENTRIES; m = m + 1) begin
      if (rd1_match[m]) begin
        cam_end_off = cam_end_off | end_off_reg[m];
        cam_hw_len = cam_hw_len | hw_len_reg[m];
        cam_next_off = cam_next_off | next_off_reg[m];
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
  assign l0_e1_next_off = l0_rd1_cam ? cam_next_off : next_off_reg[l0_rd1_idx];
  assign l0_e1_kind = l0_rd1_cam ? cam_kind : kind_reg[l0_rd1_idx];
  assign l0_e1_taken = l0_rd1_cam ? cam_taken : taken_reg[l0_rd1_idx];
  assign l0_e1_target = l0_rd1_cam ? cam_target : target_reg[l0_rd1_idx];
  assign l0_e1_link_valid = l0_rd1_cam ? cam_link_valid : link_valid_reg[l0_rd1_idx];
  assign l0_e1_link = l0_rd1_cam ? cam_link : link_reg[l0_rd1_idx];

  // Read the link of each port's link, which P1 registers as the next port-2
  // index
  assign l0_e1_next_link = link_reg[l0_e1_link];

  // Read port 2 at the registered link of port 1's indexed entry, which P1
  // keeps equal to that entry's link. A cycle that compares all blocks takes
  // no second entry, so that the compare never feeds the port-2 read.
  generate
    if (DUAL_TAKEN_EN != 0) begin : g_port2
      wire [IDX_W-1:0] idx2 = l0_rd2_idx;
      wire [PC_W-1:0] idx_target = target_reg[l0_rd1_idx];
      wire exit_ok = taken_reg[l0_rd1_idx] || end_off_reg[l0_rd1_idx] == LAST_OFF;
      wire [BLOCK_W-1:0] target_block = idx_target[PC_W-1:BLOCK_LSB];
      wire [OFF_W-1:0] target_off = idx_target[BLOCK_LSB-1:1];

      assign l0_hit2 = l0_rd2_en && l0_rd1_valid && !l0_rd1_cam && idx_hit && exit_ok &&
          link_valid_reg[l0_rd1_idx] && valid_reg[idx2] && block_reg[idx2] == target_block &&
          target_off <= end_off_reg[idx2];
      assign l0_hit2_idx = idx2;
      assign l0_e2_start = idx_target;
      assign l0_e2_after_ret = taken_reg[l0_rd1_idx] && kind_reg[l0_rd1_idx] == `AF_KIND_RET;
      assign l0_e2_end_off = end_off_reg[idx2];
      assign l0_e2_hw_len = hw_len_reg[idx2];
      assign l0_e2_next_off = next_off_reg[idx2];
      assign l0_e2_kind = kind_reg[idx2];
      assign l0_e2_taken = taken_reg[idx2];
      assign l0_e2_target = target_reg[idx2];
      assign l0_e2_link_valid = link_valid_reg[idx2];
      assign l0_e2_link = link_reg[idx2];
      assign l0_e2_next_link = link_reg[link_reg[idx2]];
    end else begin : g_no_port2
      // Read the inputs so that lint sees them used in this build too
      wire unused_rd2 = l0_rd2_en ^ (^l0_rd2_idx);

      assign l0_hit2 = 1'b0;
      assign l0_hit2_idx = {IDX_W{1'b0}};
      assign l0_e2_end_off = {OFF_W{1'b0}};
      assign l0_e2_hw_len = {HW_LEN_W{1'b0}};
      assign l0_e2_next_off = {OFF_W{1'b0}};
      assign l0_e2_kind = {KIND_W{1'b0}};
      assign l0_e2_taken = 1'b0;
      assign l0_e2_target = {PC_W{1'b0}};
      assign l0_e2_link_valid = 1'b0;
      assign l0_e2_link = {IDX_W{1'b0}};
      assign l0_e2_next_link = {IDX_W{1'b0}};
      assign l0_e2_start = {PC_W{1'b0}};
      assign l0_e2_after_ret = 1'b0;
    end
  endgenerate

  // Compare every entry's fields with every request in the request cycle. A
  // valid link always names the entry of its target's block (asserted), so an
  // entry whose target stays the same keeps its link, and only a link that is
  // missing can change.
  wire [REQS*ENTRIES-1:0] look_same_vec;

  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_look_same
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        assign look_same_vec[r*ENTRIES+e] = look_hit_vec[r*ENTRIES+e] &&
            end_off_reg[e] == l0_wr_end_off[r*OFF_W+:OFF_W] &&
            hw_len_reg[e] == l0_wr_hw_len[r*HW_LEN_W+:HW_LEN_W] &&
            next_off_reg[e] == l0_wr_next_off[r*OFF_W+:OFF_W] &&
            kind_reg[e] == l0_wr_kind[r*KIND_W+:KIND_W] && taken_reg[e] == l0_wr_taken[r] &&
            target_reg[e] == l0_wr_target[r*PC_W+:PC_W];
      end
    end
  endgenerate

  // Report the change of the update requests as the entries are now
  wire [1:0] look_change;

  generate
    for (r = 0; r < 2; r = r + 1) begin : g_look_change
      wire same_linked = |(look_same_vec[r*ENTRIES+:ENTRIES] & link_valid_reg);
      wire same_any = |look_same_vec[r*ENTRIES+:ENTRIES];
      wire link_found = |look_link_vec[r*ENTRIES+:ENTRIES];

      assign look_change[r] = l0_wr_req[r] && !same_linked && !(same_any && !link_found);
    end
  endgenerate

  wire [ENTRIES-1:0] one = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  // Hold the requests and their compares for the write cycle. Request 1 is
  // held only when the BPU takes its record, which is when request 0 changes
  // nothing as the entries are now.
  wire [REQS-1:0] held_req_next = {l0_wr_req[2], l0_wr_req[1] && !look_change[0], l0_wr_req[0]};

  reg [REQS-1:0] held_req_reg;
  reg [REQS*BLOCK_W-1:0] held_block_reg;
  reg [REQS*OFF_W-1:0] held_end_off_reg;
  reg [REQS*HW_LEN_W-1:0] held_hw_len_reg;
  reg [REQS*OFF_W-1:0] held_next_off_reg;
  reg [REQS*KIND_W-1:0] held_kind_reg;
  reg [REQS-1:0] held_taken_reg;
  reg [REQS*PC_W-1:0] held_target_reg;
  reg [REQS*ENTRIES-1:0] held_hit_vec_reg;
  reg [REQS*ENTRIES-1:0] held_link_vec_reg;
  reg [REQS*ENTRIES-1:0] held_same_vec_reg;
  reg [1:0] wrote_valid_reg;
  reg [2*IDX_W-1:0] wrote_idx_reg;
  reg wrote_source_reg;

  always @(posedge clk) begin
    held_block_reg <= l0_wr_block;
    held_end_off_reg <= l0_wr_end_off;
    held_hw_len_reg <= l0_wr_hw_len;
    held_next_off_reg <= l0_wr_next_off;
    held_kind_reg <= l0_wr_kind;
    held_taken_reg <= l0_wr_taken;
    held_target_reg <= l0_wr_target;
    held_hit_vec_reg <= look_hit_vec;
    held_link_vec_reg <= look_link_vec;
    held_same_vec_reg <= look_same_vec;
    wrote_idx_reg <= l0_wr_idx;
  end

  // Compare each request with the requests written at the end of this
  // cycle, the entries that they leave being its only stale compares
  localparam FIELDS_W = 2 * OFF_W + HW_LEN_W + KIND_W + 1 + PC_W;

  wire [REQS*REQS-1:0] look_block_eq;
  wire [REQS*REQS-1:0] look_target_eq;
  wire [REQS*REQS-1:0] look_fields_eq;

  genvar p;
  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_look_eq
      wire [FIELDS_W-1:0] fields = {
        l0_wr_end_off[r*OFF_W+:OFF_W],
        l0_wr_hw_len[r*HW_LEN_W+:HW_LEN_W],
        l0_wr_next_off[r*OFF_W+:OFF_W],
        l0_wr_kind[r*KIND_W+:KIND_W],
        l0_wr_taken[r],
        l0_wr_target[r*PC_W+:PC_W]
      };

      for (p = 0; p < REQS; p = p + 1) begin : g_source
        wire [BLOCK_W-1:0] source_block = held_block_reg[p*BLOCK_W+:BLOCK_W];
        wire [FIELDS_W-1:0] source_fields = {
          held_end_off_reg[p*OFF_W+:OFF_W],
          held_hw_len_reg[p*HW_LEN_W+:HW_LEN_W],
          held_next_off_reg[p*OFF_W+:OFF_W],
          held_kind_reg[p*KIND_W+:KIND_W],
          held_taken_reg[p],
          held_target_reg[p*PC_W+:PC_W]
        };

        assign look_block_eq[r*REQS+p]  = l0_wr_block[r*BLOCK_W+:BLOCK_W] == source_block;
        assign look_target_eq[r*REQS+p] = l0_wr_target[r*PC_W+BLOCK_LSB+:BLOCK_W] == source_block;
        assign look_fields_eq[r*REQS+p] = fields == source_fields;
      end
    end
  endgenerate

  reg [REQS*REQS-1:0] held_block_eq_reg;
  reg [REQS*REQS-1:0] held_target_eq_reg;
  reg [REQS*REQS-1:0] held_fields_eq_reg;

  always @(posedge clk) begin
    held_block_eq_reg  <= look_block_eq;
    held_target_eq_reg <= look_target_eq;
    held_fields_eq_reg <= look_fields_eq;
  end

  // Correct the held compares at the entries written at the end of the
  // request cycle, so that a request is judged on the entries as they are now
  wire [REQS*ENTRIES-1:0] req_hit_vec;
  wire [REQS*ENTRIES-1:0] req_link_vec;
  wire [REQS*ENTRIES-1:0] req_same_vec;

  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_fresh
      wire [IDX_W-1:0] upd_written = wrote_idx_reg[0+:IDX_W];
      wire [IDX_W-1:0] p2_written = wrote_idx_reg[IDX_W+:IDX_W];
      wire [ENTRIES-1:0] upd_mask = {ENTRIES{wrote_valid_reg[0]}} & (one << upd_written);
      wire [ENTRIES-1:0] p2_mask = {ENTRIES{wrote_valid_reg[1]}} & (one << p2_written);
      wire [ENTRIES-1:0] kept = ~(upd_mask | p2_mask);
      wire upd_hit = wrote_source_reg ? held_block_eq_reg[r*REQS+1] : held_block_eq_reg[r*REQS];
      wire upd_link = wrote_source_reg ? held_target_eq_reg[r*REQS+1] : held_target_eq_reg[r*REQS];
      wire upd_same = upd_hit &&
          (wrote_source_reg ? held_fields_eq_reg[r*REQS+1] : held_fields_eq_reg[r*REQS]);
      wire p2_hit = held_block_eq_reg[r*REQS+P2_REQ];
      wire p2_link = held_target_eq_reg[r*REQS+P2_REQ];
      wire p2_same = p2_hit && held_fields_eq_reg[r*REQS+P2_REQ];

      assign req_hit_vec[r*ENTRIES+:ENTRIES] = (held_hit_vec_reg[r*ENTRIES+:ENTRIES] & kept) |
          (upd_mask & {ENTRIES{upd_hit}}) | (p2_mask & {ENTRIES{p2_hit}});
      assign req_link_vec[r*ENTRIES+:ENTRIES] = (held_link_vec_reg[r*ENTRIES+:ENTRIES] & kept) |
          (upd_mask & {ENTRIES{upd_link}}) | (p2_mask & {ENTRIES{p2_link}});
      assign req_same_vec[r*ENTRIES+:ENTRIES] = (held_same_vec_reg[r*ENTRIES+:ENTRIES] & kept) |
          (upd_mask & {ENTRIES{upd_same}}) | (p2_mask & {ENTRIES{p2_same}});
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

  // Decide which requests change the L0. The linked and unlinked matches are
  // reduced apart so that the link search only gates the last step.
  wire [REQS-1:0] req_change;

  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_change
      wire same_linked = |(req_same_vec[r*ENTRIES+:ENTRIES] & link_valid_reg);
      wire same_any = |req_same_vec[r*ENTRIES+:ENTRIES];

      assign req_change[r] = held_req_reg[r] && !same_linked && !(same_any && !req_link_found[r]);
    end
  endgenerate

  // List the victim candidates, all taken from registers. From bit 0 up they
  // are the lowest and second lowest invalid entries and the pointer plus 0,
  // 1 and 2.
  localparam CANDS = 5;
  localparam RR_CAND = 2;

  // Victims are taken from the invalid entries lowest first, and no entry is
  // ever made invalid outside reset, so the valid entries are always 0 to
  // fill_reg - 1 (asserted). The count stands in for a search of the valid
  // bits, which is too slow in front of the write.
  reg [IDX_W:0] fill_reg;
  wire any_invalid = !fill_reg[IDX_W];
  wire two_invalid = fill_reg < ENTRIES - 1;
  wire [IDX_W-1:0] lowest_invalid = fill_reg[IDX_W-1:0];

  // Keep the candidates after the count and the pointer in registers, as
  // indexes and one-hot, so that no add or decode sits in front of the
  // victim choice of the write cycle
  reg [IDX_W-1:0] fill_plus1_reg;
  reg [ENTRIES-1:0] fill_vec_reg;
  reg [IDX_W-1:0] rr_plus1_reg;
  reg [IDX_W-1:0] rr_plus2_reg;
  reg [ENTRIES-1:0] rr_vec_reg;
  wire [CANDS*IDX_W-1:0] cand_idx = {
    rr_plus2_reg, rr_plus1_reg, rr_ptr_reg, fill_plus1_reg, lowest_invalid
  };
  wire low_on_rr = lowest_invalid == rr_ptr_reg;

  function [ENTRIES-1:0] rotate;
    input [ENTRIES-1:0] vec;
    input [1:0] step;
    begin
      case (step)
        2'd0: rotate = vec;
        2'd1: rotate = {vec[ENTRIES-2:0], vec[ENTRIES-1]};
        2'd2: rotate = {vec[ENTRIES-3:0], vec[ENTRIES-1:ENTRIES-2]};
        default: rotate = {vec[ENTRIES-4:0], vec[ENTRIES-1:ENTRIES-3]};
      endcase
    end
  endfunction

  wire [CANDS*ENTRIES-1:0] cand_vec = {
    rotate(rr_vec_reg, 2'd2),
    rotate(rr_vec_reg, 2'd1),
    rr_vec_reg,
    rotate(fill_vec_reg, 2'd1),
    fill_vec_reg
  };

  // Compare the candidates with every link
  wire [CANDS*ENTRIES-1:0] link_names;

  genvar c;
  generate
    for (c = 0; c < CANDS; c = c + 1) begin : g_cand
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        assign link_names[c*ENTRIES+e] = link_reg[e] == cand_idx[c*IDX_W+:IDX_W];
      end
    end
  endgenerate

  // Match each request's hit and link with the candidates, one-hot, as a
  // block has at most one entry
  wire [REQS*CANDS-1:0] hit_at;
  wire [REQS*CANDS-1:0] link_at;

  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_req_cand
      for (c = 0; c < CANDS; c = c + 1) begin : g_cand
        assign hit_at[r*CANDS+c] =
            |(req_hit_vec[r*ENTRIES+:ENTRIES] & cand_vec[c*ENTRIES+:ENTRIES]);
        assign link_at[r*CANDS+c] =
            |(req_link_vec[r*ENTRIES+:ENTRIES] & cand_vec[c*ENTRIES+:ENTRIES]);
      end
    end
  endgenerate

  // Compare P2's block with each update block
  wire [BLOCK_W-1:0] p2_block = held_block_reg[P2_REQ*BLOCK_W+:BLOCK_W];
  wire [1:0] same_block;

  generate
    for (r = 0; r < 2; r = r + 1) begin : g_same_block
      assign same_block[r] = p2_block == held_block_reg[r*BLOCK_W+:BLOCK_W];
    end
  endgenerate

  // Work out the victims and cross-port rules for every outcome of the change
  // decisions, which settle last. Scenario 2s+p has the update write from
  // request s (none for s = 2) and P2's write when p is set.
  localparam SCENS = 6;

  wire [SCENS-1:0] scen_upd_apply;
  wire [SCENS-1:0] scen_upd_alloc;
  wire [SCENS-1:0] scen_upd_link_valid;
  wire [SCENS-1:0] scen_p2_link_valid;
  wire [SCENS*ENTRIES-1:0] scen_p2_write;
  wire [SCENS*ENTRIES-1:0] scen_upd_write;
  wire [SCENS*ENTRIES-1:0] scen_link_valid_next;
  wire [SCENS*IDX_W-1:0] scen_upd_idx;
  wire [SCENS*IDX_W-1:0] scen_p2_idx;
  wire [SCENS*2-1:0] scen_rr_advance;

  genvar s;
  generate
    for (s = 0; s < SCENS; s = s + 1) begin : g_scen
      localparam SRC = s / 2;
      localparam [0:0] UPD = SRC < 2;
      localparam [0:0] WITH_P2 = (s % 2) == 1;
      localparam REQ = UPD ? SRC : 1;

      // Update source and P2's write
      wire upd_hit = req_hit[REQ];
      wire skip = UPD && hit_at[REQ*CANDS+RR_CAND];
      wire p2_alloc = WITH_P2 && !req_hit[P2_REQ];
      wire p2_took_invalid = p2_alloc && any_invalid;
      wire p2_took_rr = p2_alloc && !any_invalid;
      wire upd_apply = UPD && !(WITH_P2 && same_block[REQ]);
      wire upd_alloc = upd_apply && !upd_hit;

      // Choose P2's victim, skipping the entry that the update write hits
      wire [CANDS-1:0] p2_cand = {
        1'b0, !any_invalid && skip, !any_invalid && !skip, 1'b0, any_invalid
      };

      // Choose the update victim, skipping P2's entry
      wire upd_any_invalid = p2_took_invalid ? two_invalid : any_invalid;
      wire [1:0] rr_step = !WITH_P2 ? 2'd0 :
          req_hit[P2_REQ] ? {1'b0, hit_at[P2_REQ*CANDS+RR_CAND]} :
          any_invalid ? {1'b0, low_on_rr} : 2'd1 + skip;
      wire [CANDS-1:0] upd_cand = {
        !upd_any_invalid && rr_step == 2'd2,
        !upd_any_invalid && rr_step == 2'd1,
        !upd_any_invalid && rr_step == 2'd0,
        upd_any_invalid && p2_took_invalid,
        upd_any_invalid && !p2_took_invalid
      };

      // Encode the victims
      reg [IDX_W-1:0] p2_victim;
      reg [IDX_W-1:0] upd_victim;
      integer k;
      always @* begin
        p2_victim  = {IDX_W{1'b0}};
        upd_victim = {IDX_W{1'b0}};
        for (k = 0; k < CANDS; k = k + 1) begin
          if (p2_cand[k]) p2_victim = p2_victim | cand_idx[k*IDX_W+:IDX_W];
          if (upd_cand[k]) upd_victim = upd_victim | cand_idx[k*IDX_W+:IDX_W];
        end
      end

      // Advance the pointer past the last victim it supplied
      wire [1:0] rr_advance = (upd_alloc && !upd_any_invalid) ? rr_step + 2'd1 :
          p2_took_rr ? 2'd1 + skip : 2'd0;

      // Drop a new link that names a victim of this cycle
      wire [CANDS-1:0] upd_link_at = link_at[REQ*CANDS+:CANDS];
      wire [CANDS-1:0] p2_link_at = link_at[P2_REQ*CANDS+:CANDS];

      assign scen_upd_link_valid[s] = req_link_found[REQ] &&
          !(upd_alloc && |(upd_link_at & upd_cand)) && !(p2_alloc && |(upd_link_at & p2_cand));
      assign scen_p2_link_valid[s] = req_link_found[P2_REQ] &&
          !(p2_alloc && |(p2_link_at & p2_cand)) && !(upd_alloc && |(p2_link_at & upd_cand));
      assign scen_upd_apply[s] = upd_apply;
      assign scen_upd_alloc[s] = upd_alloc;
      assign scen_upd_idx[s*IDX_W+:IDX_W] = upd_alloc ? upd_victim : req_hit_idx[REQ*IDX_W+:IDX_W];
      assign scen_p2_idx[s*IDX_W+:IDX_W] = p2_alloc ? p2_victim : req_hit_idx[P2_REQ*IDX_W+:IDX_W];
      assign scen_rr_advance[s*2+:2] = rr_advance;

      // Resolve each entry's writes and next link bit
      wire p2_hit_go = WITH_P2 && req_hit[P2_REQ];
      wire upd_hit_go = upd_apply && upd_hit;
      wire [CANDS-1:0] p2_cand_go = {CANDS{p2_alloc}} & p2_cand;
      wire [CANDS-1:0] upd_cand_go = {CANDS{upd_alloc}} & upd_cand;
      wire [CANDS-1:0] kill = p2_cand_go | upd_cand_go;

      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        wire [CANDS-1:0] at_entry;
        wire [CANDS-1:0] link_names_entry;

        for (c = 0; c < CANDS; c = c + 1) begin : g_cand
          assign at_entry[c] = cand_vec[c*ENTRIES+e];
          assign link_names_entry[c] = link_names[c*ENTRIES+e];
        end

        wire p2_write = (p2_hit_go && req_hit_vec[P2_REQ*ENTRIES+e]) || |(p2_cand_go & at_entry);
        wire upd_write = (upd_hit_go && req_hit_vec[REQ*ENTRIES+e]) || |(upd_cand_go & at_entry);
        wire clear = link_valid_reg[e] && |(kill & link_names_entry);

        assign scen_p2_write[s*ENTRIES+e] = p2_write;
        assign scen_upd_write[s*ENTRIES+e] = upd_write;
        assign scen_link_valid_next[s*ENTRIES+e] = p2_write ? scen_p2_link_valid[s] :
            upd_write ? scen_upd_link_valid[s] : link_valid_reg[e] && !clear;
      end
    end
  endgenerate

  // Select the scenario from the change decisions, one-hot
  wire [SCENS-1:0] scen = {
    !req_change[0] && !req_change[1] && req_change[2],
    !req_change[0] && !req_change[1] && !req_change[2],
    !req_change[0] && req_change[1] && req_change[2],
    !req_change[0] && req_change[1] && !req_change[2],
    req_change[0] && req_change[2],
    req_change[0] && !req_change[2]
  };

  // Select the scenario's results
  wire p2_go = req_change[P2_REQ];
  wire p2_alloc = p2_go && !req_hit[P2_REQ];
  wire upd_apply = |(scen & scen_upd_apply);
  wire upd_alloc = |(scen & scen_upd_alloc);
  reg [IDX_W-1:0] upd_idx;
  reg [IDX_W-1:0] p2_idx;
  reg [1:0] rr_advance;

  integer n;
  always @* begin
    upd_idx = {IDX_W{1'b0}};
    p2_idx = {IDX_W{1'b0}};
    rr_advance = 2'd0;
    for (n = 0; n < SCENS; n = n + 1) begin
      upd_idx = upd_idx | ({IDX_W{scen[n]}} & scen_upd_idx[n*IDX_W+:IDX_W]);
      p2_idx = p2_idx | ({IDX_W{scen[n]}} & scen_p2_idx[n*IDX_W+:IDX_W]);
      rr_advance = rr_advance | ({2{scen[n]}} & scen_rr_advance[n*2+:2]);
    end
  end

  // Select each entry's write source and next link bit
  wire [ENTRIES-1:0] p2_sel;
  wire [ENTRIES-1:0] upd0_sel;
  wire [ENTRIES-1:0] upd1_sel;
  wire [ENTRIES-1:0] link_valid_next;

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_select
      wire [SCENS-1:0] p2_write;
      wire [3:0] upd_write;
      wire [SCENS-1:0] link_valid;

      for (s = 0; s < SCENS; s = s + 1) begin : g_scen
        assign p2_write[s]   = scen_p2_write[s*ENTRIES+e];
        assign link_valid[s] = scen_link_valid_next[s*ENTRIES+e];
      end

      for (s = 0; s < 4; s = s + 1) begin : g_upd
        assign upd_write[s] = scen_upd_write[s*ENTRIES+e];
      end

      assign p2_sel[e] = |(scen & p2_write);
      assign upd0_sel[e] = |(scen[1:0] & upd_write[1:0]);
      assign upd1_sel[e] = |(scen[3:2] & upd_write[3:2]);
      assign link_valid_next[e] = |(scen & link_valid);
    end
  endgenerate

  wire [ENTRIES-1:0] valid_next = valid_reg | p2_sel | upd0_sel | upd1_sel;

  // Count the invalid entries taken. P2 takes the lowest one first.
  wire p2_took_invalid = p2_alloc && any_invalid;
  wire upd_took_invalid = upd_alloc && (p2_took_invalid ? two_invalid : any_invalid);
  wire [1:0] fill_advance = {1'b0, p2_took_invalid} + {1'b0, upd_took_invalid};
  wire [IDX_W:0] fill_next = fill_reg + {{IDX_W{1'b0}}, p2_took_invalid} +
      {{IDX_W{1'b0}}, upd_took_invalid};

  // Step the pointer and the count together with their copies
  wire [IDX_W-1:0] rr_plus3 = rr_plus2_reg + 1'b1;
  wire [IDX_W-1:0] rr_plus4 = rr_plus2_reg + {{(IDX_W - 2) {1'b0}}, 2'd2};
  wire [IDX_W-1:0] rr_plus5 = rr_plus2_reg + {{(IDX_W - 2) {1'b0}}, 2'd3};
  wire [IDX_W-1:0] fill_plus2 = fill_plus1_reg + 1'b1;
  wire [IDX_W-1:0] fill_plus3 = fill_plus1_reg + {{(IDX_W - 2) {1'b0}}, 2'd2};
  reg [IDX_W-1:0] rr_plus1_next;
  reg [IDX_W-1:0] rr_plus2_next;
  reg [IDX_W-1:0] fill_plus1_next;

  always @* begin
    case (rr_advance)
      2'd0: begin
        rr_ptr_next   = rr_ptr_reg;
        rr_plus1_next = rr_plus1_reg;
        rr_plus2_next = rr_plus2_reg;
      end
      2'd1: begin
        rr_ptr_next   = rr_plus1_reg;
        rr_plus1_next = rr_plus2_reg;
        rr_plus2_next = rr_plus3;
      end
      2'd2: begin
        rr_ptr_next   = rr_plus2_reg;
        rr_plus1_next = rr_plus3;
        rr_plus2_next = rr_plus4;
      end
      default: begin
        rr_ptr_next   = rr_plus3;
        rr_plus1_next = rr_plus4;
        rr_plus2_next = rr_plus5;
      end
    endcase
    case (fill_advance)
      2'd0: fill_plus1_next = fill_plus1_reg;
      2'd1: fill_plus1_next = fill_plus2;
      default: fill_plus1_next = fill_plus3;
    endcase
  end
  reg [ENTRIES-1:0] taken_next;

  integer b;
  always @* begin
    for (b = 0; b < ENTRIES; b = b + 1) begin
      taken_next[b] = p2_sel[b] ? held_taken_reg[P2_REQ] : upd0_sel[b] ? held_taken_reg[0] :
          upd1_sel[b] ? held_taken_reg[1] : taken_reg[b];
    end
  end

  // Write the entries
  integer w;
  always @(posedge clk) begin
    for (w = 0; w < ENTRIES; w = w + 1) begin
      if (p2_sel[w]) begin
        block_reg[w] <= p2_block;
        end_off_reg[w] <= held_end_off_reg[P2_REQ*OFF_W+:OFF_W];
        hw_len_reg[w] <= held_hw_len_reg[P2_REQ*HW_LEN_W+:HW_LEN_W];
        next_off_reg[w] <= held_next_off_reg[P2_REQ*OFF_W+:OFF_W];
        kind_reg[w] <= held_kind_reg[P2_REQ*KIND_W+:KIND_W];
        target_reg[w] <= held_target_reg[P2_REQ*PC_W+:PC_W];
        link_reg[w] <= req_link_idx[P2_REQ*IDX_W+:IDX_W];
      end else if (upd0_sel[w]) begin
        block_reg[w] <= held_block_reg[0+:BLOCK_W];
        end_off_reg[w] <= held_end_off_reg[0+:OFF_W];
        hw_len_reg[w] <= held_hw_len_reg[0+:HW_LEN_W];
        next_off_reg[w] <= held_next_off_reg[0+:OFF_W];
        kind_reg[w] <= held_kind_reg[0+:KIND_W];
        target_reg[w] <= held_target_reg[0+:PC_W];
        link_reg[w] <= req_link_idx[0+:IDX_W];
      end else if (upd1_sel[w]) begin
        block_reg[w] <= held_block_reg[BLOCK_W+:BLOCK_W];
        end_off_reg[w] <= held_end_off_reg[OFF_W+:OFF_W];
        hw_len_reg[w] <= held_hw_len_reg[HW_LEN_W+:HW_LEN_W];
        next_off_reg[w] <= held_next_off_reg[OFF_W+:OFF_W];
        kind_reg[w] <= held_kind_reg[KIND_W+:KIND_W];
        target_reg[w] <= held_target_reg[PC_W+:PC_W];
        link_reg[w] <= req_link_idx[IDX_W+:IDX_W];
      end
    end
  end

  // Update the valid, taken and link bits
  always @(posedge clk) begin
    taken_reg <= taken_next;
    wrote_source_reg <= !req_change[0];
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      link_valid_reg <= {ENTRIES{1'b0}};
      rr_ptr_reg <= {IDX_W{1'b0}};
      rr_plus1_reg <= {{(IDX_W - 1) {1'b0}}, 1'b1};
      rr_plus2_reg <= {{(IDX_W - 2) {1'b0}}, 2'd2};
      rr_vec_reg <= one;
      fill_plus1_reg <= {{(IDX_W - 1) {1'b0}}, 1'b1};
      fill_vec_reg <= one;
      held_req_reg <= {REQS{1'b0}};
      wrote_valid_reg <= 2'b00;
      fill_reg <= {(IDX_W + 1) {1'b0}};
    end else begin
      fill_reg <= fill_next;
      valid_reg <= valid_next;
      link_valid_reg <= link_valid_next;
      rr_ptr_reg <= rr_ptr_next;
      rr_plus1_reg <= rr_plus1_next;
      rr_plus2_reg <= rr_plus2_next;
      rr_vec_reg <= rotate(rr_vec_reg, rr_advance);
      fill_plus1_reg <= fill_plus1_next;
      fill_vec_reg <= rotate(fill_vec_reg, fill_advance);
      held_req_reg <= held_req_next;
      wrote_valid_reg <= l0_wr_valid;
    end
  end

  // Report the writes
  assign l0_upd_change = look_change;
  assign l0_wr_valid = {p2_go, upd_apply};
  assign l0_wr_idx = {p2_idx, upd_idx};
  assign l0_wr_alloc = {p2_alloc, upd_alloc};

endmodule
