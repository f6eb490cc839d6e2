// Micro-op queue checker

`include "af_defines.vh"

module af_uop_queue_chk (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 rs_valid,
    input logic                                                 rs_internal,
    input logic [                            `AF_FTQ_PTR_W-1:0] ftq_tail,
    input logic                                                 bpu_ovr_valid,
    input logic [                            `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input logic [                                `AF_OFF_W-1:0] bpu_ovr_end_off,
    input logic                                                 dec_uq_valid,
    input logic                                                 uq_dec_ready,
    input logic                                                 uq_dec_take,
    input logic [                  `AF_DEC_LANES*`AF_UOP_W-1:0] dec_uq_uop,
    input logic [                            `AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    input logic                                                 dec_uq_entry_done,
    input logic [                                          1:0] uc_uq_valid,
    input logic                                                 uq_uc_take,
    input logic [                          2*`AF_FTQ_PTR_W-1:0] uc_uq_ftq_idx,
    input logic [                          2*`AF_DEC_LANES-1:0] uc_uq_uop_valid,
    input logic [                          2*`AF_DEC_LANES-1:0] uc_uq_uop_ent,
    input logic [                          2*`AF_DEC_LANES-1:0] keep_wide,
    input logic                                                 uq_bnd_valid,
    input logic [                            `AF_DEC_LANES-1:0] m_uop_valid,
    input logic                                                 m_uop_ready,
    input logic [                  `AF_DEC_LANES*`AF_UOP_W-1:0] m_uop_data,
    input logic [              `AF_DEC_LANES*`AF_FTQ_IDX_W-1:0] m_uop_ftq_idx,
    input logic [                            `AF_DEC_LANES-1:0] m_uop_last,
    input logic [                            `AF_DEC_LANES-1:0] m_uop_taken,
    input logic [                          `AF_GRP_ENTRIES-1:0] m_grp_valid,
    input logic [            `AF_GRP_ENTRIES*`AF_FTQ_IDX_W-1:0] m_grp_ftq_idx,
    input logic [                 `AF_GRP_ENTRIES*`AF_PC_W-1:0] m_grp_start_pc,
    input logic [                 `AF_GRP_ENTRIES*`AF_PC_W-1:0] m_grp_target,
    input logic [                             `AF_UQ_CNT_W-1:0] count,
    input logic                                                 stop,
    input logic                                                 grp_write,
    input logic                                                 keep_any,
    input logic [          `AF_DEC_LANES*(`AF_FTQ_PTR_W+1)-1:0] window,
    input logic [`AF_DEC_LANES*(`AF_UOP_W+`AF_FTQ_PTR_W+3)-1:0] head_slots
);

  localparam int LANES = `AF_DEC_LANES;
  localparam int WIDE = 2 * `AF_DEC_LANES;
  localparam int ENTRIES = `AF_GRP_ENTRIES;
  localparam int IDX_W = `AF_FTQ_IDX_W;
  localparam int PTR_W = `AF_FTQ_PTR_W;

  function automatic logic younger(input logic [PTR_W-1:0] p, input logic [PTR_W-1:0] ref_idx);
    logic [PTR_W-1:0] diff;
    diff = p - ref_idx;
    return (diff != '0) && (diff <= (1 << (PTR_W - 1)));
  endfunction

  // Every valid lane names a valid slot, and every valid slot has a lane
  function automatic logic lanes_match_slots(
      input logic [LANES-1:0] valid, input logic [LANES*IDX_W-1:0] lane_idx, input logic [ENTRIES-1:0] grp_valid,
      input logic [ENTRIES*IDX_W-1:0] grp_idx);
    logic ok;
    logic found;
    ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      found = 1'b0;
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (grp_valid[slot] && grp_idx[slot*IDX_W+:IDX_W] == lane_idx[lane*IDX_W+:IDX_W]) found = 1'b1;
      end
      if (valid[lane] && !found) ok = 1'b0;
    end
    for (int slot = 0; slot < ENTRIES; slot++) begin
      found = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (valid[lane] && grp_idx[slot*IDX_W+:IDX_W] == lane_idx[lane*IDX_W+:IDX_W]) found = 1'b1;
      end
      if (grp_valid[slot] && !found) ok = 1'b0;
    end
    return ok;
  endfunction

  // Slots strictly in FTQ order, and lanes never step back to an older slot
  function automatic logic in_ftq_order(input logic [LANES-1:0] valid, input logic [LANES*IDX_W-1:0] lane_idx,
                                        input logic [ENTRIES-1:0] grp_valid,
                                        input logic [ENTRIES*IDX_W-1:0] grp_idx);
    logic         ok;
    logic [IDX_W-1:0] base;
    logic [IDX_W-1:0] distance;
    logic [IDX_W-1:0] prev;
    ok   = 1'b1;
    base = grp_idx[0+:IDX_W];
    prev = '0;
    for (int slot = 1; slot < ENTRIES; slot++) begin
      distance = grp_idx[slot*IDX_W+:IDX_W] - base;
      if (grp_valid[slot] && distance <= grp_idx[(slot-1)*IDX_W+:IDX_W] - base) ok = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      distance = lane_idx[lane*IDX_W+:IDX_W] - base;
      if (valid[lane] && distance < prev) ok = 1'b0;
      if (valid[lane]) prev = distance;
    end
    return ok;
  endfunction

  // Reference order of accepted groups and entries, on both paths
  logic         sync_q;
  logic [PTR_W-1:0] expect_q;
  logic [PTR_W-1:0] expect_now;
  logic         youngest_valid_q;
  logic [PTR_W-1:0] youngest_q;
  logic         busy;
  logic         uc_write;
  wire          rs_port = rs_valid && !rs_internal;
  wire [PTR_W-1:0] uc_idx0 = uc_uq_ftq_idx[PTR_W-1:0];
  wire [PTR_W-1:0] uc_idx1 = uc_uq_ftq_idx[2*PTR_W-1:PTR_W];
  wire [PTR_W-1:0] uc_newest = uc_uq_valid[1] ? uc_idx1 : uc_idx0;

  assign expect_now = sync_q ? ftq_tail : expect_q;
  assign uc_write = uq_uc_take && !stop && !rs_valid;
  assign busy = (count != '0) || m_uop_valid[0];

  always_ff @(posedge clk) begin
    if (!rst_n || rs_port) begin
      sync_q           <= 1'b1;
      expect_q         <= '0;
      youngest_valid_q <= 1'b0;
    end else if (rs_valid) begin
      sync_q <= 1'b1;
    end else begin
      sync_q   <= 1'b0;
      expect_q <= expect_now;
      if (uq_dec_take && dec_uq_entry_done) begin
        expect_q <= dec_uq_ftq_idx + 1'b1;
      end else if (uc_write) begin
        expect_q <= uc_newest + 1'b1;
      end else if (bpu_ovr_valid && younger(expect_now, bpu_ovr_idx)) begin
        expect_q <= bpu_ovr_idx + 1'b1;
      end
      if (grp_write && keep_any) begin
        youngest_valid_q <= 1'b1;
        youngest_q       <= dec_uq_ftq_idx;
      end else if (uc_write && keep_wide != '0) begin
        youngest_valid_q <= 1'b1;
        youngest_q       <= uc_newest;
      end
    end
  end

  // Lanes and slots
  a_keep_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grp_write || uc_write) |-> (keep_wide & (keep_wide + 1'b1)) == '0)
  else $error("af_uop_queue_chk: a write keeps lanes that are not a prefix");

  a_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (m_uop_valid & (m_uop_valid + 1'b1)) == '0);

  a_slots_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (m_grp_valid & (m_grp_valid + 1'b1)) == '0);

  a_slots_with_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) m_uop_valid[0] == m_grp_valid[0]);

  a_lane_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_match_slots(
      m_uop_valid, m_uop_ftq_idx, m_grp_valid, m_grp_ftq_idx
  ));

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_ftq_order(
      m_uop_valid, m_uop_ftq_idx, m_grp_valid, m_grp_ftq_idx
  ));

  a_taken_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) (m_uop_taken & ~m_uop_last) == '0);

  // Stable under backpressure, also across the internal restart
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_uop_valid[0] && !m_uop_ready && !rs_port |=>
      $stable(
      m_uop_valid
  ) && $stable(
      m_uop_data
  ) && $stable(
      m_uop_ftq_idx
  ) && $stable(
      m_uop_last
  ) && $stable(
      m_uop_taken
  ) && $stable(
      m_grp_valid
  ) && $stable(
      m_grp_ftq_idx
  ) && $stable(
      m_grp_start_pc
  ) && $stable(
      m_grp_target
  ));

  // Occupancy
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) count <= `AF_UQ_DEPTH);

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      uq_dec_ready |-> count <= `AF_UQ_DEPTH - `AF_DEC_LANES);

  // Nothing moves in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> m_uop_valid == '0 && !uq_dec_ready);

  // A port restart empties the lanes at the end of its cycle
  a_restart_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rs_port |=> m_uop_valid == '0);

  c_internal_hold :
  cover property (@(posedge clk) disable iff (!rst_n) rs_internal && m_uop_valid[0] && !m_uop_ready);

  // Both paths accept only the entry expected next in FTQ order, so nothing
  // is accepted out of order or twice, and one path at a time
  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n) uq_dec_take |-> dec_uq_ftq_idx == expect_now)
  else $error("af_uop_queue_chk: decode-path group accepted out of FTQ order");

  a_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n) uc_write |-> uc_idx0 == expect_now)
  else $error("af_uop_queue_chk: micro-op cache entry accepted out of FTQ order");

  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) !(uq_dec_take && uq_uc_take))
  else $error("af_uop_queue_chk: both paths accepted in one cycle");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (uq_dec_take |-> dec_uq_valid && uq_dec_ready) and (uq_uc_take |-> uc_uq_valid[0]))
  else $error("af_uop_queue_chk: take without an offer");

  a_no_take_restart :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid |-> !uq_dec_take && !uq_uc_take)
  else $error("af_uop_queue_chk: take in a restart cycle");

  // Pairs from the micro-op cache are consecutive entries. Behind a trimmed
  // entry 0 the lanes written have a gap, so entry 1 is restarted.
  wire pair_cut = uc_uq_valid[1] && ((uc_uq_uop_valid & ~uc_uq_uop_ent & ~keep_wide) != '0);

  a_pair_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_uq_valid[1] |-> uc_uq_valid[0] && uc_idx1 == uc_idx0 + 1'b1)
  else $error("af_uop_queue_chk: micro-op cache pair of entries that do not follow each other");

  a_pair_cut :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && uc_write && pair_cut |=> uq_bnd_valid)
  else $error("af_uop_queue_chk: entry 0 of a pair trimmed without a restart of entry 1");

  a_wide_room :
  assert property (@(posedge clk) disable iff (!rst_n) uc_write |-> count <= `AF_UQ_DEPTH - WIDE)
  else $error("af_uop_queue_chk: micro-op cache entries taken without sixteen free slots");

  // A group waiting on its path is never older than the entry expected
  a_wait_younger :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_uq_valid && !stop && !rs_valid && !sync_q && dec_uq_ftq_idx != expect_now |->
      younger(dec_uq_ftq_idx, expect_now))
  else $error("af_uop_queue_chk: waiting group older than the entry expected");

  // The internal redirect is one cycle long
  a_bnd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) uq_bnd_valid |=> !uq_bnd_valid)
  else $error("af_uop_queue_chk: internal redirect longer than one cycle");

  // Nothing queued beyond an override
  a_override_younger :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_ovr_valid && !rs_valid && busy && youngest_valid_q |->
      !younger(
      youngest_q, bpu_ovr_idx
  ));

  // A group written in the cycle of its entry's override keeps nothing past
  // the new end, so a trimmed exception tag cannot stop the path
  logic ovr_trim_ok;
  always_comb begin
    ovr_trim_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (keep_wide[lane] && dec_uq_uop[lane*`AF_UOP_W+102+:`AF_OFF_W] > bpu_ovr_end_off) ovr_trim_ok = 1'b0;
    end
  end

  a_override_trim :
  assert property (@(posedge clk) disable iff (!rst_n)
      uq_dec_take && bpu_ovr_valid && dec_uq_ftq_idx == bpu_ovr_idx |-> ovr_trim_ok)
  else $error("af_uop_queue_chk: micro-op past the new end of an entry overridden in its write cycle");

  c_override_trim :
  cover property (@(posedge clk) disable iff (!rst_n)
      uq_dec_take && bpu_ovr_valid && dec_uq_ftq_idx == bpu_ovr_idx);

  // Check the head window against the store for every live lane
  localparam int SLOT_W = `AF_UOP_W + PTR_W + 3;
  logic window_match;
  always_comb begin
    window_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < int'(count) && window[lane*(PTR_W+1)+:PTR_W+1] !== head_slots[lane*SLOT_W+`AF_UOP_W+:PTR_W+1])
        window_match = 1'b0;
    end
  end

  a_window_match :
  assert property (@(posedge clk) disable iff (!rst_n) !rs_port |-> window_match)
  else $error("af_uop_queue_chk: head window differs from the store");

  // Exercise
  c_full_group :
  cover property (@(posedge clk) disable iff (!rst_n) m_uop_valid[LANES-1] && m_uop_ready);

  c_four_entries :
  cover property (@(posedge clk) disable iff (!rst_n) m_grp_valid[ENTRIES-1] && m_uop_ready);

  c_pair_cut :
  cover property (@(posedge clk) disable iff (!rst_n) uc_write && pair_cut);

  c_pair_taken :
  cover property (@(posedge clk) disable iff (!rst_n) uc_write && uc_uq_valid[1]);

  c_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) dec_uq_valid && dec_uq_ftq_idx != expect_now && !stop);

  c_internal_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) uq_bnd_valid);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) count > `AF_UQ_DEPTH - `AF_DEC_LANES);

endmodule

bind af_uop_queue af_uop_queue_chk u_uop_queue_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rs_valid         (rs_valid),
    .rs_internal      (rs_internal),
    .ftq_tail         (ftq_tail),
    .bpu_ovr_valid    (bpu_ovr_valid),
    .bpu_ovr_idx      (bpu_ovr_idx),
    .bpu_ovr_end_off  (bpu_ovr_end_off),
    .dec_uq_valid     (dec_uq_valid),
    .uq_dec_ready     (uq_dec_ready),
    .uq_dec_take      (uq_dec_take),
    .dec_uq_uop       (dec_uq_uop),
    .dec_uq_ftq_idx   (dec_uq_ftq_idx),
    .dec_uq_entry_done(dec_uq_entry_done),
    .uc_uq_valid      (uc_uq_valid),
    .uq_uc_take       (uq_uc_take),
    .uc_uq_ftq_idx    (uc_uq_ftq_idx),
    .uc_uq_uop_valid  (uc_uq_uop_valid),
    .uc_uq_uop_ent    (uc_uq_uop_ent),
    .keep_wide        (keep),
    .uq_bnd_valid     (uq_bnd_valid),
    .m_uop_valid      (m_uop_valid),
    .m_uop_ready      (m_uop_ready),
    .m_uop_data       (m_uop_data),
    .m_uop_ftq_idx    (m_uop_ftq_idx),
    .m_uop_last       (m_uop_last),
    .m_uop_taken      (m_uop_taken),
    .m_grp_valid      (m_grp_valid),
    .m_grp_ftq_idx    (m_grp_ftq_idx),
    .m_grp_start_pc   (m_grp_start_pc),
    .m_grp_target     (m_grp_target),
    .count            (count_reg),
    .stop             (stop_reg),
    .grp_write        (grp_write),
    .keep_any         (keep[0]),
    .window           (window_reg),
    .head_slots       (rd_data)
);

// ---------------------------------------------------------------------------
// Order across both paths and the internal restart, as proved by the formal
// wrapper of af_uop_queue
// ---------------------------------------------------------------------------

module af_uop_queue_order_sva #(
    parameter int WIDE = 2 * `AF_DEC_LANES
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 rs_valid,
    input logic                                 rs_internal,
    input logic                                 any_write,
    input logic [                     WIDE-1:0] keep,
    input logic [           WIDE*`AF_UOP_W-1:0] in_uop,
    input logic [      WIDE*`AF_FTQ_PTR_W-1:0] in_idx,
    input logic [            `AF_DEC_LANES-1:0] m_uop_valid,
    input logic                                 m_uop_ready,
    input logic [  `AF_DEC_LANES*`AF_UOP_W-1:0] m_uop_data,
    input logic [`AF_DEC_LANES*`AF_FTQ_IDX_W-1:0] m_uop_ftq_idx
);

  localparam int L = `AF_DEC_LANES;
  localparam int U = `AF_UOP_W;
  localparam int I = `AF_FTQ_PTR_W;
  localparam int X = `AF_FTQ_IDX_W;

  typedef struct packed {
    logic [U-1:0] uop;
    logic [X-1:0] idx;
  } kept_t;

  kept_t kept[$];
  logic  transfer;
  logic  order_match;

  assign transfer = m_uop_valid[0] && m_uop_ready;

  // Record kept micro-ops with their FTQ entry, and retire delivered ones. A
  // port restart drops what is queued, the internal restart nothing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept.delete();
    end else begin
      if (transfer) begin
        for (int lane = 0; lane < L; lane++) begin
          if (m_uop_valid[lane] && kept.size() != 0) void'(kept.pop_front());
        end
      end
      if (rs_valid && !rs_internal) begin
        kept.delete();
      end else if (any_write) begin
        for (int lane = 0; lane < WIDE; lane++) begin
          if (keep[lane]) kept.push_back('{uop: in_uop[lane*U+:U], idx: in_idx[lane*I+:X]});
        end
      end
    end
  end

  // Delivered lanes are the oldest kept micro-ops, each with its own entry
  always_comb begin
    int position;
    order_match = 1'b1;
    position    = 0;
    for (int lane = 0; lane < L; lane++) begin
      if (transfer && m_uop_valid[lane]) begin
        if (position >= kept.size() || m_uop_data[lane*U+:U] !== kept[position].uop ||
            m_uop_ftq_idx[lane*X+:X] !== kept[position].idx) begin
          order_match = 1'b0;
        end
        position++;
      end
    end
  end

  a_uop_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_match)
  else $error("af_uop_queue_order_sva: micro-op lost, duplicated, out of order or with another FTQ entry");

endmodule

bind af_uop_queue af_uop_queue_order_sva #(
    .WIDE((UOP_CACHE_EN != 0) ? 2 * `AF_DEC_LANES : `AF_DEC_LANES)
) u_uop_queue_order_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rs_valid     (rs_valid),
    .rs_internal  (rs_internal),
    .any_write    (any_write),
    .keep         (keep),
    .in_uop       (in_uop),
    .in_idx       (in_idx),
    .m_uop_valid  (m_uop_valid),
    .m_uop_ready  (m_uop_ready),
    .m_uop_data   (m_uop_data),
    .m_uop_ftq_idx(m_uop_ftq_idx)
);
