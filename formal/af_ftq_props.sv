// FTQ formal properties

`include "af_defines.vh"

module af_ftq_props (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     rs_valid,
    input wire                                     rs_flush,
    input wire [                `AF_FTQ_IDX_W-1:0] rs_ftq_idx,
    input wire [                    `AF_OFF_W-1:0] rs_pc_off,
    input wire [                              2:0] rs_hw_len,
    input wire [                   `AF_KIND_W-1:0] rs_kind,
    input wire                                     rs_taken,
    input wire [                     `AF_PC_W-1:0] rs_target,
    input wire [                              1:0] cmt_valid,
    input wire [              2*`AF_FTQ_IDX_W-1:0] cmt_ftq_idx,
    input wire [                  2*`AF_OFF_W-1:0] cmt_pc_off,
    input wire [                          2*3-1:0] cmt_hw_len,
    input wire [                 2*`AF_KIND_W-1:0] cmt_kind,
    input wire [                              1:0] cmt_taken,
    input wire [                   2*`AF_PC_W-1:0] cmt_target,
    input wire [                              1:0] bpu_wr_valid,
    input wire [                   2*`AF_PC_W-1:0] bpu_wr_start_pc,
    input wire [                  2*`AF_OFF_W-1:0] bpu_wr_end_off,
    input wire [                              1:0] bpu_wr_taken,
    input wire [                 2*`AF_KIND_W-1:0] bpu_wr_kind,
    input wire [                   2*`AF_PC_W-1:0] bpu_wr_target,
    input wire [                 2*`AF_META_W-1:0] bpu_wr_meta,
    input wire [                 2*`AF_HIST_W-1:0] bpu_wr_hist,
    input wire [             2*`AF_RAS_CKPT_W-1:0] bpu_wr_ras,
    input wire [                              1:0] bpu_verify,
    input wire [                              1:0] bpu_verify_quiet,
    input wire                                     bpu_ovr_valid,
    input wire [                `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire [                    `AF_OFF_W-1:0] bpu_ovr_end_off,
    input wire                                     bpu_ovr_taken,
    input wire [                   `AF_KIND_W-1:0] bpu_ovr_kind,
    input wire [                     `AF_PC_W-1:0] bpu_ovr_target,
    input wire [                   `AF_META_W-1:0] bpu_ovr_meta,
    input wire [                              1:0] bpu_upd_take,
    input wire [                              1:0] fetch_ftq_take,
    input wire                                     ic_pf_take,
    input wire [                `AF_FTQ_PTR_W-1:0] uq_align_idx,
    input wire [`AF_GRP_ENTRIES*`AF_FTQ_PTR_W-1:0] uq_grp_idx,
    input wire [                              7:0] tag_number
);

  localparam I = `AF_FTQ_PTR_W;
  localparam X = `AF_FTQ_IDX_W;
  localparam P = `AF_PC_W;
  localparam W = `AF_UPD_W;
  localparam C = `AF_UPDQ_CNT_W;
  localparam DEPTH = `AF_FTQ_DEPTH;
  localparam UPDQ_DEPTH = `AF_UPDQ_DEPTH;
  localparam G = `AF_GRP_ENTRIES;

  wire [      I-1:0] ftq_tail;
  wire               ftq_alloc_ok;
  wire               ftq_restart_ok;
  wire [      P-1:0] ftq_rs_start_pc;
  wire [`AF_HIST_W-1:0] ftq_rs_hist;
  wire [`AF_RAS_CKPT_W-1:0] ftq_rs_ras;
  wire [        1:0] ftq_upd_valid;
  wire [    2*W-1:0] ftq_upd_rec;
  wire [          1:0] ftq_upd_skip;
  wire [        1:0] ftq_fetch_valid;
  wire [      I-1:0] ftq_fetch_idx;
  wire [    2*P-1:0] ftq_fetch_start_pc;
  wire [2*`AF_OFF_W-1:0] ftq_fetch_end_off;
  wire               ftq_pf_valid;
  wire [      I-1:0] ftq_pf_idx;
  wire [      P-1:0] ftq_pf_pc;
  wire [`AF_OFF_W-1:0] ftq_align_end_off;
  wire               ftq_align_taken;
  wire [    G*P-1:0] ftq_grp_start_pc;
  wire [    G*P-1:0] ftq_grp_target;

  af_ftq dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rs_valid          (rs_valid),
      .rs_flush          (rs_flush),
      .rs_ftq_idx        (rs_ftq_idx),
      .rs_pc_off         (rs_pc_off),
      .rs_hw_len         (rs_hw_len),
      .rs_kind           (rs_kind),
      .rs_taken          (rs_taken),
      .rs_target         (rs_target),
      .cmt_valid         (cmt_valid),
      .cmt_ftq_idx       (cmt_ftq_idx),
      .cmt_pc_off        (cmt_pc_off),
      .cmt_hw_len        (cmt_hw_len),
      .cmt_kind          (cmt_kind),
      .cmt_taken         (cmt_taken),
      .cmt_target        (cmt_target),
      .bpu_wr_valid      (bpu_wr_valid),
      .bpu_wr_start_pc   (bpu_wr_start_pc),
      .bpu_wr_end_off    (bpu_wr_end_off),
      .bpu_wr_taken      (bpu_wr_taken),
      .bpu_wr_kind       (bpu_wr_kind),
      .bpu_wr_target     (bpu_wr_target),
      .bpu_wr_meta       (bpu_wr_meta),
      .bpu_wr_hist       (bpu_wr_hist),
      .bpu_wr_ras        (bpu_wr_ras),
      .bpu_verify        (bpu_verify),
      .bpu_verify_quiet  (bpu_verify_quiet),
      .bpu_walk          (1'b0),
      .bpu_ovr_valid     (bpu_ovr_valid),
      .bpu_ovr_idx       (bpu_ovr_idx),
      .bpu_ovr_end_off   (bpu_ovr_end_off),
      .bpu_ovr_taken     (bpu_ovr_taken),
      .bpu_ovr_kind      (bpu_ovr_kind),
      .bpu_ovr_target    (bpu_ovr_target),
      .bpu_ovr_meta      (bpu_ovr_meta),
      .ftq_tail          (ftq_tail),
      .ftq_alloc_ok      (ftq_alloc_ok),
      .ftq_restart_ok    (ftq_restart_ok),
      .ftq_rs_start_pc   (ftq_rs_start_pc),
      .ftq_rs_hist       (ftq_rs_hist),
      .ftq_rs_ras        (ftq_rs_ras),
      .ftq_upd_valid     (ftq_upd_valid),
      .ftq_upd_rec       (ftq_upd_rec),
      .ftq_upd_skip      (ftq_upd_skip),
      .bpu_upd_take      (bpu_upd_take),
      .ftq_fetch_valid   (ftq_fetch_valid),
      .ftq_fetch_idx     (ftq_fetch_idx),
      .ftq_fetch_start_pc(ftq_fetch_start_pc),
      .ftq_fetch_end_off (ftq_fetch_end_off),
      .fetch_ftq_take    (fetch_ftq_take),
      .ftq_pf_valid      (ftq_pf_valid),
      .ftq_pf_idx        (ftq_pf_idx),
      .ftq_pf_pc         (ftq_pf_pc),
      .ic_pf_take        (ic_pf_take),
      .uq_align_idx      (uq_align_idx),
      .ftq_align_end_off (ftq_align_end_off),
      .ftq_align_taken   (ftq_align_taken),
      .uq_grp_idx        (uq_grp_idx),
      .ftq_grp_start_pc  (ftq_grp_start_pc),
      .ftq_grp_target    (ftq_grp_target)
  );

  // Start in reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Reference pointers, written from the Allocation and Restart rules
  reg [I-1:0] ref_head;
  reg [I-1:0] ref_tail;
  reg [I-1:0] ref_verified;
  reg [I-1:0] ref_fetch;
  reg [C-1:0] ref_updq_count;
  reg         restart_pending;
  reg         written;

  wire [I-1:0] live = ref_tail - ref_head;
  wire [I-1:0] verified_off = ref_verified - ref_head;
  wire [I-1:0] fetch_off = ref_fetch - ref_head;
  wire [I-1:0] ovr_off = bpu_ovr_idx - ref_head;
  wire [X-1:0] rs_rel = rs_ftq_idx - ref_head[X-1:0];
  wire [I-1:0] rs_off = {1'b0, rs_rel};
  wire [1:0] cmt_count = {1'b0, cmt_valid[0]} + {1'b0, cmt_valid[1]};
  wire [1:0] wr_count = {1'b0, bpu_wr_valid[0]} + {1'b0, bpu_wr_valid[1]};
  wire [1:0] fetch_offered = {1'b0, ftq_fetch_valid[0]} + {1'b0, ftq_fetch_valid[1]};
  wire [1:0] upd_offered = {1'b0, ftq_upd_valid[0]} + {1'b0, ftq_upd_valid[1]};
  wire       p1_write = bpu_wr_valid[0] && !rs_valid;
  wire       override = bpu_ovr_valid && !rs_valid;

  // Commit records name the oldest fetched entries, in order
  always @* begin
    if (rst_n) begin
      assume (!cmt_valid[1] || cmt_valid[0]);
      assume (!cmt_valid[0] || cmt_ftq_idx[X-1:0] == ref_head[X-1:0]);
      assume (!cmt_valid[1] || cmt_ftq_idx[2*X-1:X] == ref_head[X-1:0] + 1'b1);
      assume ({4'd0, cmt_count} <= verified_off);
      assume ({4'd0, cmt_count} <= fetch_off);
    end
  end

  // A redirect names a live entry, a flush a live entry or the tail
  always @* begin
    if (rst_n && rs_valid) begin
      if (!rs_flush) begin
        assume (rs_off < live);
        assume ({3'd0, cmt_count} <= {1'b0, rs_rel} + 1'b1);
      end else if (written) begin
        assume (rs_off <= live);
        assume ({3'd0, cmt_count} <= rs_rel);
      end else begin
        assume (cmt_count == 2'd0);
      end
    end
  end

  // P1 writes only while the allocation flag allows it
  always @* begin
    if (rst_n) begin
      assume (!bpu_wr_valid[1] || bpu_wr_valid[0]);
      if (p1_write) assume (restart_pending ? ftq_restart_ok : ftq_alloc_ok);
    end
  end

  // P2 verifies and overrides written, unverified entries
  always @* begin
    if (rst_n) begin
      assume (bpu_verify != 2'd3);
      if (!rs_valid && !bpu_ovr_valid) assume (verified_off + bpu_verify <= live);
      if (override) assume (ovr_off >= verified_off && ovr_off < live);
      // An override in the cycle of a restart names an entry that the
      // restart discards
      if (rs_valid && bpu_ovr_valid)
        assume (ovr_off >= verified_off && ovr_off < live && ovr_off >= rs_off + !rs_flush);
    end
  end

  // Consumers take only what is offered
  always @* begin
    if (rst_n) begin
      assume (fetch_ftq_take != 2'd3);
      assume (bpu_upd_take <= upd_offered);
      if (!rs_valid) begin
        assume (fetch_ftq_take <= fetch_offered);
        assume (!ic_pf_take || ftq_pf_valid);
      end
    end
  end

  // Step the reference
  wire [I-1:0] rs_ptr = ref_head + rs_off;
  wire         rs_beyond = rs_off > live;
  wire [I-1:0] rs_tail = !rs_flush ? rs_ptr + 1'b1 : rs_beyond ? ref_tail : rs_ptr;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_head        <= {I{1'b0}};
      ref_tail        <= {I{1'b0}};
      ref_verified    <= {I{1'b0}};
      ref_fetch       <= {I{1'b0}};
      ref_updq_count  <= {C{1'b0}};
      restart_pending <= 1'b0;
      written         <= 1'b0;
    end else begin
      ref_head       <= ref_head + cmt_count;
      ref_updq_count <= ref_updq_count + cmt_count - bpu_upd_take;
      if (rs_valid) begin
        ref_tail        <= rs_tail;
        ref_verified    <= rs_tail;
        ref_fetch       <= rs_tail + 1'b1;
        restart_pending <= 1'b1;
      end else if (bpu_ovr_valid) begin
        ref_tail     <= bpu_ovr_idx + 1'b1 + wr_count;
        ref_verified <= bpu_ovr_idx + 1'b1;
        ref_fetch    <= ref_fetch + fetch_ftq_take;
        if (bpu_wr_valid[0]) begin
          restart_pending <= 1'b0;
          written         <= 1'b1;
        end
      end else begin
        ref_tail     <= ref_tail + wr_count;
        ref_verified <= ref_verified + bpu_verify;
        ref_fetch    <= ref_fetch + fetch_ftq_take;
        if (bpu_wr_valid[0]) begin
          restart_pending <= 1'b0;
          written         <= 1'b1;
        end
      end
    end
  end

  // Unit pointers
  wire [I-1:0] head = dut.head_reg;
  wire [I-1:0] verified = dut.verified_reg;
  wire [I-1:0] fetch = dut.fetch_reg;
  wire [I-1:0] prefetch = dut.prefetch_reg;
  wire [I-1:0] tail = dut.tail_reg;
  wire [C-1:0] updq_count = dut.updq_count;
  wire [I-1:0] dut_live = tail - head;
  wire [I-1:0] dut_verified_off = verified - head;
  wire [I-1:0] dut_fetch_off = fetch - head;
  wire [I-1:0] dut_prefetch_off = prefetch - head;

  // Count the reset that every check needs first
  reg reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire check = rst_n && reset_seen;

  // Pointers follow the reference
  always @* begin
    if (check) begin
      assert (head == ref_head);
      assert (tail == ref_tail);
      assert (verified == ref_verified);
      assert (fetch == ref_fetch);
      assert (ftq_tail == ref_tail);
    end
  end

  // Pointer order
  always @* begin
    if (check) begin
      assert (dut_live <= DEPTH);
      assert (dut_verified_off <= dut_live);
      assert (dut_fetch_off <= dut_live + 1'b1);
      assert (dut_fetch_off <= dut_verified_off + 1'b1);
      assert (dut_prefetch_off >= dut_fetch_off);
      assert (dut_prefetch_off <= dut_live + 1'b1);
    end
  end

  // P1 never writes a live slot
  always @* begin
    if (check && dut.write[0]) begin
      assert (dut_live + wr_count <= DEPTH);
    end
  end

  // A commit record frees exactly the head
  always @* begin
    if (check) begin
      assert (dut.head_next == head + cmt_count);
      assert (dut.updq_push == cmt_valid);
    end
  end

  // Update queue conservation and room
  wire [C:0] updq_after = {1'b0, updq_count} + cmt_count - bpu_upd_take;
  always @* begin
    if (check) begin
      assert (updq_count == ref_updq_count);
      assert (updq_count <= UPDQ_DEPTH);
      assert (updq_after <= UPDQ_DEPTH);
      assert ({1'b0, updq_count} + dut_live <= UPDQ_DEPTH);
      assert (upd_offered == ((updq_count > 1) ? 2'd2 : updq_count[1:0]));
    end
  end

  // Allocation flags follow the rule of the Allocation section
  wire [C+1:0] reserved_pair = {2'b00, updq_count} + live + 2'd2;
  always @* begin
    if (check) begin
      assert (ftq_alloc_ok == (live <= DEPTH - 4 && reserved_pair + 2'd2 <= UPDQ_DEPTH));
      assert (ftq_restart_ok == (live <= DEPTH - 2 && reserved_pair <= UPDQ_DEPTH));
    end
  end

`ifdef AF_FORMAL_RECORDS
  // Follow one update record, picked by its commit number, from the P1
  // write through commit to the update port
  // The solver picks the tag in the first cycle and it holds from then on
  reg [7:0] tag_number_first;
  always @(posedge clk) tag_number_first <= tag_number;
  always @* if (started) assume (tag_number == tag_number_first);

  reg [7:0] commit_number;
  reg [7:0] take_number;

  // Shadow the fields that only P1 writes
  reg [P-1:0] shadow_start_pc[0:DEPTH-1];
  reg [`AF_HIST_W-1:0] shadow_hist[0:DEPTH-1];
  reg [`AF_RAS_CKPT_W-1:0] shadow_ras[0:DEPTH-1];
  wire [X-1:0] wr_slot0 = bpu_ovr_valid ? bpu_ovr_idx[X-1:0] + 1'b1 : ref_tail[X-1:0];
  wire [X-1:0] wr_slot1 = wr_slot0 + 1'b1;
  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (p1_write && wr_slot0 == slot) begin
        shadow_start_pc[slot] <= bpu_wr_start_pc[P-1:0];
        shadow_hist[slot]     <= bpu_wr_hist[`AF_HIST_W-1:0];
        shadow_ras[slot]      <= bpu_wr_ras[`AF_RAS_CKPT_W-1:0];
      end else if (p1_write && bpu_wr_valid[1] && wr_slot1 == slot) begin
        shadow_start_pc[slot] <= bpu_wr_start_pc[2*P-1:P];
        shadow_hist[slot]     <= bpu_wr_hist[2*`AF_HIST_W-1:`AF_HIST_W];
        shadow_ras[slot]      <= bpu_wr_ras[2*`AF_RAS_CKPT_W-1:`AF_RAS_CKPT_W];
      end
    end
  end

  // Capture the expected record when its commit arrives
  wire tag_in0 = cmt_valid[0] && commit_number == tag_number;
  wire tag_in1 = cmt_valid[1] && commit_number + 8'd1 == tag_number;
  wire tag_lane = tag_in1;
  wire [X-1:0] tag_slot = ref_head[X-1:0] + tag_lane;

  wire tag_out0 = bpu_upd_take != 2'd0 && take_number == tag_number;
  wire tag_out1 = bpu_upd_take == 2'd2 && take_number + 8'd1 == tag_number;
  wire [W-1:0] out_rec = tag_out1 ? ftq_upd_rec[2*W-1:W] : ftq_upd_rec[W-1:0];

  reg                      expect_valid;
  reg                      tag_taken;
  reg [P-1:0]              expect_start_pc;
  reg [`AF_HIST_W-1:0]     expect_hist;
  reg [`AF_RAS_CKPT_W-1:0] expect_ras;
  reg                      expect_taken;
  reg [`AF_OFF_W-1:0]      expect_off;
  reg [2:0]                expect_hw_len;
  reg [`AF_KIND_W-1:0]     expect_kind;
  reg [P-1:0]              expect_target;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_number <= 8'd0;
      take_number   <= 8'd0;
      expect_valid  <= 1'b0;
      tag_taken     <= 1'b0;
    end else begin
      commit_number <= commit_number + cmt_count;
      take_number   <= take_number + bpu_upd_take;
      if (tag_in0 || tag_in1) begin
        expect_valid    <= 1'b1;
        expect_start_pc <= shadow_start_pc[tag_slot];
        expect_hist     <= shadow_hist[tag_slot];
        expect_ras      <= shadow_ras[tag_slot];
        expect_taken    <= cmt_taken[tag_lane];
        expect_off      <= cmt_pc_off[tag_lane*`AF_OFF_W+:`AF_OFF_W];
        expect_hw_len   <= cmt_hw_len[tag_lane*3+:3];
        expect_kind     <= cmt_kind[tag_lane*`AF_KIND_W+:`AF_KIND_W];
        expect_target   <= cmt_target[tag_lane*P+:P];
      end
      if (tag_out0 || tag_out1) tag_taken <= 1'b1;
    end
  end

  // The tagged record leaves once, intact and in commit order
  always @* begin
    if (check && (tag_out0 || tag_out1)) begin
      assert (expect_valid);
      assert (!tag_taken);
      assert (out_rec[`AF_UPD_START_PC] == expect_start_pc);
      assert (out_rec[`AF_UPD_HIST] == expect_hist);
      assert (out_rec[`AF_UPD_RAS] == expect_ras);
      assert (out_rec[`AF_UPD_TAKEN] == expect_taken);
      assert (out_rec[`AF_UPD_OFF] == expect_off);
      assert (out_rec[`AF_UPD_HWLEN] == expect_hw_len);
      assert (out_rec[`AF_UPD_KIND] == expect_kind);
      assert (out_rec[`AF_UPD_TARGET] == expect_target);
    end
  end
`endif

endmodule
