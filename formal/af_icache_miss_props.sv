// Miss unit formal properties

`include "af_defines.vh"

module af_icache_miss_props (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      rs_valid,
    input wire                      rs_flush,
    input wire [   `AF_FLUSH_W-1:0] rs_flush_kind,
    input wire                      mq_req_valid,
    input wire [    `AF_LINE_W-1:0] mq_req_line,
    input wire                      mq_req_prefetch,
    input wire [    `AF_PRIV_W-1:0] mq_req_priv,
    input wire                      mq_fill_ready,
    input wire                      m_axi_arready,
    input wire                      m_axi_rvalid,
    input wire [  `AF_AXI_ID_W-1:0] m_axi_rid,
    input wire [`AF_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [               1:0] m_axi_rresp,
    input wire                      m_axi_rlast
);

  localparam MSHRS = `AF_MSHRS;
  localparam LW = `AF_LINE_W;

  af_icache_miss dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rs_valid       (rs_valid),
      .rs_flush       (rs_flush),
      .rs_flush_kind  (rs_flush_kind),
      .mq_req_valid   (mq_req_valid),
      .mq_req_ready   (),
      .mq_req_line    (mq_req_line),
      .mq_req_prefetch(mq_req_prefetch),
      .mq_req_priv    (mq_req_priv),
      .mq_req_id      (),
      .mq_done_valid  (),
      .mq_done_id     (),
      .mq_done_err    (),
      .mq_fill_valid  (),
      .mq_fill_ready  (mq_fill_ready),
      .mq_fill_id     (),
      .mq_fill_line   (),
      .mq_fill_half   (),
      .mq_fill_data   (),
      .mq_fill_wait4  (),
      .m_axi_arvalid  (),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (),
      .m_axi_araddr   (),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // Start in reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // No two MSHRs that can still fill hold one line. The AXI side and the
  // fill port are left free, so the proof covers any response order.
  wire [MSHRS-1:0] live = dut.busy_reg & ~dut.barred_reg;
  integer a;
  integer b;
  always @* begin
    if (started && rst_n) begin
      for (a = 0; a < MSHRS; a = a + 1) begin
        for (b = a + 1; b < MSHRS; b = b + 1) begin
          if (live[a] && live[b]) assert (dut.line_reg[a*LW+:LW] != dut.line_reg[b*LW+:LW]);
        end
      end
    end
  end

endmodule
