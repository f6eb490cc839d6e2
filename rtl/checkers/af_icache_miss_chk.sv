// Instruction cache miss unit checker

`include "af_defines.vh"

module af_icache_miss_chk (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rs_valid,
    input logic                            rs_flush,
    input logic [         `AF_FLUSH_W-1:0] rs_flush_kind,
    input logic                            mq_req_valid,
    input logic                            mq_req_ready,
    input logic [          `AF_LINE_W-1:0] mq_req_line,
    input logic [          `AF_MSHR_W-1:0] mq_req_id,
    input logic                            mq_done_valid,
    input logic [          `AF_MSHR_W-1:0] mq_done_id,
    input logic                            mq_done_err,
    input logic                            mq_fill_valid,
    input logic                            mq_fill_ready,
    input logic [          `AF_MSHR_W-1:0] mq_fill_id,
    input logic [          `AF_LINE_W-1:0] mq_fill_line,
    input logic                            mq_fill_half,
    input logic [      `AF_BLOCK_BITS-1:0] mq_fill_data,
    input logic                            mq_fill_wait4,
    input logic                            m_axi_arvalid,
    input logic                            m_axi_arready,
    input logic [        `AF_AXI_ID_W-1:0] m_axi_arid,
    input logic [            `AF_PA_W-1:0] m_axi_araddr,
    input logic [                     7:0] m_axi_arlen,
    input logic [                     2:0] m_axi_arsize,
    input logic [                     1:0] m_axi_arburst,
    input logic                            m_axi_arlock,
    input logic [                     3:0] m_axi_arcache,
    input logic [                     2:0] m_axi_arprot,
    input logic                            m_axi_rvalid,
    input logic                            m_axi_rready,
    input logic [        `AF_AXI_ID_W-1:0] m_axi_rid,
    input logic                            m_axi_rlast,
    input logic [           `AF_MSHRS-1:0] busy,
    input logic [           `AF_MSHRS-1:0] barred,
    input logic [           `AF_MSHRS-1:0] arrived,
    input logic [           `AF_MSHRS-1:0] err,
    input logic [         2*`AF_MSHRS-1:0] written,
    input logic [`AF_MSHRS*`AF_LINE_W-1:0] line
);

  localparam int MSHRS = `AF_MSHRS;
  localparam int LW = `AF_LINE_W;
  localparam int ID_N = 1 << `AF_AXI_ID_W;

  logic fence;
  assign fence = rs_valid && rs_flush && rs_flush_kind == `AF_FLUSH_FENCEI;

  // Track outstanding bursts and their beats
  logic [ID_N-1:0] outstanding_reg;
  logic [     1:0] beat_reg        [ID_N];
  int              out_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= '0;
      for (int i = 0; i < ID_N; i++) beat_reg[i] <= 2'd0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        beat_reg[m_axi_rid] <= beat_reg[m_axi_rid] + 2'd1;
        if (m_axi_rlast) outstanding_reg[m_axi_rid] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        outstanding_reg[m_axi_arid] <= 1'b1;
        beat_reg[m_axi_arid] <= 2'd0;
      end
    end
  end

  always_comb begin
    out_count = 0;
    for (int i = 0; i < ID_N; i++) out_count += int'(outstanding_reg[i]);
  end

  // Address channel
  a_ar_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arprot
  ));

  a_ar_constants :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd3 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01
      && m_axi_arlock == 1'b0 && m_axi_arcache == 4'b0010);

  a_ar_prot :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arprot[2] && !m_axi_arprot[1]);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[5:0] == 6'd0);

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> !outstanding_reg[m_axi_arid]);

  a_out_limit :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= MSHRS);

  // Read channel
  a_rready :
  assert property (@(posedge clk) rst_n |-> m_axi_rready);

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> outstanding_reg[m_axi_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> m_axi_rlast == (beat_reg[m_axi_rid] == 2'd3));

  // Requests
  a_req_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mq_req_valid && !mq_req_ready |-> &busy);

  a_req_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_req_valid && mq_req_ready |-> !busy[mq_req_id]
      || (!barred[mq_req_id] && line[mq_req_id*LW+:LW] == mq_req_line));

  a_req_no_free_with_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_req_valid && mq_req_ready && !busy[mq_req_id] |->
      !(|(busy & ~barred & match_mask(
      mq_req_line
  ))));

  function automatic logic [MSHRS-1:0] match_mask(input logic [LW-1:0] req_line);
    for (int i = 0; i < MSHRS; i++) match_mask[i] = line[i*LW+:LW] == req_line;
  endfunction

  for (genvar a = 0; a < MSHRS; a++) begin : g_unique
    for (genvar b = a + 1; b < MSHRS; b++) begin : g_pair
      a_one_live_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(busy[a] && busy[b] && !barred[a] && !barred[b] && line[a*LW+:LW] == line[b*LW+:LW]));
    end
  end

  // Fills
  a_fill_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fill_valid |-> busy[mq_fill_id] && !barred[mq_fill_id] && arrived[mq_fill_id]
      && !err[mq_fill_id] && !written[2*mq_fill_id+mq_fill_half]);

  a_fill_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fill_valid |-> mq_fill_line == line[mq_fill_id*LW+:LW]);

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fill_valid && !mq_fill_ready && !fence |=> mq_fill_valid && $stable(
      mq_fill_id
  ) && $stable(
      mq_fill_half
  ) && $stable(
      mq_fill_line
  ) && $stable(
      mq_fill_data
  ));

  a_fill_barred :
  assert property (@(posedge clk) disable iff (!rst_n) fence |=> !mq_fill_valid);

  a_wait4_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mq_fill_valid && !mq_fill_ready && !fence) [* 4] ##1 mq_fill_valid |-> mq_fill_wait4);

  a_wait4_only :
  assert property (@(posedge clk) disable iff (!rst_n) mq_fill_wait4 |-> mq_fill_valid && $past(
      mq_fill_valid && !mq_fill_ready, 1
  ) && $past(
      mq_fill_valid && !mq_fill_ready, 4
  ));

  // Completion
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mq_done_valid |-> busy[mq_done_id]);

  a_done_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_done_valid |-> arrived[mq_done_id] || written[2*mq_done_id+:2] == 2'b11);

  a_done_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_done_valid && mq_done_err |-> err[mq_done_id] && !barred[mq_done_id]);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_done_valid && !barred[mq_done_id] && !err[mq_done_id] |->
      written[2*mq_done_id+:2] == 2'b11);

  logic [`AF_MSHR_W-1:0] done_id_reg;
  always_ff @(posedge clk) done_id_reg <= mq_done_id;

  a_done_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_done_valid && !(mq_req_valid && mq_req_ready && mq_req_id == mq_done_id)
      |=> !busy[done_id_reg]);

  // Count the FENCE.I cases that the bar must handle
  int fence_busy;
  int fence_full;
  int fence_half;

  initial begin
    fence_busy = 0;
    fence_full = 0;
    fence_half = 0;
  end

  always @(posedge clk) begin
    if (rst_n && fence) begin
      logic any_busy;
      logic any_full;
      logic any_half;
      any_busy = 1'b0;
      any_full = 1'b0;
      any_half = 1'b0;
      for (int i = 0; i < MSHRS; i++) begin
        any_busy |= busy[i] && !barred[i];
        any_full |= busy[i] && !barred[i] && arrived[i] && !err[i] && written[2*i+:2] == 2'b00;
        any_half |= busy[i] && !barred[i] && ^written[2*i+:2];
      end
      fence_busy <= fence_busy + int'(any_busy);
      fence_full <= fence_full + int'(any_full);
      fence_half <= fence_half + int'(any_half);
    end
  end

  final
    $display(
        "%m: FENCE.I with MSHRs live %0d, with a full line buffer %0d, with a half written %0d",
        fence_busy,
        fence_full,
        fence_half
    );

  // Cover the busy cases
  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &busy);

  c_join :
  cover property (@(posedge clk) disable iff (!rst_n)
      mq_req_valid && mq_req_ready && busy[mq_req_id]);

  c_wait4 :
  cover property (@(posedge clk) disable iff (!rst_n) mq_fill_wait4 && mq_fill_ready);

endmodule

bind af_icache_miss af_icache_miss_chk u_af_icache_miss_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rs_valid     (rs_valid),
    .rs_flush     (rs_flush),
    .rs_flush_kind(rs_flush_kind),
    .mq_req_valid (mq_req_valid),
    .mq_req_ready (mq_req_ready),
    .mq_req_line  (mq_req_line),
    .mq_req_id    (mq_req_id),
    .mq_done_valid(mq_done_valid),
    .mq_done_id   (mq_done_id),
    .mq_done_err  (mq_done_err),
    .mq_fill_valid(mq_fill_valid),
    .mq_fill_ready(mq_fill_ready),
    .mq_fill_id   (mq_fill_id),
    .mq_fill_line (mq_fill_line),
    .mq_fill_half (mq_fill_half),
    .mq_fill_data (mq_fill_data),
    .mq_fill_wait4(mq_fill_wait4),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .busy         (busy_reg),
    .barred       (barred_reg),
    .arrived      (arrived_reg),
    .err          (err_reg),
    .written      (written_reg),
    .line         (line_reg)
);
