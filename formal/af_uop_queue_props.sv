// Micro-op queue formal properties

`include "af_defines.vh"

module af_uop_queue_props #(
    parameter SEQ_W = 10
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 rs_valid,
    input wire                                 rs_internal,
    input wire [            `AF_FTQ_PTR_W-1:0] ftq_tail,
    input wire                                 bpu_ovr_valid,
    input wire [            `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire [                `AF_OFF_W-1:0] bpu_ovr_end_off,
    input wire                                 bpu_ovr_taken,
    input wire                                 dec_uq_valid,
    input wire [            `AF_DEC_LANES-1:0] dec_uq_uop_valid,
    input wire [  `AF_DEC_LANES*`AF_UOP_W-1:0] dec_uq_uop,
    input wire [            `AF_FTQ_PTR_W-1:0] dec_uq_ftq_idx,
    input wire [                 `AF_PC_W-1:0] dec_uq_pc,
    input wire                                 dec_uq_done,
    input wire                                 dec_uq_entry_done,
    input wire [             `AF_IC_WAY_W-1:0] dec_uq_way,
    input wire                                 dec_uq_first,
    input wire [                          1:0] uc_uq_valid,
    input wire [          2*`AF_FTQ_PTR_W-1:0] uc_uq_ftq_idx,
    input wire [               2*`AF_PC_W-1:0] uc_uq_pc,
    input wire [          2*`AF_DEC_LANES-1:0] uc_uq_uop_valid,
    input wire [          2*`AF_DEC_LANES-1:0] uc_uq_uop_ent,
    input wire [2*`AF_DEC_LANES*`AF_UOP_W-1:0] uc_uq_uop,
    input wire [              3*`AF_OFF_W-1:0] ftq_align_end_off,
    input wire [                          2:0] ftq_align_taken,
    input wire [ `AF_GRP_ENTRIES*`AF_PC_W-1:0] ftq_grp_start_pc,
    input wire [ `AF_GRP_ENTRIES*`AF_PC_W-1:0] ftq_grp_target,
    input wire                                 m_uop_ready,
    input wire [                    SEQ_W-1:0] tag_seq
);

  localparam L = `AF_DEC_LANES;
  localparam W = 2 * `AF_DEC_LANES;
  localparam U = `AF_UOP_W;
  localparam I = `AF_FTQ_PTR_W;
  localparam X = `AF_FTQ_IDX_W;
  localparam G = `AF_GRP_ENTRIES;
  localparam P = `AF_PC_W;
  localparam O = `AF_OFF_W;
  localparam DEPTH = `AF_UQ_DEPTH;
  localparam PCOFF_LSB = 102;

  wire           uq_dec_ready;
  wire           uq_dec_take;
  wire           uq_uc_take;
  wire [3*I-1:0] uq_align_idx;
  wire [G*I-1:0] uq_grp_idx;
  wire           uq_bnd_valid;
  wire [  X-1:0] uq_bnd_ftq_idx;
  wire [  L-1:0] m_uop_valid;
  wire [L*U-1:0] m_uop_data;
  wire [L*X-1:0] m_uop_ftq_idx;
  wire [  L-1:0] m_uop_last;
  wire [  L-1:0] m_uop_taken;
  wire [  G-1:0] m_grp_valid;
  wire [G*X-1:0] m_grp_ftq_idx;
  wire [G*P-1:0] m_grp_start_pc;
  wire [G*P-1:0] m_grp_target;

  af_uop_queue #(
      .UOP_CACHE_EN(1)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rs_valid         (rs_valid),
      .rs_internal      (rs_internal),
      .ftq_tail         (ftq_tail),
      .bpu_ovr_valid    (bpu_ovr_valid),
      .bpu_ovr_idx      (bpu_ovr_idx),
      .bpu_ovr_end_off  (bpu_ovr_end_off),
      .bpu_ovr_taken    (bpu_ovr_taken),
      .bpu_ovr_target   ({P{1'b0}}),
      .dec_uq_valid     (dec_uq_valid),
      .uq_dec_ready     (uq_dec_ready),
      .uq_dec_take      (uq_dec_take),
      .dec_uq_uop_valid (dec_uq_uop_valid),
      .dec_uq_uop       (dec_uq_uop),
      .dec_uq_ftq_idx   (dec_uq_ftq_idx),
      .dec_uq_pc        (dec_uq_pc),
      .dec_uq_done      (dec_uq_done),
      .dec_uq_entry_done(dec_uq_entry_done),
      .dec_uq_way       (dec_uq_way),
      .dec_uq_first     (dec_uq_first),
      .uc_uq_valid      (uc_uq_valid),
      .uq_uc_take       (uq_uc_take),
      .uc_uq_ftq_idx    (uc_uq_ftq_idx),
      .uc_uq_pc         (uc_uq_pc),
      .uc_uq_uop_valid  (uc_uq_uop_valid),
      .uc_uq_uop_ent    (uc_uq_uop_ent),
      .uc_uq_uop        (uc_uq_uop),
      .uq_align_idx     (uq_align_idx),
      .ftq_align_end_off(ftq_align_end_off),
      .ftq_align_taken  (ftq_align_taken),
      .uq_grp_idx       (uq_grp_idx),
      .ftq_grp_start_pc (ftq_grp_start_pc),
      .ftq_grp_target   (ftq_grp_target),
      .uq_bnd_valid     (uq_bnd_valid),
      .uq_bnd_ftq_idx   (uq_bnd_ftq_idx),
      .uq_bnd_target    (),
      .m_uop_valid      (m_uop_valid),
      .m_uop_ready      (m_uop_ready),
      .m_uop_data       (m_uop_data),
      .m_uop_ftq_idx    (m_uop_ftq_idx),
      .m_uop_last       (m_uop_last),
      .m_uop_taken      (m_uop_taken),
      .m_grp_valid      (m_grp_valid),
      .m_grp_ftq_idx    (m_grp_ftq_idx),
      .m_grp_start_pc   (m_grp_start_pc),
      .m_grp_target     (m_grp_target)
  );

  // Start in reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  reg reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire check = rst_n && reset_seen;

  // Keep the restart bus idle in reset
  always @* if (!rst_n) assume (!rs_valid);

  // Raise the internal restart only for the queue's own request, and let
  // every request be taken by it or by a port restart
  always @* begin
    if (rs_internal) assume (rs_valid && uq_bnd_valid);
    if (uq_bnd_valid) assume (rs_valid);
  end

  // The FTQ tail after an internal restart is the failing entry
  reg         internal_last;
  reg [X-1:0] internal_idx;
  always @(posedge clk) begin
    internal_last <= rst_n && rs_valid && rs_internal;
    internal_idx  <= uq_bnd_ftq_idx;
  end
  always @* if (internal_last) assume (ftq_tail[X-1:0] == internal_idx);

  // Decode lanes are contiguous from lane 0 and in program order
  integer order_lane;
  always @* begin
    assume ((dec_uq_uop_valid & (dec_uq_uop_valid + 1'b1)) == {L{1'b0}});
    for (order_lane = 1; order_lane < L; order_lane = order_lane + 1) begin
      if (dec_uq_uop_valid[order_lane]) begin
        assume (dec_uq_uop[order_lane*U+PCOFF_LSB+:O] >= dec_uq_uop[(order_lane-1)*U+PCOFF_LSB+:O]);
      end
    end
  end

  // Micro-op cache offers: a pair only with entry 0 and for the next index,
  // lanes contiguous from lane 0, entry 0's lanes first, each entry in
  // program order
  wire [I-1:0] uc_idx0 = uc_uq_ftq_idx[I-1:0];
  wire [I-1:0] uc_idx1 = uc_uq_ftq_idx[2*I-1:I];
  always @* begin
    if (uc_uq_valid[1]) assume (uc_uq_valid[0] && uc_idx1 == uc_idx0 + 1'b1);
    assume ((uc_uq_uop_valid & (uc_uq_uop_valid + 1'b1)) == {W{1'b0}});
    for (order_lane = 0; order_lane < W; order_lane = order_lane + 1) begin
      if (uc_uq_uop_valid[order_lane] && uc_uq_uop_ent[order_lane]) assume (uc_uq_valid[1]);
    end
    for (order_lane = 1; order_lane < W; order_lane = order_lane + 1) begin
      if (uc_uq_uop_valid[order_lane]) begin
        assume (uc_uq_uop_ent[order_lane] || !uc_uq_uop_ent[order_lane-1]);
        if (uc_uq_uop_ent[order_lane] == uc_uq_uop_ent[order_lane-1]) begin
          assume (uc_uq_uop[order_lane*U+PCOFF_LSB+:O] >= uc_uq_uop[(order_lane-1)*U+PCOFF_LSB+:O]);
        end
      end
    end
  end

  // Fetch sends each FTQ entry down one path only, so the two paths never
  // offer one entry. The queue relies on it, because it takes the micro-op
  // cache's lanes whenever that path's entry is the one expected.
  always @* begin
    if (dec_uq_valid && uc_uq_valid[0]) begin
      assume (dec_uq_ftq_idx != uc_idx0);
      if (uc_uq_valid[1]) assume (dec_uq_ftq_idx != uc_idx1);
    end
  end

  // Number the micro-ops that the queue keeps, on whichever path it takes.
  // Only the fields that alignment reads stay free, so the payload below
  // them carries the number.
  wire [W-1:0] keep = dut.keep;
  wire [W-1:0] in_valid = dut.uc_select ? uc_uq_uop_valid[W-1:0] : dut.dec_valid_wide;
  wire [W*U-1:0] in_uop = dut.in_uop;
  wire [W*I-1:0] in_idx = dut.in_idx;
  wire any_write = dut.any_write;
  reg [SEQ_W-1:0] in_seq;
  reg [W*SEQ_W-1:0] lane_seq;
  reg [4:0] keep_count;
  integer lane;
  always @* begin
    keep_count = 5'd0;
    for (lane = 0; lane < W; lane = lane + 1) begin
      lane_seq[lane*SEQ_W+:SEQ_W] = in_seq + keep_count;
      if (in_valid[lane]) begin
        assume (in_uop[lane*U+SEQ_W+:`AF_UOP_LAST-SEQ_W] == {(`AF_UOP_LAST - SEQ_W) {1'b0}});
        assume (in_uop[lane*U+:SEQ_W] == lane_seq[lane*SEQ_W+:SEQ_W]);
        assume (in_uop[lane*U+`AF_UOP_EXCHI] == 1'b0);
      end
      keep_count = keep_count + keep[lane];
    end
  end

  // Count what is delivered. A port restart drops everything queued, the
  // internal restart nothing.
  wire port_restart = rs_valid && !rs_internal;
  wire transfer = check && m_uop_valid[0] && m_uop_ready;
  reg [SEQ_W-1:0] out_seq;
  reg [3:0] out_count;
  reg [SEQ_W-1:0] expect_seq;
  always @* begin
    out_count = 4'd0;
    for (lane = 0; lane < L; lane = lane + 1) begin
      out_count = out_count + m_uop_valid[lane];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_seq  <= {SEQ_W{1'b0}};
      out_seq <= {SEQ_W{1'b0}};
    end else begin
      if (any_write) in_seq <= in_seq + keep_count;
      if (port_restart) begin
        out_seq <= in_seq;
      end else if (transfer) begin
        out_seq <= out_seq + out_count;
      end
    end
  end

  // Every delivered lane is the next micro-op in acceptance order
  always @* begin
    expect_seq = out_seq;
    for (lane = 0; lane < L; lane = lane + 1) begin
      if (transfer && m_uop_valid[lane]) begin
        assert (m_uop_data[lane*U+:SEQ_W] == expect_seq);
        expect_seq = expect_seq + 1'b1;
      end
    end
  end

  // Occupancy and lanes
  always @* begin
    if (check) begin
      assert (dut.count_reg <= DEPTH);
      assert ((m_uop_valid & (m_uop_valid + 1'b1)) == {L{1'b0}});
      assert (!uq_dec_ready || dut.count_reg <= DEPTH - L);
      assert (!dut.ready_wide_reg || dut.count_reg <= DEPTH - W);
      assert (in_seq - out_seq <= DEPTH + L);
    end
  end

  // Follow one tagged micro-op from acceptance to the lanes. The solver
  // picks the tag in the first cycle and it holds from then on.
  reg [SEQ_W-1:0] tag_seq_first;
  always @(posedge clk) tag_seq_first <= tag_seq;
  always @* if (started) assume (tag_seq == tag_seq_first);

  reg tag_in;
  reg tag_out;
  reg [X-1:0] tag_idx;
  reg tag_accept;
  reg [X-1:0] tag_accept_idx;
  reg tag_deliver;
  reg [X-1:0] tag_deliver_idx;
  always @* begin
    tag_accept      = 1'b0;
    tag_accept_idx  = {X{1'b0}};
    tag_deliver     = 1'b0;
    tag_deliver_idx = {X{1'b0}};
    for (lane = 0; lane < W; lane = lane + 1) begin
      if (any_write && keep[lane] && lane_seq[lane*SEQ_W+:SEQ_W] == tag_seq) begin
        tag_accept     = 1'b1;
        tag_accept_idx = in_idx[lane*I+:X];
      end
    end
    for (lane = 0; lane < L; lane = lane + 1) begin
      if (transfer && m_uop_valid[lane] && m_uop_data[lane*U+:SEQ_W] == tag_seq) begin
        tag_deliver     = 1'b1;
        tag_deliver_idx = m_uop_ftq_idx[lane*X+:X];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_in  <= 1'b0;
      tag_out <= 1'b0;
    end else begin
      if (tag_accept) begin
        tag_in  <= 1'b1;
        tag_idx <= tag_accept_idx;
      end
      if (tag_deliver) tag_out <= 1'b1;
      if (port_restart && !tag_deliver) tag_in <= 1'b0;
    end
  end

  // The tag leaves once, after it was accepted, with its own FTQ entry
  always @* begin
    if (tag_deliver) begin
      assert (tag_in);
      assert (!tag_out);
      assert (tag_deliver_idx == tag_idx);
    end
  end

endmodule
