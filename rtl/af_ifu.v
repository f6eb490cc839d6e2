// Anoa-IFU top level

`include "af_defines.vh"

module af_ifu #(
    parameter UOP_CACHE_EN      = 1,
    parameter DUAL_TAKEN_EN     = 1,
    parameter COARSE_REPLACE_EN = 1,
    parameter EPOCH_FILLS       = 256,
    parameter HOLD_EPOCHS       = 8,
    parameter ITLB_LATENCY      = 1
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [`AF_PC_W-1:0]             reset_pc,

    // Mispredict redirect
    input  wire                            redir_valid,
    input  wire [`AF_FTQ_IDX_W-1:0]        redir_ftq_idx,
    input  wire [`AF_OFF_W-1:0]            redir_pc_off,
    input  wire [2:0]                      redir_hw_len,
    input  wire [`AF_KIND_W-1:0]           redir_kind,
    input  wire                            redir_taken,
    input  wire [`AF_PC_W-1:0]             redir_target,

    // Commit records
    input  wire [1:0]                      cmt_valid,
    input  wire [2*`AF_FTQ_IDX_W-1:0]      cmt_ftq_idx,
    input  wire [2*`AF_OFF_W-1:0]          cmt_pc_off,
    input  wire [2*3-1:0]                  cmt_hw_len,
    input  wire [2*`AF_KIND_W-1:0]         cmt_kind,
    input  wire [1:0]                      cmt_taken,
    input  wire [2*`AF_PC_W-1:0]           cmt_target,

    // Commit flush
    input  wire                            flush_valid,
    input  wire [`AF_FLUSH_W-1:0]          flush_kind,
    input  wire [`AF_FTQ_IDX_W-1:0]        flush_ftq_idx,
    input  wire [`AF_PC_W-1:0]             flush_target,
    input  wire [`AF_PRIV_W-1:0]           flush_priv,

    // ITLB
    output wire                            itlb_req_valid,
    output wire [`AF_VPN_W-1:0]            itlb_req_vpn,
    output wire [`AF_PRIV_W-1:0]           itlb_req_priv,
    input  wire                            itlb_resp_valid,
    input  wire [`AF_ITLB_W-1:0]           itlb_resp_status,
    input  wire [`AF_PPN_W-1:0]            itlb_resp_ppn,

    // AXI4 read master
    output wire                            m_axi_arvalid,
    input  wire                            m_axi_arready,
    output wire [`AF_AXI_ID_W-1:0]         m_axi_arid,
    output wire [`AF_PA_W-1:0]             m_axi_araddr,
    output wire [7:0]                      m_axi_arlen,
    output wire [2:0]                      m_axi_arsize,
    output wire [1:0]                      m_axi_arburst,
    output wire                            m_axi_arlock,
    output wire [3:0]                      m_axi_arcache,
    output wire [2:0]                      m_axi_arprot,
    input  wire                            m_axi_rvalid,
    output wire                            m_axi_rready,
    input  wire [`AF_AXI_ID_W-1:0]         m_axi_rid,
    input  wire [`AF_AXI_DATA_W-1:0]       m_axi_rdata,
    input  wire [1:0]                      m_axi_rresp,
    input  wire                            m_axi_rlast,

    // Micro-op lanes
    output wire [`AF_DEC_LANES-1:0]        m_uop_valid,
    input  wire                            m_uop_ready,
    output wire [`AF_DEC_LANES*`AF_UOP_W-1:0] m_uop_data,
    output wire [`AF_DEC_LANES*`AF_FTQ_IDX_W-1:0] m_uop_ftq_idx,
    output wire [`AF_DEC_LANES-1:0]        m_uop_last,
    output wire [`AF_DEC_LANES-1:0]        m_uop_taken,
    output wire [`AF_GRP_ENTRIES-1:0]      m_grp_valid,
    output wire [`AF_GRP_ENTRIES*`AF_FTQ_IDX_W-1:0] m_grp_ftq_idx,
    output wire [`AF_GRP_ENTRIES*`AF_PC_W-1:0] m_grp_start_pc,
    output wire [`AF_GRP_ENTRIES*`AF_PC_W-1:0] m_grp_target,

    // Register port
    input  wire                            s_reg_valid,
    output wire                            s_reg_ready,
    input  wire                            s_reg_write,
    input  wire [`AF_REG_ADDR_W-1:0]       s_reg_addr,
    input  wire [31:0]                     s_reg_wdata,
    output wire                            s_reg_rvalid,
    output wire [31:0]                     s_reg_rdata,
    output wire                            s_reg_err
);

  localparam PC_W = `AF_PC_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam UOP_W = `AF_UOP_W;
  localparam LANES = `AF_DEC_LANES;
  localparam WIDE = 2 * `AF_DEC_LANES;

  // Internal restart from the queue's boundary check
  wire                     uq_bnd_valid;
  wire [`AF_FTQ_IDX_W-1:0] uq_bnd_ftq_idx;
  wire [PC_W-1:0]          uq_bnd_target;
  wire [`AF_PRIV_W-1:0]    cur_priv;

  // Restart bus: a flush wins over a redirect, and both over the internal
  // restarts, which are trap flushes. The bus is held during the clear walk,
  // and the prediction pipeline ends the walk with its own restart.
  wire                    bpu_walk;
  wire                    boot_rs_valid;
  wire [PC_W-1:0]         boot_rs_target;
  wire [`AF_PRIV_W-1:0]   boot_rs_priv;
  wire [`AF_FTQ_PTR_W-1:0] ftq_tail;
  wire                    flush_live = flush_valid && !bpu_walk;
  wire                    boot_restart = boot_rs_valid && !flush_live;
  wire                    bnd_restart = uq_bnd_valid && !flush_live && !redir_valid && !boot_rs_valid;
  wire                    rs_valid = rst_n & (flush_live | redir_valid | uq_bnd_valid | boot_rs_valid);
  wire                    rs_flush = flush_live | bnd_restart | boot_restart;
  wire [`AF_FLUSH_W-1:0]  rs_flush_kind = flush_live ? flush_kind : `AF_FLUSH_TRAP;

  // Select the restart index with a flush select of its own
  // The shared select fans out to every restart field, and the index behind
  // it starts the FTQ's restart room compares, the latest logic after a
  // flush.
  (* dont_touch *) wire flush_live_idx = flush_valid && !bpu_walk;
  wire [`AF_FTQ_IDX_W-1:0] rs_ftq_idx = flush_live_idx ? flush_ftq_idx : redir_valid ? redir_ftq_idx :
                                        boot_rs_valid ? ftq_tail[`AF_FTQ_IDX_W-1:0] : uq_bnd_ftq_idx;

  wire [`AF_OFF_W-1:0]    rs_pc_off = redir_pc_off;
  wire [2:0]              rs_hw_len = redir_hw_len;
  wire [`AF_KIND_W-1:0]   rs_kind = redir_kind;
  wire                    rs_taken = redir_taken;
  wire [PC_W-1:0]         rs_target = flush_live ? flush_target : redir_valid ? redir_target :
                                      boot_rs_valid ? boot_rs_target : uq_bnd_target;
  wire [`AF_PRIV_W-1:0]   rs_priv = flush_live ? flush_priv : boot_restart ? boot_rs_priv : cur_priv;
  wire [1:0]              cmt_valid_in = rst_n ? cmt_valid : 2'b00;

  // Hold every outgoing request low while in reset. The registers behind
  // them clear only at the first edge of reset, so the outputs are gated.
  wire                    ic_itlb_req_valid;
  wire                    ic_axi_arvalid;
  wire [LANES-1:0]        uq_uop_valid;
  wire [`AF_GRP_ENTRIES-1:0] uq_grp_valid;

  assign itlb_req_valid = ic_itlb_req_valid & rst_n;
  assign m_axi_arvalid  = ic_axi_arvalid & rst_n;
  assign m_uop_valid    = uq_uop_valid & {LANES{rst_n}};
  assign m_grp_valid    = uq_grp_valid & {`AF_GRP_ENTRIES{rst_n}};

  // Control register bits
  wire ctrl_uc_dis;
  wire ctrl_dual_dis;
  wire ctrl_coarse_dis;
  wire ctrl_pf_dis;

  // BPU and FTQ
  wire [1:0]              bpu_wr_valid;
  wire [2*PC_W-1:0]          bpu_wr_start_pc;
  wire [2*4-1:0]          bpu_wr_end_off;
  wire [1:0]              bpu_wr_taken;
  wire [2*3-1:0]          bpu_wr_kind;
  wire [2*PC_W-1:0]          bpu_wr_target;
  wire [2*`AF_META_W-1:0] bpu_wr_meta;
  wire [2*`AF_HIST_W-1:0] bpu_wr_hist;
  wire [2*`AF_RAS_CKPT_W-1:0] bpu_wr_ras;
  wire [1:0]              bpu_verify;
  wire [1:0]              bpu_verify_quiet;
  wire [1:0]              ftq_upd_skip;
  wire                    bpu_ovr_valid;
  wire [PTR_W-1:0]            bpu_ovr_idx;
  wire [3:0]              bpu_ovr_end_off;
  wire                    bpu_ovr_taken;
  wire [2:0]              bpu_ovr_kind;
  wire [PC_W-1:0]            bpu_ovr_target;
  wire [`AF_META_W-1:0]   bpu_ovr_meta;
  wire                    ftq_alloc_ok;
  wire                    ftq_restart_ok;
  wire [PC_W-1:0]            ftq_rs_start_pc;
  wire [`AF_HIST_W-1:0]   ftq_rs_hist;
  wire [`AF_RAS_CKPT_W-1:0] ftq_rs_ras;
  wire [1:0]              ftq_upd_valid;
  wire [2*`AF_UPD_W-1:0]  ftq_upd_rec;
  wire [1:0]              bpu_upd_take;

  // FTQ to fetch and prefetch
  wire [1:0]              ftq_fetch_valid;
  wire [PTR_W-1:0]            ftq_fetch_idx;
  wire [2*PC_W-1:0]          ftq_fetch_start_pc;
  wire [2*4-1:0]          ftq_fetch_end_off;
  wire [1:0]              fetch_ftq_take;
  wire                    ftq_pf_valid;
  wire [PTR_W-1:0]            ftq_pf_idx;
  wire [PC_W-1:0]            ftq_pf_pc;
  wire                    ic_pf_take;

  // Fetch to icache
  wire                    fetch_ic_valid;
  wire                    ic_fetch_ready;
  wire [PC_W-1:0]            fetch_ic_pc;
  wire [3:0]              fetch_ic_start_off;
  wire [3:0]              fetch_ic_end_off;
  wire [PTR_W-1:0]            fetch_ic_ftq_idx;
  wire                    fetch_ic_tail;
  wire                    fetch_ic_first;

  // Icache to predecode
  wire                    ic_pd_valid;
  wire                    pd_ic_ready;
  wire [`AF_BLOCK_BITS-1:0] ic_pd_data;
  wire [PC_W-1:0]            ic_pd_pc;
  wire [3:0]              ic_pd_start_off;
  wire [3:0]              ic_pd_end_off;
  wire [PTR_W-1:0]            ic_pd_ftq_idx;
  wire                    ic_pd_tail;
  wire                    ic_pd_first;
  wire [`AF_FAULT_W-1:0]  ic_pd_fault;
  wire [`AF_IC_WAY_W-1:0] ic_pd_way;
  wire                    ic_pd_evicted;
  wire                    ic_uc_inv_valid;
  wire [`AF_IC_SET_W-1:0] ic_uc_inv_set;
  wire [`AF_IC_WAY_W-1:0] ic_uc_inv_way;

  // Predecode to decode
  wire                    pd_dec_valid;
  wire                    dec_pd_ready;
  wire [LANES-1:0]            pd_dec_inst_valid;
  wire [LANES*32-1:0]         pd_dec_inst;
  wire [LANES*4-1:0]          pd_dec_pc_off;
  wire [LANES-1:0]            pd_dec_cross;
  wire [LANES*2-1:0]          pd_dec_fault;
  wire [LANES-1:0]            pd_dec_fault_hi;
  wire [PTR_W-1:0]            pd_dec_ftq_idx;
  wire [PC_W-1:0]            pd_dec_pc;
  wire                    pd_dec_done;
  wire                    pd_dec_entry_done;
  wire [`AF_IC_WAY_W-1:0] pd_dec_way;
  wire                    pd_dec_evicted;
  wire                    pd_dec_first;

  // Decode to queue
  wire                    dec_uq_valid;
  wire                    uq_dec_ready;
  wire [LANES-1:0]            dec_uq_uop_valid;
  wire [LANES*UOP_W-1:0]          dec_uq_uop;
  wire [PTR_W-1:0]            dec_uq_ftq_idx;
  wire [PC_W-1:0]            dec_uq_pc;
  wire                    dec_uq_done;
  wire                    dec_uq_entry_done;
  wire [`AF_IC_WAY_W-1:0] dec_uq_way;
  wire                    dec_uq_first;
  // Read only by the micro-op cache's fill, which a build can leave out
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    dec_uq_evicted;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                    uq_dec_take;

  // Fetch control and the micro-op cache
  wire [1:0]              fetch_uc_valid;
  wire                    uc_fetch_ready;
  wire [2*PC_W-1:0]       fetch_uc_pc;
  wire [2*4-1:0]          fetch_uc_end_off;
  wire [2*PTR_W-1:0]      fetch_uc_ftq_idx;
  wire                    fetch_uc_first;
  wire [1:0]              uc_fetch_hit;
  wire [1:0]              uc_fetch_spill;
  wire                    fetch_ic_kill;
  wire [3:0]              fetch_first_end_off;

  // Micro-op cache and the queue
  wire [1:0]              uc_uq_valid;
  wire                    uq_uc_take;
  wire [2*PTR_W-1:0]      uc_uq_ftq_idx;
  wire [2*PC_W-1:0]       uc_uq_pc;
  wire [WIDE-1:0]         uc_uq_uop_valid;
  wire [WIDE-1:0]         uc_uq_uop_ent;
  wire [WIDE*UOP_W-1:0]   uc_uq_uop;

  // Status
  wire [2:0]              uc_status_escape;
  wire                    uc_status_train;
  wire [7:0]              uc_status_epoch;

  // Queue and FTQ
  wire [3*PTR_W-1:0]      uq_align_idx;
  wire [3*4-1:0]          ftq_align_end_off;
  wire [2:0]              ftq_align_taken;
  wire [`AF_GRP_ENTRIES*PTR_W-1:0] uq_grp_idx;
  wire [`AF_GRP_ENTRIES*PC_W-1:0] ftq_grp_start_pc;
  wire [`AF_GRP_ENTRIES*PC_W-1:0] ftq_grp_target;

  af_regs #(
      .UOP_CACHE_EN     (UOP_CACHE_EN),
      .DUAL_TAKEN_EN    (DUAL_TAKEN_EN),
      .COARSE_REPLACE_EN(COARSE_REPLACE_EN),
      .EPOCH_FILLS      (EPOCH_FILLS),
      .HOLD_EPOCHS      (HOLD_EPOCHS),
      .ITLB_LATENCY     (ITLB_LATENCY)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_reg_valid    (s_reg_valid),
      .s_reg_ready    (s_reg_ready),
      .s_reg_write    (s_reg_write),
      .s_reg_addr     (s_reg_addr),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_rvalid   (s_reg_rvalid),
      .s_reg_rdata    (s_reg_rdata),
      .s_reg_err      (s_reg_err),
      .status_escape  (uc_status_escape),
      .status_train   (uc_status_train),
      .status_epoch   (uc_status_epoch),
      .ctrl_uc_dis    (ctrl_uc_dis),
      .ctrl_dual_dis  (ctrl_dual_dis),
      .ctrl_coarse_dis(ctrl_coarse_dis),
      .ctrl_pf_dis    (ctrl_pf_dis)
  );

  af_bpu #(
      .DUAL_TAKEN_EN(DUAL_TAKEN_EN)
  ) u_bpu (
      .clk            (clk),
      .rst_n          (rst_n),
      .reset_pc       (reset_pc),
      .rs_valid       (rs_valid),
      .rs_flush       (rs_flush),
      .rs_pc_off      (rs_pc_off),
      .rs_hw_len      (rs_hw_len),
      .rs_kind        (rs_kind),
      .rs_taken       (rs_taken),
      .rs_target      (rs_target),
      .ctrl_dual_dis  (ctrl_dual_dis),
      .ftq_tail       (ftq_tail),
      .ftq_alloc_ok   (ftq_alloc_ok),
      .ftq_restart_ok (ftq_restart_ok),
      .ftq_rs_start_pc(ftq_rs_start_pc),
      .ftq_rs_hist    (ftq_rs_hist),
      .ftq_rs_ras     (ftq_rs_ras),
      .bpu_wr_valid   (bpu_wr_valid),
      .bpu_wr_start_pc(bpu_wr_start_pc),
      .bpu_wr_end_off (bpu_wr_end_off),
      .bpu_wr_taken   (bpu_wr_taken),
      .bpu_wr_kind    (bpu_wr_kind),
      .bpu_wr_target  (bpu_wr_target),
      .bpu_wr_meta    (bpu_wr_meta),
      .bpu_wr_hist    (bpu_wr_hist),
      .bpu_wr_ras     (bpu_wr_ras),
      .bpu_verify     (bpu_verify),
      .bpu_verify_quiet(bpu_verify_quiet),
      .bpu_walk       (bpu_walk),
      .flush_valid    (flush_valid),
      .flush_target   (flush_target),
      .flush_priv     (flush_priv),
      .boot_rs_valid  (boot_rs_valid),
      .boot_rs_target (boot_rs_target),
      .boot_rs_priv   (boot_rs_priv),
      .bpu_ovr_valid  (bpu_ovr_valid),
      .bpu_ovr_idx    (bpu_ovr_idx),
      .bpu_ovr_end_off(bpu_ovr_end_off),
      .bpu_ovr_taken  (bpu_ovr_taken),
      .bpu_ovr_kind   (bpu_ovr_kind),
      .bpu_ovr_target (bpu_ovr_target),
      .bpu_ovr_meta   (bpu_ovr_meta),
      .ftq_upd_valid  (ftq_upd_valid),
      .ftq_upd_skip   (ftq_upd_skip),
      .ftq_upd_rec    (ftq_upd_rec),
      .bpu_upd_take   (bpu_upd_take)
  );

  af_ftq u_ftq (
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
      .cmt_valid         (cmt_valid_in),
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
      .bpu_walk          (bpu_walk),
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
      .ftq_upd_skip      (ftq_upd_skip),
      .ftq_upd_rec       (ftq_upd_rec),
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

  af_fetch #(
      .UOP_CACHE_EN(UOP_CACHE_EN)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .rs_valid          (rs_valid),
      .rs_flush          (rs_flush),
      .rs_target         (rs_target),
      .rs_priv           (rs_priv),
      .ctrl_uc_dis       (ctrl_uc_dis),
      .ftq_tail          (ftq_tail),
      .ftq_restart_ok    (ftq_restart_ok),
      .ftq_fetch_valid   (ftq_fetch_valid),
      .ftq_fetch_idx     (ftq_fetch_idx),
      .ftq_fetch_start_pc(ftq_fetch_start_pc),
      .ftq_fetch_end_off (ftq_fetch_end_off),
      .fetch_ftq_take    (fetch_ftq_take),
      .bpu_wr_end_off    (bpu_wr_end_off),
      .bpu_ovr_valid     (bpu_ovr_valid),
      .bpu_ovr_idx       (bpu_ovr_idx),
      .bpu_ovr_end_off   (bpu_ovr_end_off),
      .fetch_uc_valid    (fetch_uc_valid),
      .uc_fetch_ready    (uc_fetch_ready),
      .fetch_uc_pc       (fetch_uc_pc),
      .fetch_uc_end_off  (fetch_uc_end_off),
      .fetch_uc_ftq_idx  (fetch_uc_ftq_idx),
      .fetch_uc_first    (fetch_uc_first),
      .uc_fetch_hit      (uc_fetch_hit),
      .uc_fetch_spill    (uc_fetch_spill),
      .fetch_ic_kill     (fetch_ic_kill),
      .fetch_first_end_off(fetch_first_end_off),
      .fetch_ic_valid    (fetch_ic_valid),
      .ic_fetch_ready    (ic_fetch_ready),
      .fetch_ic_pc       (fetch_ic_pc),
      .fetch_ic_start_off(fetch_ic_start_off),
      .fetch_ic_end_off  (fetch_ic_end_off),
      .fetch_ic_ftq_idx  (fetch_ic_ftq_idx),
      .fetch_ic_tail     (fetch_ic_tail),
      .fetch_ic_first    (fetch_ic_first),
      .cur_priv          (cur_priv)
  );

  af_icache #(
      .ITLB_LATENCY(ITLB_LATENCY)
  ) u_icache (
      .clk               (clk),
      .rst_n             (rst_n),
      .rs_valid          (rs_valid),
      .rs_flush          (rs_flush),
      .rs_flush_kind     (rs_flush_kind),
      .bpu_ovr_valid     (bpu_ovr_valid),
      .bpu_ovr_idx       (bpu_ovr_idx),
      .ctrl_pf_dis       (ctrl_pf_dis),
      .cur_priv          (cur_priv),
      .fetch_ic_valid    (fetch_ic_valid),
      .ic_fetch_ready    (ic_fetch_ready),
      .fetch_ic_pc       (fetch_ic_pc),
      .fetch_ic_start_off(fetch_ic_start_off),
      .fetch_ic_end_off  (fetch_ic_end_off),
      .fetch_ic_ftq_idx  (fetch_ic_ftq_idx),
      .fetch_ic_tail     (fetch_ic_tail),
      .fetch_ic_first    (fetch_ic_first),
      .fetch_ic_kill     (fetch_ic_kill),
      .ftq_pf_valid      (ftq_pf_valid),
      .ftq_pf_idx        (ftq_pf_idx),
      .ftq_pf_pc         (ftq_pf_pc),
      .ic_pf_take        (ic_pf_take),
      .ic_pd_valid       (ic_pd_valid),
      .pd_ic_ready       (pd_ic_ready),
      .ic_pd_data        (ic_pd_data),
      .ic_pd_pc          (ic_pd_pc),
      .ic_pd_start_off   (ic_pd_start_off),
      .ic_pd_end_off     (ic_pd_end_off),
      .ic_pd_ftq_idx     (ic_pd_ftq_idx),
      .ic_pd_tail        (ic_pd_tail),
      .ic_pd_first       (ic_pd_first),
      .ic_pd_fault       (ic_pd_fault),
      .ic_pd_way         (ic_pd_way),
      .ic_pd_evicted     (ic_pd_evicted),
      .ic_uc_inv_valid   (ic_uc_inv_valid),
      .ic_uc_inv_set     (ic_uc_inv_set),
      .ic_uc_inv_way     (ic_uc_inv_way),
      .itlb_req_valid    (ic_itlb_req_valid),
      .itlb_req_vpn      (itlb_req_vpn),
      .itlb_req_priv     (itlb_req_priv),
      .itlb_resp_valid   (itlb_resp_valid),
      .itlb_resp_status  (itlb_resp_status),
      .itlb_resp_ppn     (itlb_resp_ppn),
      .m_axi_arvalid     (ic_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast)
  );

  af_predecode u_predecode (
      .clk              (clk),
      .rst_n            (rst_n),
      .rs_valid         (rs_valid),
      .bpu_ovr_valid    (bpu_ovr_valid),
      .bpu_ovr_idx      (bpu_ovr_idx),
      .bpu_ovr_end_off  (bpu_ovr_end_off),
      .ic_pd_valid      (ic_pd_valid),
      .pd_ic_ready      (pd_ic_ready),
      .ic_pd_data       (ic_pd_data),
      .ic_pd_pc         (ic_pd_pc),
      .ic_pd_start_off  (ic_pd_start_off),
      .ic_pd_end_off    (ic_pd_end_off),
      .ic_pd_ftq_idx    (ic_pd_ftq_idx),
      .ic_pd_tail       (ic_pd_tail),
      .ic_pd_first      (ic_pd_first),
      .ic_pd_fault      (ic_pd_fault),
      .ic_pd_way        (ic_pd_way),
      .ic_pd_evicted    (ic_pd_evicted),
      .fetch_first_end_off(fetch_first_end_off),
      .pd_dec_valid     (pd_dec_valid),
      .dec_pd_ready     (dec_pd_ready),
      .pd_dec_inst_valid(pd_dec_inst_valid),
      .pd_dec_inst      (pd_dec_inst),
      .pd_dec_pc_off    (pd_dec_pc_off),
      .pd_dec_cross     (pd_dec_cross),
      .pd_dec_fault     (pd_dec_fault),
      .pd_dec_fault_hi  (pd_dec_fault_hi),
      .pd_dec_ftq_idx   (pd_dec_ftq_idx),
      .pd_dec_pc        (pd_dec_pc),
      .pd_dec_done      (pd_dec_done),
      .pd_dec_entry_done(pd_dec_entry_done),
      .pd_dec_way       (pd_dec_way),
      .pd_dec_evicted   (pd_dec_evicted),
      .pd_dec_first     (pd_dec_first),
      .ic_inv_valid     (ic_uc_inv_valid),
      .ic_inv_set       (ic_uc_inv_set),
      .ic_inv_way       (ic_uc_inv_way)
  );

  af_decode u_decode (
      .clk              (clk),
      .rst_n            (rst_n),
      .rs_valid         (rs_valid),
      .bpu_ovr_valid    (bpu_ovr_valid),
      .bpu_ovr_idx      (bpu_ovr_idx),
      .pd_dec_valid     (pd_dec_valid),
      .dec_pd_ready     (dec_pd_ready),
      .pd_dec_inst_valid(pd_dec_inst_valid),
      .pd_dec_inst      (pd_dec_inst),
      .pd_dec_pc_off    (pd_dec_pc_off),
      .pd_dec_cross     (pd_dec_cross),
      .pd_dec_fault     (pd_dec_fault),
      .pd_dec_fault_hi  (pd_dec_fault_hi),
      .pd_dec_ftq_idx   (pd_dec_ftq_idx),
      .pd_dec_pc        (pd_dec_pc),
      .pd_dec_done      (pd_dec_done),
      .pd_dec_entry_done(pd_dec_entry_done),
      .pd_dec_way       (pd_dec_way),
      .pd_dec_first     (pd_dec_first),
      .pd_dec_evicted   (pd_dec_evicted),
      .dec_uq_valid     (dec_uq_valid),
      .uq_dec_ready     (uq_dec_ready),
      .dec_uq_uop_valid (dec_uq_uop_valid),
      .dec_uq_uop       (dec_uq_uop),
      .dec_uq_ftq_idx   (dec_uq_ftq_idx),
      .dec_uq_pc        (dec_uq_pc),
      .dec_uq_done      (dec_uq_done),
      .dec_uq_entry_done(dec_uq_entry_done),
      .dec_uq_way       (dec_uq_way),
      .dec_uq_first     (dec_uq_first),
      .dec_uq_evicted   (dec_uq_evicted),
      .ic_inv_valid     (ic_uc_inv_valid),
      .ic_inv_set       (ic_uc_inv_set),
      .ic_inv_way       (ic_uc_inv_way)
  );

  af_uop_queue #(
      .UOP_CACHE_EN(UOP_CACHE_EN)
  ) u_uop_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .rs_valid         (rs_valid),
      .rs_internal      (bnd_restart),
      .ftq_tail         (ftq_tail),
      .bpu_ovr_valid    (bpu_ovr_valid),
      .bpu_ovr_idx      (bpu_ovr_idx),
      .bpu_ovr_end_off  (bpu_ovr_end_off),
      .bpu_ovr_taken    (bpu_ovr_taken),
      .bpu_ovr_target   (bpu_ovr_target),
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
      .uq_bnd_target    (uq_bnd_target),
      .m_uop_valid      (uq_uop_valid),
      .m_uop_ready      (m_uop_ready),
      .m_uop_data       (m_uop_data),
      .m_uop_ftq_idx    (m_uop_ftq_idx),
      .m_uop_last       (m_uop_last),
      .m_uop_taken      (m_uop_taken),
      .m_grp_valid      (uq_grp_valid),
      .m_grp_ftq_idx    (m_grp_ftq_idx),
      .m_grp_start_pc   (m_grp_start_pc),
      .m_grp_target     (m_grp_target)
  );

  // Micro-op cache, or the outputs of one that never hits and never offers
  generate
    if (UOP_CACHE_EN != 0) begin : g_uop_cache
      af_uop_cache #(
          .COARSE_REPLACE_EN(COARSE_REPLACE_EN),
          .EPOCH_FILLS      (EPOCH_FILLS),
          .HOLD_EPOCHS      (HOLD_EPOCHS)
      ) u_uop_cache (
          .clk              (clk),
          .rst_n            (rst_n),
          .rs_valid         (rs_valid),
          .rs_flush         (rs_flush),
          .rs_flush_kind    (rs_flush_kind),
          .bpu_ovr_valid    (bpu_ovr_valid),
          .bpu_ovr_idx      (bpu_ovr_idx),
          .cur_priv         (cur_priv),
          .ctrl_uc_dis      (ctrl_uc_dis),
          .ctrl_coarse_dis  (ctrl_coarse_dis),
          .fetch_uc_valid   (fetch_uc_valid),
          .uc_fetch_ready   (uc_fetch_ready),
          .fetch_uc_pc      (fetch_uc_pc),
          .fetch_uc_end_off (fetch_uc_end_off),
          .fetch_uc_ftq_idx (fetch_uc_ftq_idx),
          .fetch_uc_first   (fetch_uc_first),
          .uc_fetch_hit     (uc_fetch_hit),
          .uc_fetch_spill   (uc_fetch_spill),
          .uc_uq_valid      (uc_uq_valid),
          .uq_uc_take       (uq_uc_take),
          .uc_uq_ftq_idx    (uc_uq_ftq_idx),
          .uc_uq_pc         (uc_uq_pc),
          .uc_uq_uop_valid  (uc_uq_uop_valid),
          .uc_uq_uop_ent    (uc_uq_uop_ent),
          .uc_uq_uop        (uc_uq_uop),
          .dec_uq_valid     (dec_uq_valid),
          .dec_uq_uop_valid (dec_uq_uop_valid),
          .dec_uq_uop       (dec_uq_uop),
          .dec_uq_ftq_idx   (dec_uq_ftq_idx),
          .dec_uq_pc        (dec_uq_pc),
          .dec_uq_done      (dec_uq_done),
          .dec_uq_entry_done(dec_uq_entry_done),
          .dec_uq_way       (dec_uq_way),
          .dec_uq_first     (dec_uq_first),
          .dec_uq_evicted   (dec_uq_evicted),
          .uq_dec_take      (uq_dec_take),
          .ftq_align_end_off(ftq_align_end_off),
          .ic_uc_inv_valid  (ic_uc_inv_valid),
          .ic_uc_inv_set    (ic_uc_inv_set),
          .ic_uc_inv_way    (ic_uc_inv_way),
          .uc_status_escape (uc_status_escape),
          .uc_status_train  (uc_status_train),
          .uc_status_epoch  (uc_status_epoch)
      );
    end else begin : g_no_uop_cache
      assign uc_fetch_ready   = 1'b1;
      assign uc_fetch_hit     = 2'b00;
      assign uc_fetch_spill   = 2'b00;
      assign uc_uq_valid      = 2'b00;
      assign uc_uq_ftq_idx    = {2 * PTR_W{1'b0}};
      assign uc_uq_pc         = {2 * PC_W{1'b0}};
      assign uc_uq_uop_valid  = {WIDE{1'b0}};
      assign uc_uq_uop_ent    = {WIDE{1'b0}};
      assign uc_uq_uop        = {WIDE * UOP_W{1'b0}};
      assign uc_status_escape = 3'd0;
      assign uc_status_train  = 1'b0;
      assign uc_status_epoch  = 8'd0;

      /* verilator lint_off UNUSEDSIGNAL */
      wire uc_unused = ^{fetch_uc_valid, fetch_uc_pc, fetch_uc_end_off, fetch_uc_ftq_idx, fetch_uc_first,
                         uq_uc_take, uq_dec_take};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
