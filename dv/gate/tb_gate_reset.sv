// Gate-level reset from unknown state

`timescale 1ns / 1ps
`include "af_defines.vh"

module tb_gate_reset;

  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Idle inputs
  logic [`AF_PC_W-1:0] reset_pc = `AF_PC_W'h80000000;
  logic redir_valid = 1'b0;
  logic [`AF_FTQ_IDX_W-1:0] redir_ftq_idx = '0;
  logic [`AF_OFF_W-1:0] redir_pc_off = '0;
  logic [2:0] redir_hw_len = '0;
  logic [`AF_KIND_W-1:0] redir_kind = '0;
  logic redir_taken = 1'b0;
  logic [`AF_PC_W-1:0] redir_target = '0;
  logic [1:0] cmt_valid = '0;
  logic [2*`AF_FTQ_IDX_W-1:0] cmt_ftq_idx = '0;
  logic [2*`AF_OFF_W-1:0] cmt_pc_off = '0;
  logic [2*3-1:0] cmt_hw_len = '0;
  logic [2*`AF_KIND_W-1:0] cmt_kind = '0;
  logic [1:0] cmt_taken = '0;
  logic [2*`AF_PC_W-1:0] cmt_target = '0;
  logic flush_valid = 1'b0;
  logic [`AF_FLUSH_W-1:0] flush_kind = '0;
  logic [`AF_FTQ_IDX_W-1:0] flush_ftq_idx = '0;
  logic [`AF_PC_W-1:0] flush_target = '0;
  logic [`AF_PRIV_W-1:0] flush_priv = '0;
  logic itlb_resp_valid = 1'b0;
  logic [`AF_ITLB_W-1:0] itlb_resp_status = `AF_ITLB_HIT;
  logic [`AF_PPN_W-1:0] itlb_resp_ppn = '0;
  logic m_axi_arready = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic [`AF_AXI_ID_W-1:0] m_axi_rid = '0;
  logic [`AF_AXI_DATA_W-1:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_uop_ready = 1'b1;
  logic s_reg_valid = 1'b0;
  logic s_reg_write = 1'b0;
  logic [`AF_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic [31:0] s_reg_wdata = '0;

  // Outputs
  wire itlb_req_valid;
  wire [`AF_VPN_W-1:0] itlb_req_vpn;
  wire [`AF_PRIV_W-1:0] itlb_req_priv;
  wire m_axi_arvalid;
  wire [`AF_AXI_ID_W-1:0] m_axi_arid;
  wire [`AF_PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;
  wire [`AF_DEC_LANES-1:0] m_uop_valid;
  wire [`AF_DEC_LANES*`AF_UOP_W-1:0] m_uop_data;
  wire [`AF_DEC_LANES*`AF_FTQ_IDX_W-1:0] m_uop_ftq_idx;
  wire [`AF_DEC_LANES-1:0] m_uop_last;
  wire [`AF_DEC_LANES-1:0] m_uop_taken;
  wire [`AF_GRP_ENTRIES-1:0] m_grp_valid;
  wire [`AF_GRP_ENTRIES*`AF_FTQ_IDX_W-1:0] m_grp_ftq_idx;
  wire [`AF_GRP_ENTRIES*`AF_PC_W-1:0] m_grp_start_pc;
  wire [`AF_GRP_ENTRIES*`AF_PC_W-1:0] m_grp_target;
  wire s_reg_ready;
  wire s_reg_rvalid;
  wire [31:0] s_reg_rdata;
  wire s_reg_err;

  af_ifu dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reset_pc        (reset_pc),
      .redir_valid     (redir_valid),
      .redir_ftq_idx   (redir_ftq_idx),
      .redir_pc_off    (redir_pc_off),
      .redir_hw_len    (redir_hw_len),
      .redir_kind      (redir_kind),
      .redir_taken     (redir_taken),
      .redir_target    (redir_target),
      .cmt_valid       (cmt_valid),
      .cmt_ftq_idx     (cmt_ftq_idx),
      .cmt_pc_off      (cmt_pc_off),
      .cmt_hw_len      (cmt_hw_len),
      .cmt_kind        (cmt_kind),
      .cmt_taken       (cmt_taken),
      .cmt_target      (cmt_target),
      .flush_valid     (flush_valid),
      .flush_kind      (flush_kind),
      .flush_ftq_idx   (flush_ftq_idx),
      .flush_target    (flush_target),
      .flush_priv      (flush_priv),
      .itlb_req_valid  (itlb_req_valid),
      .itlb_req_vpn    (itlb_req_vpn),
      .itlb_req_priv   (itlb_req_priv),
      .itlb_resp_valid (itlb_resp_valid),
      .itlb_resp_status(itlb_resp_status),
      .itlb_resp_ppn   (itlb_resp_ppn),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_uop_valid     (m_uop_valid),
      .m_uop_ready     (m_uop_ready),
      .m_uop_data      (m_uop_data),
      .m_uop_ftq_idx   (m_uop_ftq_idx),
      .m_uop_last      (m_uop_last),
      .m_uop_taken     (m_uop_taken),
      .m_grp_valid     (m_grp_valid),
      .m_grp_ftq_idx   (m_grp_ftq_idx),
      .m_grp_start_pc  (m_grp_start_pc),
      .m_grp_target    (m_grp_target),
      .s_reg_valid     (s_reg_valid),
      .s_reg_ready     (s_reg_ready),
      .s_reg_write     (s_reg_write),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_rvalid    (s_reg_rvalid),
      .s_reg_rdata     (s_reg_rdata),
      .s_reg_err       (s_reg_err)
  );

  always #1.25 clk = ~clk;

  // Answer every translation one cycle later with a hit
  always @(posedge clk) begin
    itlb_resp_valid <= (itlb_req_valid === 1'b1);
    itlb_resp_ppn   <= {{(`AF_PPN_W - `AF_VPN_W) {1'b0}}, itlb_req_vpn};
  end

  // Check the control outputs in every cycle after the last reset edge
  wire [6+`AF_DEC_LANES+`AF_GRP_ENTRIES-1:0] control = {
    itlb_req_valid, m_axi_arvalid, m_axi_rready, m_uop_valid, m_grp_valid, s_reg_ready, s_reg_rvalid
  };

  int unknown_cycles = 0;
  int checked_cycles = 0;
  int fetch_requests = 0;

  initial begin
    $display("gate reset: %0d reset cycles, then %0d checked cycles", RESET_CYCLES, RUN_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      checked_cycles++;
      if ($isunknown(control)) begin
        if (unknown_cycles < 10) begin
          $display("cycle %0d: unknown control output itlb_req_valid=%b m_axi_arvalid=%b m_axi_rready=%b m_uop_valid=%b m_grp_valid=%b s_reg_ready=%b s_reg_rvalid=%b",
                   cycle, itlb_req_valid, m_axi_arvalid, m_axi_rready, m_uop_valid, m_grp_valid, s_reg_ready,
                   s_reg_rvalid);
        end
        unknown_cycles++;
      end
      if (m_axi_arvalid === 1'b1) begin
        fetch_requests++;
      end
      if (cycle % 500 == 0) begin
        $display("gate reset: cycle %0d, %0d cycles with an unknown control output", cycle, unknown_cycles);
      end
    end
    $display("gate reset: %0d cycles checked, %0d with an unknown control output, %0d with ARVALID asserted",
             checked_cycles, unknown_cycles, fetch_requests);
    if (unknown_cycles != 0) begin
      $error("gate reset: control outputs unknown after reset");
    end else if (fetch_requests == 0) begin
      $error("gate reset: no fetch request after reset, so the check saw an idle design");
    end else begin
      $display("1 passed, 0 failed");
    end
    $finish;
  end

endmodule
