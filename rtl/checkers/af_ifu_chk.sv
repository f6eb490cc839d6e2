// Anoa-IFU port checker

`include "af_defines.vh"

module af_ifu_chk #(
    parameter ITLB_LATENCY = 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        redir_valid,
    input logic [`AF_FTQ_IDX_W-1:0]                    redir_ftq_idx,
    input logic [2:0]                                  redir_hw_len,
    input logic [`AF_KIND_W-1:0]                       redir_kind,
    input logic [1:0]                                  cmt_valid,
    input logic [2*`AF_FTQ_IDX_W-1:0]                  cmt_ftq_idx,
    input logic [1:0]                                  cmt_valid_in,
    input logic                                        flush_valid,
    input logic [`AF_FLUSH_W-1:0]                      flush_kind,
    input logic                                        itlb_req_valid,
    input logic                                        itlb_resp_valid,
    input logic                                        m_axi_arvalid,
    input logic                                        m_axi_arready,
    input logic [`AF_AXI_ID_W-1:0]                     m_axi_arid,
    input logic [`AF_PA_W-1:0]                         m_axi_araddr,
    input logic [7:0]                                  m_axi_arlen,
    input logic [2:0]                                  m_axi_arsize,
    input logic [1:0]                                  m_axi_arburst,
    input logic                                        m_axi_arlock,
    input logic [3:0]                                  m_axi_arcache,
    input logic [2:0]                                  m_axi_arprot,
    input logic                                        m_axi_rvalid,
    input logic                                        m_axi_rready,
    input logic [`AF_AXI_ID_W-1:0]                     m_axi_rid,
    input logic                                        m_axi_rlast,
    input logic [`AF_DEC_LANES-1:0]                    m_uop_valid,
    input logic                                        m_uop_ready,
    input logic [`AF_DEC_LANES*`AF_UOP_W-1:0]          m_uop_data,
    input logic [`AF_DEC_LANES*`AF_FTQ_IDX_W-1:0]      m_uop_ftq_idx,
    input logic [`AF_DEC_LANES-1:0]                    m_uop_last,
    input logic [`AF_DEC_LANES-1:0]                    m_uop_taken,
    input logic [`AF_GRP_ENTRIES-1:0]                  m_grp_valid,
    input logic [`AF_GRP_ENTRIES*`AF_FTQ_IDX_W-1:0]    m_grp_ftq_idx,
    input logic [`AF_GRP_ENTRIES*`AF_PC_W-1:0]         m_grp_start_pc,
    input logic [`AF_GRP_ENTRIES*`AF_PC_W-1:0]         m_grp_target,
    input logic                                        s_reg_valid,
    input logic                                        s_reg_ready,
    input logic                                        s_reg_rvalid,

    // Restart bus and the paths into the queue, inside the top level
    input logic                                        rs_valid,
    input logic                                        rs_flush,
    input logic [`AF_FLUSH_W-1:0]                      rs_flush_kind,
    input logic [`AF_FTQ_IDX_W-1:0]                    rs_ftq_idx,
    input logic [`AF_PC_W-1:0]                         rs_target,
    input logic [`AF_PRIV_W-1:0]                       rs_priv,
    input logic [`AF_PRIV_W-1:0]                       cur_priv,
    input logic                                        uq_bnd_valid,
    input logic                                        bpu_walk,
    input logic                                        boot_rs_valid,
    input logic [`AF_FTQ_IDX_W-1:0]                    uq_bnd_ftq_idx,
    input logic [`AF_PC_W-1:0]                         uq_bnd_target,
    input logic                                        bpu_ovr_valid,
    input logic [1:0]                                  uc_uq_valid,
    input logic                                        uq_uc_take,
    input logic [2*`AF_FTQ_PTR_W-1:0]                  uc_uq_ftq_idx,
    input logic                                        uq_dec_take
);

  // Outstanding AXI bursts by ID
  logic [`AF_MSHRS-1:0] axi_busy;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_busy <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) axi_busy[m_axi_rid] <= 1'b0;
      if (m_axi_arvalid && m_axi_arready) axi_busy[m_axi_arid] <= 1'b1;
    end
  end

  // ITLB request history
  logic [3:0] itlb_req_hist;
  always_ff @(posedge clk) begin
    if (!rst_n) itlb_req_hist <= '0;
    else itlb_req_hist <= {itlb_req_hist[2:0], itlb_req_valid};
  end

  // Register acceptance history
  logic reg_accepted;
  always_ff @(posedge clk) begin
    if (!rst_n) reg_accepted <= 1'b0;
    else reg_accepted <= s_reg_valid && s_reg_ready;
  end

  // Lane to slot position, for the slot order check
  function automatic int slot_of(input logic [`AF_FTQ_IDX_W-1:0] idx);
    slot_of = -1;
    for (int s = `AF_GRP_ENTRIES - 1; s >= 0; s--)
      if (m_grp_valid[s] && m_grp_ftq_idx[s*`AF_FTQ_IDX_W+:`AF_FTQ_IDX_W] == idx) slot_of = s;
  endfunction

  logic lanes_in_slots;
  logic slots_distinct;
  always_comb begin
    lanes_in_slots = 1'b1;
    for (int i = 0; i < `AF_DEC_LANES; i++) begin
      if (m_uop_valid[i]) begin
        if (slot_of(m_uop_ftq_idx[i*`AF_FTQ_IDX_W+:`AF_FTQ_IDX_W]) < 0) lanes_in_slots = 1'b0;
        if (i > 0 && slot_of(m_uop_ftq_idx[i*`AF_FTQ_IDX_W+:`AF_FTQ_IDX_W]) <
                     slot_of(m_uop_ftq_idx[(i-1)*`AF_FTQ_IDX_W+:`AF_FTQ_IDX_W]))
          lanes_in_slots = 1'b0;
      end
    end
    slots_distinct = 1'b1;
    for (int a = 0; a < `AF_GRP_ENTRIES; a++)
      for (int b = a + 1; b < `AF_GRP_ENTRIES; b++)
        if (m_grp_valid[a] && m_grp_valid[b] &&
            m_grp_ftq_idx[a*`AF_FTQ_IDX_W+:`AF_FTQ_IDX_W] == m_grp_ftq_idx[b*`AF_FTQ_IDX_W+:`AF_FTQ_IDX_W])
          slots_distinct = 1'b0;
  end

  // Nothing moves during reset
  a_reset_quiet: assert property (@(posedge clk)
      !rst_n |-> !m_axi_arvalid && m_uop_valid == '0 && !s_reg_ready && !itlb_req_valid);
  // Redirect, flush and commit inputs may toggle in reset, and the block ignores them
  a_reset_no_restart: assert property (@(posedge clk)
      !rst_n |-> !rs_valid && cmt_valid_in == '0);

  // AXI read address channel
  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) && $stable(m_axi_araddr)
                                          && $stable(m_axi_arprot));
  a_ar_shape: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd3 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'd1 && !m_axi_arlock
                        && m_axi_arcache == 4'd2 && m_axi_araddr[5:0] == '0 && m_axi_arprot[2] && !m_axi_arprot[1]);
  a_ar_id_free: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> !axi_busy[m_axi_arid]);
  a_r_ready: assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready);
  a_r_known_id: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> axi_busy[m_axi_rid]);

  // ITLB response timing
  a_itlb_latency: assert property (@(posedge clk) disable iff (!rst_n)
      itlb_resp_valid == itlb_req_hist[ITLB_LATENCY-1]);

  // Micro-op lanes
  a_lanes_contiguous: assert property (@(posedge clk) disable iff (!rst_n)
      (m_uop_valid & (m_uop_valid + 1'b1)) == '0);
  a_slots_contiguous: assert property (@(posedge clk) disable iff (!rst_n)
      (m_grp_valid & (m_grp_valid + 1'b1)) == '0);
  a_slots_with_lanes: assert property (@(posedge clk) disable iff (!rst_n)
      m_uop_valid[0] == m_grp_valid[0]);
  a_lanes_in_slots: assert property (@(posedge clk) disable iff (!rst_n)
      lanes_in_slots && slots_distinct);
  a_taken_with_last: assert property (@(posedge clk) disable iff (!rst_n)
      (m_uop_taken & ~(m_uop_last & m_uop_valid)) == '0);
  a_group_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_uop_valid[0] && !m_uop_ready && !redir_valid && !flush_valid |=>
          $stable(m_uop_valid) && $stable(m_uop_data) && $stable(m_uop_ftq_idx) && $stable(m_uop_last)
          && $stable(m_uop_taken) && $stable(m_grp_valid) && $stable(m_grp_ftq_idx)
          && $stable(m_grp_start_pc) && $stable(m_grp_target));

  // Internal restart: a trap flush of the failing entry at the current
  // privilege level, below the port redirect and flush
  a_bnd_on_bus: assert property (@(posedge clk) disable iff (!rst_n)
      uq_bnd_valid |-> rs_valid);
  a_bnd_below: assert property (@(posedge clk) disable iff (!rst_n)
      uq_bnd_valid && !flush_valid && !redir_valid && !boot_rs_valid |->
          rs_flush && rs_flush_kind == `AF_FLUSH_TRAP && rs_ftq_idx == uq_bnd_ftq_idx &&
          rs_target == uq_bnd_target && rs_priv == cur_priv);
  // The clear walk holds the bus, and its end is a trap flush
  a_port_first: assert property (@(posedge clk) disable iff (!rst_n)
      (flush_valid && !bpu_walk || redir_valid) |-> rs_valid && rs_flush == flush_valid);
  a_walk_held: assert property (@(posedge clk) disable iff (!rst_n)
      bpu_walk |-> !rs_valid);
  a_boot_on_bus: assert property (@(posedge clk) disable iff (!rst_n)
      boot_rs_valid |-> rs_valid && rs_flush);

  // Micro-op cache offers stay until taken, apart from restarts and overrides
  a_uc_offer_held: assert property (@(posedge clk) disable iff (!rst_n)
      uc_uq_valid[0] && !uq_uc_take && !rs_valid && !bpu_ovr_valid |=>
          uc_uq_valid[0] && uc_uq_ftq_idx[`AF_FTQ_PTR_W-1:0] == $past(uc_uq_ftq_idx[`AF_FTQ_PTR_W-1:0]));
  a_one_path_per_cycle: assert property (@(posedge clk) disable iff (!rst_n)
      !(uq_uc_take && uq_dec_take));

  // Register port
  a_reg_response: assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_rvalid == reg_accepted);

  // Back-end inputs
  a_cmt_order: assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid[1] |-> cmt_valid[0] && cmt_ftq_idx[9:5] == cmt_ftq_idx[4:0] + 1'b1);
  a_redir_fields: assert property (@(posedge clk) disable iff (!rst_n)
      redir_valid |-> redir_hw_len >= 3'd1 && redir_hw_len <= 3'd4 && redir_kind <= 3'd5);
  a_flush_kind: assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> flush_kind != 2'd3);

endmodule

bind af_ifu af_ifu_chk #(
    .ITLB_LATENCY(ITLB_LATENCY)
) u_af_ifu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .redir_valid(redir_valid),
    .redir_ftq_idx(redir_ftq_idx),
    .redir_hw_len(redir_hw_len),
    .redir_kind(redir_kind),
    .cmt_valid(cmt_valid),
    .cmt_ftq_idx(cmt_ftq_idx),
    .cmt_valid_in(cmt_valid_in),
    .flush_valid(flush_valid),
    .flush_kind(flush_kind),
    .itlb_req_valid(itlb_req_valid),
    .itlb_resp_valid(itlb_resp_valid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock(m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .m_uop_valid(m_uop_valid),
    .m_uop_ready(m_uop_ready),
    .m_uop_data(m_uop_data),
    .m_uop_ftq_idx(m_uop_ftq_idx),
    .m_uop_last(m_uop_last),
    .m_uop_taken(m_uop_taken),
    .m_grp_valid(m_grp_valid),
    .m_grp_ftq_idx(m_grp_ftq_idx),
    .m_grp_start_pc(m_grp_start_pc),
    .m_grp_target(m_grp_target),
    .s_reg_valid(s_reg_valid),
    .s_reg_ready(s_reg_ready),
    .s_reg_rvalid(s_reg_rvalid),
    .rs_valid(rs_valid),
    .rs_flush(rs_flush),
    .rs_flush_kind(rs_flush_kind),
    .rs_ftq_idx(rs_ftq_idx),
    .rs_target(rs_target),
    .rs_priv(rs_priv),
    .cur_priv(cur_priv),
    .uq_bnd_valid(uq_bnd_valid),
    .bpu_walk(bpu_walk),
    .boot_rs_valid(boot_rs_valid),
    .uq_bnd_ftq_idx(uq_bnd_ftq_idx),
    .uq_bnd_target(uq_bnd_target),
    .bpu_ovr_valid(bpu_ovr_valid),
    .uc_uq_valid(uc_uq_valid),
    .uq_uc_take(uq_uc_take),
    .uc_uq_ftq_idx(uc_uq_ftq_idx),
    .uq_dec_take(uq_dec_take)
);
