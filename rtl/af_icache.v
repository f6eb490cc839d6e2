// Instruction cache

`include "af_defines.vh"

module af_icache #(
    parameter ITLB_LATENCY = 1
) (
    input wire clk,
    input wire rst_n,

    // Restart bus and override
    input wire                     rs_valid,
    input wire                     rs_flush,
    input wire [  `AF_FLUSH_W-1:0] rs_flush_kind,
    input wire                     bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire                     ctrl_pf_dis,
    input wire [   `AF_PRIV_W-1:0] cur_priv,

    // Demand accesses from fetch control
    input  wire                     fetch_ic_valid,
    output wire                     ic_fetch_ready,
    input  wire [     `AF_PC_W-1:0] fetch_ic_pc,
    input  wire [    `AF_OFF_W-1:0] fetch_ic_start_off,
    input  wire [    `AF_OFF_W-1:0] fetch_ic_end_off,
    input  wire [`AF_FTQ_PTR_W-1:0] fetch_ic_ftq_idx,
    input  wire                     fetch_ic_tail,
    input  wire                     fetch_ic_first,
    input  wire                     fetch_ic_kill,

    // Prefetch entries from the FTQ
    input  wire                     ftq_pf_valid,
    input  wire [`AF_FTQ_PTR_W-1:0] ftq_pf_idx,
    input  wire [     `AF_PC_W-1:0] ftq_pf_pc,
    output wire                     ic_pf_take,

    // Blocks to predecode
    output wire                      ic_pd_valid,
    input  wire                      pd_ic_ready,
    output wire [`AF_BLOCK_BITS-1:0] ic_pd_data,
    output wire [      `AF_PC_W-1:0] ic_pd_pc,
    output wire [     `AF_OFF_W-1:0] ic_pd_start_off,
    output wire [     `AF_OFF_W-1:0] ic_pd_end_off,
    output wire [ `AF_FTQ_PTR_W-1:0] ic_pd_ftq_idx,
    output wire                      ic_pd_tail,
    output wire                      ic_pd_first,
    output wire [   `AF_FAULT_W-1:0] ic_pd_fault,
    output wire [  `AF_IC_WAY_W-1:0] ic_pd_way,
    output wire                      ic_pd_evicted,

    // Line invalidation to the micro-op cache
    output wire                    ic_uc_inv_valid,
    output wire [`AF_IC_SET_W-1:0] ic_uc_inv_set,
    output wire [`AF_IC_WAY_W-1:0] ic_uc_inv_way,

    // ITLB
    output wire                  itlb_req_valid,
    output wire [ `AF_VPN_W-1:0] itlb_req_vpn,
    output wire [`AF_PRIV_W-1:0] itlb_req_priv,
    input  wire                  itlb_resp_valid,
    input  wire [`AF_ITLB_W-1:0] itlb_resp_status,
    input  wire [ `AF_PPN_W-1:0] itlb_resp_ppn,

    // AXI4 read master
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    output wire [  `AF_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `AF_PA_W-1:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arlock,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,
    input  wire [  `AF_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`AF_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast
);

  localparam PC_W = `AF_PC_W;
  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam OFF_W = `AF_OFF_W;
  localparam WAYS = `AF_IC_WAYS;
  localparam WAY_W = `AF_IC_WAY_W;
  localparam SET_W = `AF_IC_SET_W;
  localparam TAG_W = `AF_IC_TAG_W;
  localparam BLK = `AF_BLOCK_BITS;
  localparam LINE_W = `AF_LINE_W;
  localparam ID_W = `AF_MSHR_W;
  localparam PRIV_W = `AF_PRIV_W;
  localparam LAT = ITLB_LATENCY;

  // Address fields of a virtual or physical address
  localparam SET_LO = 6;
  localparam PAR_BIT = 5;
  localparam PAGE_LO = 12;

  // Access queue. It holds every accepted access until its block moves to
  // the output or skid register, so a miss can replay it and everything
  // behind it.
  localparam AQ_PTR_W = (ITLB_LATENCY > 2) ? 3 : 2;
  localparam AQ_DEPTH = 1 << AQ_PTR_W;
  localparam AQ_CNT_W = AQ_PTR_W + 1;
  localparam [AQ_CNT_W-1:0] AQ_FULL = AQ_DEPTH;

  // Stage 3 modes
  localparam S3_W = 2;
  localparam [S3_W-1:0] S3_LOOKUP = 2'd0;
  localparam [S3_W-1:0] S3_REQ = 2'd1;
  localparam [S3_W-1:0] S3_WAIT = 2'd2;
  localparam [S3_W-1:0] S3_ERR = 2'd3;

  integer i;

  // ---------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------

  // Access queue payload
  reg [PC_W-1:0] aq_pc_reg[0:AQ_DEPTH-1];
  reg [OFF_W-1:0] aq_start_reg[0:AQ_DEPTH-1];
  reg [OFF_W-1:0] aq_end_reg[0:AQ_DEPTH-1];
  reg [PTR_W-1:0] aq_ftq_reg[0:AQ_DEPTH-1];
  reg aq_tail_reg[0:AQ_DEPTH-1];
  reg aq_first_reg[0:AQ_DEPTH-1];
  reg [PRIV_W-1:0] aq_priv_reg[0:AQ_DEPTH-1];
  reg [`AF_ITLB_W-1:0] aq_tlb_status_reg[0:AQ_DEPTH-1];
  reg [TAG_W-1:0] aq_tlb_ppn_reg[0:AQ_DEPTH-1];

  // A tail in the page of its entry makes no ITLB lookup. It reads the
  // entry's translation from the slot before it until it passes stage R,
  // which copies the translation into its own slot for any replay.
  reg aq_no_lookup_reg[0:AQ_DEPTH-1];
  reg aq_shared_reg[0:AQ_DEPTH-1];

  // Access queue pointers: head slot, entries, entries already issued
  reg [AQ_PTR_W-1:0] aq_head_reg;
  reg [AQ_PTR_W-1:0] aq_head_next;
  reg [AQ_CNT_W-1:0] aq_count_reg;
  reg [AQ_CNT_W-1:0] aq_count_next;
  reg [AQ_CNT_W-1:0] aq_issued_reg;
  reg [AQ_CNT_W-1:0] aq_issued_next;

  // Demand ITLB requests in flight
  reg [LAT-1:0] tlb_pend_reg;
  reg [LAT-1:0] tlb_pend_next;
  reg [LAT*AQ_PTR_W-1:0] tlb_slot_reg;
  reg [LAT*AQ_PTR_W-1:0] tlb_slot_next;

  // Stage R: RAM outputs and ITLB response
  reg r_valid_reg;
  reg r_valid_next;
  reg [AQ_PTR_W-1:0] r_slot_reg;
  reg [AQ_PTR_W-1:0] r_slot_next;
  reg r_par_reg;
  reg r_par_next;
  reg [WAYS-1:0] r_vsnap_reg;
  reg [WAYS-1:0] r_vsnap_next;

  // The access's own line finished its refill after the valid snapshot. A
  // line of its set that finished in the read cycle is kept by tag until the
  // translation is known.
  reg r_stale_reg;
  reg r_stale_next;
  reg r_seen_reg;
  reg r_seen_next;
  reg [TAG_W-1:0] r_seen_tag_reg;
  reg [TAG_W-1:0] r_seen_tag_next;

  // Stage 3: hit or miss, MSHR wait
  reg s3_valid_reg;
  reg s3_valid_next;
  reg [S3_W-1:0] s3_mode_reg;
  reg [S3_W-1:0] s3_mode_next;
  reg [AQ_PTR_W-1:0] s3_slot_reg;
  reg [AQ_PTR_W-1:0] s3_slot_next;
  reg s3_hit_reg;
  reg s3_hit_next;
  reg [WAY_W-1:0] s3_way_reg;
  reg [WAY_W-1:0] s3_way_next;
  reg [`AF_ITLB_W-1:0] s3_status_reg;
  reg [`AF_ITLB_W-1:0] s3_status_next;
  reg [TAG_W-1:0] s3_ppn_reg;
  reg [TAG_W-1:0] s3_ppn_next;
  reg [ID_W-1:0] s3_id_reg;
  reg [ID_W-1:0] s3_id_next;
  reg [BLK-1:0] s3_data_reg;
  reg [BLK-1:0] s3_data_next;
  reg s3_stale_reg;
  reg s3_stale_next;

  // A block read from a line before its eviction notice is marked, so that
  // the micro-op cache does not fill from it. Stage R checks the set alone,
  // because its way is found in the same cycle.
  reg r_evicted_reg;
  reg r_evicted_next;
  reg s3_evicted_reg;
  reg s3_evicted_next;

  // Block held in the skid register
  wire skid_valid;

  // Refill priority is withheld until the first entry after a restart is read
  reg first_window_reg;
  reg first_window_next;

  // ---------------------------------------------------------------------
  // Miss unit
  // ---------------------------------------------------------------------

  wire mq_req_valid;
  wire mq_req_ready;
  wire [LINE_W-1:0] mq_req_line;
  wire mq_req_prefetch;
  wire [PRIV_W-1:0] mq_req_priv;
  wire [ID_W-1:0] mq_req_id;
  wire mq_done_valid;
  wire [ID_W-1:0] mq_done_id;
  wire mq_done_err;
  wire mq_fill_valid;
  wire mq_fill_ready;
  wire [ID_W-1:0] mq_fill_id;
  wire [LINE_W-1:0] mq_fill_line;
  wire mq_fill_half;
  wire [BLK-1:0] mq_fill_data;
  wire mq_fill_wait4;

  af_icache_miss u_miss (
      .clk            (clk),
      .rst_n          (rst_n),
      .rs_valid       (rs_valid),
      .rs_flush       (rs_flush),
      .rs_flush_kind  (rs_flush_kind),
      .mq_req_valid   (mq_req_valid),
      .mq_req_ready   (mq_req_ready),
      .mq_req_line    (mq_req_line),
      .mq_req_prefetch(mq_req_prefetch),
      .mq_req_priv    (mq_req_priv),
      .mq_req_id      (mq_req_id),
      .mq_done_valid  (mq_done_valid),
      .mq_done_id     (mq_done_id),
      .mq_done_err    (mq_done_err),
      .mq_fill_valid  (mq_fill_valid),
      .mq_fill_ready  (mq_fill_ready),
      .mq_fill_id     (mq_fill_id),
      .mq_fill_line   (mq_fill_line),
      .mq_fill_half   (mq_fill_half),
      .mq_fill_data   (mq_fill_data),
      .mq_fill_wait4  (mq_fill_wait4),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // ---------------------------------------------------------------------
  // Access queue
  // ---------------------------------------------------------------------

  // Demand accesses ignore overrides. Fetch control reads only entries that
  // P2 has passed, and the first entry after a restart, which is the oldest
  // entry an override can name. No access here is younger than an override,
  // and an FTQ index compare would alias on a stale tail access.

  // A kill drops the first entry's accesses, which lead the queue after the
  // restart. Count the leading run of them and mark their slots.
  reg [AQ_DEPTH-1:0] first_kill;
  reg [AQ_CNT_W-1:0] first_run;
  reg first_lead;
  reg [AQ_PTR_W-1:0] run_slot;
  always @* begin
    first_kill = {AQ_DEPTH{1'b0}};
    first_run  = {AQ_CNT_W{1'b0}};
    first_lead = fetch_ic_kill;
    for (i = 0; i < AQ_DEPTH; i = i + 1) begin
      run_slot   = aq_head_reg + i[AQ_PTR_W-1:0];
      first_lead = first_lead & (i < aq_count_reg) & aq_first_reg[run_slot];
      if (first_lead) begin
        first_kill[run_slot] = 1'b1;
        first_run = first_run + 1'b1;
      end
    end
  end

  wire [AQ_DEPTH-1:0] aq_kill = first_kill;

  // Accept an access into the queue
  assign ic_fetch_ready = rst_n & (aq_count_reg != AQ_FULL);

  wire acc_fire = fetch_ic_valid & ic_fetch_ready;

  // Share the translation of the entry's own access, the last one queued
  wire [AQ_PTR_W-1:0] aq_last_slot = aq_head_reg + aq_count_reg[AQ_PTR_W-1:0] - 1'b1;
  wire acc_share = fetch_ic_tail & (aq_count_reg != {AQ_CNT_W{1'b0}}) &
                   ~aq_tail_reg[aq_last_slot] & (aq_ftq_reg[aq_last_slot] == fetch_ic_ftq_idx) &
                   (aq_pc_reg[aq_last_slot][PAGE_LO+:`AF_VPN_W] ==
                    fetch_ic_pc[PAGE_LO+:`AF_VPN_W]);
  wire acc_kill = fetch_ic_kill & fetch_ic_first;
  wire acc_keep = acc_fire & ~rs_valid & ~acc_kill;
  wire [AQ_PTR_W-1:0] acc_slot = aq_head_reg + aq_count_reg[AQ_PTR_W-1:0];

  // Pick the next access to issue: the oldest unissued queue entry, else
  // the access accepted this cycle
  wire aq_unissued = aq_issued_reg != aq_count_reg;
  wire [AQ_PTR_W-1:0] iss_slot_q = aq_head_reg + aq_issued_reg[AQ_PTR_W-1:0];

  // The restart stays off the issue and the ITLB request, because it arrives
  // late and the request port has little time left. A lookup issued in
  // cycle 0 is dropped with its access, and its response is never used.
  wire cand_valid = aq_unissued ? ~aq_kill[iss_slot_q] : acc_fire & ~acc_kill;
  wire [AQ_PTR_W-1:0] cand_slot = aq_unissued ? iss_slot_q : acc_slot;
  wire [`AF_VPN_W-1:0] cand_vpn = aq_unissued ? aq_pc_reg[iss_slot_q][PAGE_LO+:`AF_VPN_W] :
                                   fetch_ic_pc[PAGE_LO+:`AF_VPN_W];
  wire [PRIV_W-1:0] cand_priv = aq_unissued ? aq_priv_reg[iss_slot_q] : cur_priv;
  wire cand_no_lookup = aq_unissued ? aq_no_lookup_reg[iss_slot_q] : acc_share;

  // ---------------------------------------------------------------------
  // Stage 3 decisions (registered state only)
  // ---------------------------------------------------------------------

  wire [SET_W-1:0] s3_set = aq_pc_reg[s3_slot_reg][SET_LO+:SET_W];
  wire s3_kill = s3_valid_reg & aq_kill[s3_slot_reg];

  wire s3_lookup = s3_valid_reg & (s3_mode_reg == S3_LOOKUP);
  wire s3_tlb_miss = s3_lookup & (s3_status_reg == `AF_ITLB_MISS);
  wire s3_tlb_hit = s3_lookup & (s3_status_reg == `AF_ITLB_HIT);
  wire s3_tlb_flt  = s3_lookup & ((s3_status_reg == `AF_ITLB_PAGE) |
                                  (s3_status_reg == `AF_ITLB_ACCESS));
  wire s3_hit = s3_tlb_hit & s3_hit_reg;
  wire s3_miss = s3_tlb_hit & ~s3_hit_reg;
  wire s3_err = s3_valid_reg & (s3_mode_reg == S3_ERR);

  // A miss whose own line finished a refill after its snapshot reads again
  // rather than ask for an MSHR, because that MSHR may be gone. This keeps a
  // line out of a second way. A request already waiting is never affected,
  // because it would have joined that MSHR.
  wire s3_asking = s3_miss | (s3_valid_reg & (s3_mode_reg == S3_REQ));
  wire s3_stale_miss = s3_asking & s3_stale_reg;

  // A stuck access blocks issue and squashes every younger one in flight
  wire s3_deliver = s3_hit | s3_tlb_flt | s3_err;
  wire s3_stuck = s3_valid_reg & ~s3_deliver;

  // Request an MSHR for a demand miss
  wire s3_want = s3_asking & ~s3_stale_reg & ~s3_kill;
  wire s3_req = s3_want & ~rs_valid;
  wire s3_req_fire = s3_req & mq_req_ready;

  wire s3_done_wait = s3_valid_reg & (s3_mode_reg == S3_WAIT) & mq_done_valid &
                      (mq_done_id == s3_id_reg);
  wire s3_done_now = s3_want & mq_req_ready & mq_done_valid & (mq_done_id == mq_req_id);
  wire s3_done = s3_done_wait | s3_done_now;
  wire s3_replay = s3_tlb_miss | (s3_done & ~mq_done_err) | s3_stale_miss;

  // Hand the block on while the skid register is empty. Stage 3 never looks
  // at pd_ic_ready, so the restart and predecode stay off the RAM read, the
  // refill choice and the line state.
  wire s3_out_go = s3_deliver & ~skid_valid & ~s3_kill;
  wire s3_deq = s3_out_go & ~rs_valid;

  // Stage 3 frees without the restart term, which only the registers see.
  // This keeps rs_valid off the RAM read and the refill choice.
  wire s3_pass = ~s3_valid_reg | s3_out_go | s3_replay | s3_kill;
  wire s3_free = s3_pass | rs_valid;

  // ---------------------------------------------------------------------
  // Issue, delay stages and RAM read stage A
  // ---------------------------------------------------------------------

  wire issue_block = ~rst_n | s3_stuck;

  // A refill half that has waited four cycles takes its parity from demand
  wire fill_prio = mq_fill_valid & mq_fill_wait4 & ~first_window_reg;

  // Stage R holds its RAM ports while stage 3 is busy
  wire r_hold = r_valid_reg & ~s3_pass;

  // A half with priority also takes the parity of a held access. That access
  // is dropped and issued again from the queue, so it reads tags, valid bits
  // and data after the write, which may have evicted its line.
  wire r_steal = fill_prio & r_hold & (r_par_reg == mq_fill_half);

  // A restart does not stop the RAM read of its cycle 0. Stage R drops the
  // result, so the restart stays off the RAM address and the refill choice.
  wire r_free = ~r_valid_reg | s3_pass;
  wire a_valid;
  wire [AQ_PTR_W-1:0] a_slot;
  wire [PC_W-1:0] a_pc;
  wire a_grant = ~(fill_prio & (a_pc[PAR_BIT] == mq_fill_half));
  wire front_adv = r_free & (~a_valid | a_grant);
  wire issue = cand_valid & ~issue_block & front_adv;
  wire a_read = a_valid & front_adv;

  // Demand wants its parity this cycle, before backpressure from stage R
  wire a_want = a_valid & a_grant;

  generate
    if (LAT == 1) begin : g_direct
      // Read the RAMs in the issue cycle
      assign a_valid = (aq_unissued ? ~aq_kill[iss_slot_q] : acc_fire & ~acc_kill) &
                       rst_n & ~s3_stuck;
      assign a_slot = cand_slot;
      assign a_pc = aq_unissued ? aq_pc_reg[iss_slot_q] : fetch_ic_pc;
    end else begin : g_delay
      // Delay the RAM read until the cycle before the ITLB response
      localparam DELAY_STAGES = LAT - 1;

      reg     [         DELAY_STAGES-1:0] d_valid_reg;
      reg     [         DELAY_STAGES-1:0] d_valid_next;
      reg     [DELAY_STAGES*AQ_PTR_W-1:0] d_slot_reg;
      reg     [DELAY_STAGES*AQ_PTR_W-1:0] d_slot_next;

      integer                             j;

      always @* begin
        d_valid_next = d_valid_reg;
        d_slot_next  = d_slot_reg;
        for (j = 0; j < DELAY_STAGES; j = j + 1) begin
          if (aq_kill[d_slot_reg[j*AQ_PTR_W+:AQ_PTR_W]]) begin
            d_valid_next[j] = 1'b0;
          end
        end
        if (front_adv) begin
          d_valid_next[0]          = issue;
          d_slot_next[0+:AQ_PTR_W] = cand_slot;
          for (j = 1; j < DELAY_STAGES; j = j + 1) begin
            d_valid_next[j] = d_valid_reg[j-1] & ~aq_kill[d_slot_reg[(j-1)*AQ_PTR_W+:AQ_PTR_W]];
            d_slot_next[j*AQ_PTR_W+:AQ_PTR_W] = d_slot_reg[(j-1)*AQ_PTR_W+:AQ_PTR_W];
          end
        end
        if (rs_valid || s3_stuck || r_steal) begin
          d_valid_next = {DELAY_STAGES{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          d_valid_reg <= {DELAY_STAGES{1'b0}};
          d_slot_reg  <= {DELAY_STAGES * AQ_PTR_W{1'b0}};
        end else begin
          d_valid_reg <= d_valid_next;
          d_slot_reg  <= d_slot_next;
        end
      end

      assign a_slot  = d_slot_reg[(DELAY_STAGES-1)*AQ_PTR_W+:AQ_PTR_W];
      assign a_valid = d_valid_reg[DELAY_STAGES-1] & ~aq_kill[a_slot] & ~s3_stuck;
      assign a_pc    = aq_pc_reg[a_slot];
    end
  endgenerate

  wire [SET_W-1:0] a_set = a_pc[SET_LO+:SET_W];
  wire a_par = a_pc[PAR_BIT];

  // ---------------------------------------------------------------------
  // Prefetcher
  // ---------------------------------------------------------------------

  wire pf_tlb_valid;
  wire [`AF_VPN_W-1:0] pf_tlb_vpn;
  wire [PRIV_W-1:0] pf_tlb_priv;
  wire pf_probe_valid;
  wire [SET_W-1:0] pf_probe_set;
  wire [WAYS-1:0] pf_probe_vsnap;
  wire [WAYS*TAG_W-1:0] tag_out;
  wire pf_req_valid;
  wire [LINE_W-1:0] pf_req_line;
  wire [PRIV_W-1:0] pf_req_priv;
  wire fill_line_done;

  // The tag read port is free when demand neither reads nor holds it
  wire tag_free = ~a_want & ~r_hold;

  af_icache_pf #(
      .ITLB_LATENCY(ITLB_LATENCY)
  ) u_pf (
      .clk             (clk),
      .rst_n           (rst_n),
      .rs_valid        (rs_valid),
      .bpu_ovr_valid   (bpu_ovr_valid),
      .bpu_ovr_idx     (bpu_ovr_idx),
      .ctrl_pf_dis     (ctrl_pf_dis),
      .cur_priv        (cur_priv),
      .ftq_pf_valid    (ftq_pf_valid),
      .ftq_pf_idx      (ftq_pf_idx),
      .ftq_pf_pc       (ftq_pf_pc),
      .ic_pf_take      (ic_pf_take),
      .tlb_busy        (issue),
      .pf_tlb_valid    (pf_tlb_valid),
      .pf_tlb_vpn      (pf_tlb_vpn),
      .pf_tlb_priv     (pf_tlb_priv),
      .itlb_resp_valid (itlb_resp_valid),
      .itlb_resp_status(itlb_resp_status),
      .itlb_resp_ppn   (itlb_resp_ppn),
      .tag_free        (tag_free),
      .pf_probe_valid  (pf_probe_valid),
      .pf_probe_set    (pf_probe_set),
      .pf_probe_vsnap  (pf_probe_vsnap),
      .tag_out         (tag_out),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (mq_req_ready & ~s3_req),
      .pf_req_line     (pf_req_line),
      .pf_req_priv     (pf_req_priv),
      .fill_line_done  (fill_line_done),
      .mq_fill_line    (mq_fill_line)
  );

  // ---------------------------------------------------------------------
  // Line state and refill control
  // ---------------------------------------------------------------------

  wire [SET_W-1:0] fill_set = mq_fill_line[0+:SET_W];
  wire [TAG_W-1:0] fill_tag = mq_fill_line[SET_W+:TAG_W];
  wire hit_touch = s3_deq & s3_hit;
  wire [SET_W-1:0] hit_set = s3_set;
  wire [WAYS-1:0] a_vsnap;
  wire fill_write;
  wire fill_first_write;
  wire [WAY_W-1:0] fill_way;
  wire [WAY_W-1:0] victim_way;

  af_icache_fill u_fill (
      .clk             (clk),
      .rst_n           (rst_n),
      .rs_valid        (rs_valid),
      .rs_flush        (rs_flush),
      .rs_flush_kind   (rs_flush_kind),
      .mq_fill_valid   (mq_fill_valid),
      .mq_fill_ready   (mq_fill_ready),
      .mq_fill_id      (mq_fill_id),
      .fill_set        (fill_set),
      .mq_fill_half    (mq_fill_half),
      .a_want          (a_want),
      .a_par           (a_par),
      .a_set           (a_set),
      .a_vsnap         (a_vsnap),
      .r_hold          (r_hold),
      .r_par           (r_par_reg),
      .fill_prio       (fill_prio),
      .hit_touch       (hit_touch),
      .hit_set         (hit_set),
      .hit_way         (s3_way_reg),
      .pf_probe_set    (pf_probe_set),
      .pf_probe_vsnap  (pf_probe_vsnap),
      .fill_write      (fill_write),
      .fill_first_write(fill_first_write),
      .fill_line_done  (fill_line_done),
      .fill_way        (fill_way),
      .victim_way      (victim_way),
      .ic_uc_inv_valid (ic_uc_inv_valid),
      .ic_uc_inv_set   (ic_uc_inv_set),
      .ic_uc_inv_way   (ic_uc_inv_way)
  );

  // ---------------------------------------------------------------------
  // ITLB port and MSHR requests
  // ---------------------------------------------------------------------

  wire issue_lookup = issue & ~cand_no_lookup;

  assign itlb_req_valid  = issue_lookup | pf_tlb_valid;
  assign itlb_req_vpn    = issue ? cand_vpn : pf_tlb_vpn;
  assign itlb_req_priv   = issue ? cand_priv : pf_tlb_priv;

  // A prefetch request may be withdrawn when a demand miss takes the port
  assign mq_req_valid    = s3_req | (pf_req_valid & ~rs_valid);
  // Choose the line without the restart term, which only gates the valid, to
  // keep rs_valid off the MSHR match
  assign mq_req_line     = s3_want ? {s3_ppn_reg, s3_set} : pf_req_line;
  assign mq_req_prefetch = ~s3_want;
  assign mq_req_priv     = s3_want ? aq_priv_reg[s3_slot_reg] : pf_req_priv;

  // Match ITLB responses to the access that asked
  wire [AQ_PTR_W-1:0] tlb_resp_slot = tlb_slot_reg[(LAT-1)*AQ_PTR_W+:AQ_PTR_W];
  wire tlb_resp_demand = tlb_pend_reg[LAT-1] & itlb_resp_valid & ~aq_kill[tlb_resp_slot];

  always @* begin
    tlb_pend_next              = {LAT{1'b0}};
    tlb_slot_next              = tlb_slot_reg;
    tlb_pend_next[0]           = issue_lookup;
    tlb_slot_next[0+:AQ_PTR_W] = cand_slot;
    for (i = 1; i < LAT; i = i + 1) begin
      tlb_pend_next[i] = tlb_pend_reg[i-1] & ~aq_kill[tlb_slot_reg[(i-1)*AQ_PTR_W+:AQ_PTR_W]];
      tlb_slot_next[i*AQ_PTR_W+:AQ_PTR_W] = tlb_slot_reg[(i-1)*AQ_PTR_W+:AQ_PTR_W];
    end
    if (rs_valid || s3_stuck || r_steal) begin
      tlb_pend_next = {LAT{1'b0}};
    end
  end

  // ---------------------------------------------------------------------
  // Tag and data RAMs
  // ---------------------------------------------------------------------

  wire [2*WAYS*BLK-1:0] data_out;

  af_icache_array u_array (
      .clk             (clk),
      .a_read          (a_read),
      .a_want          (a_want),
      .a_par           (a_par),
      .a_set           (a_set),
      .pf_probe_valid  (pf_probe_valid),
      .pf_probe_set    (pf_probe_set),
      .fill_write      (fill_write),
      .fill_first_write(fill_first_write),
      .fill_way        (fill_way),
      .victim_way      (victim_way),
      .mq_fill_line    (mq_fill_line),
      .mq_fill_half    (mq_fill_half),
      .mq_fill_data    (mq_fill_data),
      .tag_out         (tag_out),
      .data_out        (data_out)
  );

  // ---------------------------------------------------------------------
  // Stage R: tag compare and way select
  // ---------------------------------------------------------------------

  wire                  r_shared = aq_shared_reg[r_slot_reg];
  wire [  AQ_PTR_W-1:0] r_xlat_slot = r_shared ? r_slot_reg - 1'b1 : r_slot_reg;
  wire                  r_tlb_live = tlb_resp_demand & (tlb_resp_slot == r_slot_reg);
  wire [`AF_ITLB_W-1:0] r_status = r_tlb_live ? itlb_resp_status : aq_tlb_status_reg[r_xlat_slot];
  wire [     SET_W-1:0] r_set = aq_pc_reg[r_slot_reg][SET_LO+:SET_W];
  wire                  r_kill = aq_kill[r_slot_reg];

  // Compare the tags with the ITLB response and with the stored translation
  // at once, so the late response selects only the hit vector. A line sits
  // in one way at most (asserted), so the block is an AND-OR of the ways.
  reg  [      WAYS-1:0] r_hit_live;
  reg  [      WAYS-1:0] r_hit_kept;
  reg  [      WAYS-1:0] r_hit_vec;
  reg  [       BLK-1:0] r_data;
  reg  [     WAY_W-1:0] r_way;
  wire [     TAG_W-1:0] r_kept_ppn = aq_tlb_ppn_reg[r_xlat_slot];
  wire [     TAG_W-1:0] r_ppn = r_tlb_live ? itlb_resp_ppn : r_kept_ppn;
  always @* begin
    r_data = {BLK{1'b0}};
    r_way  = {WAY_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      r_hit_live[i] = r_vsnap_reg[i] & (tag_out[i*TAG_W+:TAG_W] == itlb_resp_ppn);
      r_hit_kept[i] = r_vsnap_reg[i] & (tag_out[i*TAG_W+:TAG_W] == r_kept_ppn);
    end
    r_hit_vec = r_tlb_live ? r_hit_live : r_hit_kept;
    for (i = 0; i < WAYS; i = i + 1) begin
      if (r_hit_vec[i]) begin
        r_data = r_data | (r_par_reg ? data_out[(2*i+1)*BLK+:BLK] : data_out[(2*i)*BLK+:BLK]);
        r_way  = r_way | i[WAY_W-1:0];
      end
    end
  end

  wire r_go = r_valid_reg & ~r_kill & s3_pass & ~s3_stuck & ~rs_valid;

  // Note a finish of the access's own line up to this cycle
  wire r_stale = r_stale_reg | (r_seen_reg & (r_seen_tag_reg == r_ppn)) |
                 (fill_line_done & (mq_fill_line == {r_ppn, r_set}));

  wire r_evicted = r_evicted_reg | (ic_uc_inv_valid & (r_set == ic_uc_inv_set));
  wire s3_evicted = s3_evicted_reg |
      (ic_uc_inv_valid & (s3_set == ic_uc_inv_set) & (s3_way_reg == ic_uc_inv_way));

  always @* begin
    r_valid_next = r_valid_reg & ~r_kill;
    r_evicted_next = r_evicted;
    r_slot_next = r_slot_reg;
    r_par_next = r_par_reg;
    r_vsnap_next = r_vsnap_reg;
    r_stale_next = r_stale;
    r_seen_next = r_seen_reg;
    r_seen_tag_next = r_seen_tag_reg;
    if (r_free) begin
      r_valid_next    = a_read;
      r_slot_next     = a_slot;
      r_par_next      = a_par;
      r_vsnap_next    = a_vsnap;
      r_stale_next    = 1'b0;
      r_evicted_next  = 1'b0;
      r_seen_next     = fill_line_done & (fill_set == a_set);
      r_seen_tag_next = fill_tag;
    end
    if (rs_valid || s3_stuck || r_steal) begin
      r_valid_next = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 3 and output register
  // ---------------------------------------------------------------------

  always @* begin
    s3_valid_next   = s3_valid_reg;
    s3_mode_next    = s3_mode_reg;
    s3_slot_next    = s3_slot_reg;
    s3_hit_next     = s3_hit_reg;
    s3_way_next     = s3_way_reg;
    s3_status_next  = s3_status_reg;
    s3_ppn_next     = s3_ppn_reg;
    s3_id_next      = s3_id_reg;
    s3_data_next    = s3_data_reg;
    s3_stale_next   = s3_stale_reg | (fill_line_done & (mq_fill_line == {s3_ppn_reg, s3_set}));
    s3_evicted_next = s3_evicted;

    // Track the MSHR of a demand miss
    if (s3_req_fire) begin
      s3_mode_next = S3_WAIT;
      s3_id_next   = mq_req_id;
    end else if (s3_miss) begin
      s3_mode_next = S3_REQ;
    end
    if (s3_done && mq_done_err) begin
      s3_mode_next = S3_ERR;
    end

    if (s3_free) begin
      s3_valid_next = 1'b0;
    end
    if (r_go) begin
      s3_valid_next  = 1'b1;
      s3_mode_next   = S3_LOOKUP;
      s3_slot_next   = r_slot_reg;
      s3_hit_next    = r_hit_vec != {WAYS{1'b0}};
      s3_way_next    = r_way;
      s3_status_next = r_status;
      s3_ppn_next    = r_ppn;
      s3_data_next   = r_data;
      s3_stale_next  = r_stale;
      s3_evicted_next = r_evicted;
    end
  end

  // Block leaving stage 3
  wire s3_faulty = s3_tlb_flt | s3_err;
  wire [BLK-1:0] s3_out_data = s3_faulty ? {BLK{1'b0}} : s3_data_reg;
  wire [PC_W-1:0] s3_out_pc = aq_pc_reg[s3_slot_reg];
  wire [OFF_W-1:0] s3_out_start = aq_start_reg[s3_slot_reg];
  wire [OFF_W-1:0] s3_out_end = aq_end_reg[s3_slot_reg];
  wire [PTR_W-1:0] s3_out_ftq = aq_ftq_reg[s3_slot_reg];
  wire s3_out_tail = aq_tail_reg[s3_slot_reg];
  wire s3_out_first = aq_first_reg[s3_slot_reg];
  wire [`AF_FAULT_W-1:0] s3_out_fault = s3_err ? `AF_FAULT_ACCESS :
                                        s3_tlb_flt ? s3_status_reg : `AF_FAULT_NONE;
  wire [WAY_W-1:0] s3_out_way = s3_faulty ? {WAY_W{1'b0}} : s3_way_reg;

  // Hand the block to the output and skid registers
  af_icache_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .rs_valid       (rs_valid),
      .fetch_ic_kill  (fetch_ic_kill),
      .s3_deq         (s3_deq),
      .s3_out_data    (s3_out_data),
      .s3_out_pc      (s3_out_pc),
      .s3_out_start   (s3_out_start),
      .s3_out_end     (s3_out_end),
      .s3_out_ftq     (s3_out_ftq),
      .s3_out_tail    (s3_out_tail),
      .s3_out_first   (s3_out_first),
      .s3_out_fault   (s3_out_fault),
      .s3_out_way     (s3_out_way),
      .s3_out_evicted (s3_evicted),
      .skid_valid     (skid_valid),
      .ic_pd_valid    (ic_pd_valid),
      .pd_ic_ready    (pd_ic_ready),
      .ic_pd_data     (ic_pd_data),
      .ic_pd_pc       (ic_pd_pc),
      .ic_pd_start_off(ic_pd_start_off),
      .ic_pd_end_off  (ic_pd_end_off),
      .ic_pd_ftq_idx  (ic_pd_ftq_idx),
      .ic_pd_tail     (ic_pd_tail),
      .ic_pd_first    (ic_pd_first),
      .ic_pd_fault    (ic_pd_fault),
      .ic_pd_way      (ic_pd_way),
      .ic_pd_evicted  (ic_pd_evicted),
      .inv_valid      (ic_uc_inv_valid),
      .inv_set        (ic_uc_inv_set),
      .inv_way        (ic_uc_inv_way)
  );

  // ---------------------------------------------------------------------
  // Access queue update
  // ---------------------------------------------------------------------

  reg [AQ_CNT_W-1:0] aq_issued_tmp;
  always @* begin
    aq_head_next = aq_head_reg + {{AQ_PTR_W - 1{1'b0}}, s3_deq} + first_run[AQ_PTR_W-1:0];
    aq_count_next = aq_count_reg + {{AQ_CNT_W - 1{1'b0}}, acc_keep} -
                    {{AQ_CNT_W - 1{1'b0}}, s3_deq} - first_run;
    aq_issued_tmp = aq_issued_reg + {{AQ_CNT_W - 1{1'b0}}, issue};

    // Reissue from the head after a miss; an access that ended with a bus
    // error stays issued because it is delivered from stage 3
    if (s3_stuck) begin
      aq_issued_tmp = {{AQ_CNT_W - 1{1'b0}}, s3_done & mq_done_err};
    end else if (r_steal) begin
      aq_issued_tmp = {{AQ_CNT_W - 1{1'b0}}, 1'b1};
    end
    aq_issued_next = aq_issued_tmp - {{AQ_CNT_W - 1{1'b0}}, s3_deq};
    aq_issued_next = (aq_issued_next > first_run) ? aq_issued_next - first_run : {AQ_CNT_W{1'b0}};
    if (rs_valid) begin
      aq_count_next  = {AQ_CNT_W{1'b0}};
      aq_issued_next = {AQ_CNT_W{1'b0}};
    end
  end

  // Write an accepted access and captured ITLB responses
  always @(posedge clk) begin
    if (acc_keep) begin
      aq_pc_reg[acc_slot]    <= fetch_ic_pc;
      aq_start_reg[acc_slot] <= fetch_ic_start_off;
      aq_end_reg[acc_slot]   <= fetch_ic_end_off;
      aq_ftq_reg[acc_slot]   <= fetch_ic_ftq_idx;
      aq_tail_reg[acc_slot]  <= fetch_ic_tail;
      aq_first_reg[acc_slot] <= fetch_ic_first;
      aq_priv_reg[acc_slot]  <= cur_priv;
      aq_no_lookup_reg[acc_slot] <= acc_share;
      aq_shared_reg[acc_slot]    <= acc_share;
    end
    if (tlb_resp_demand) begin
      aq_tlb_status_reg[tlb_resp_slot] <= itlb_resp_status;
      aq_tlb_ppn_reg[tlb_resp_slot]    <= itlb_resp_ppn;
    end
    if (r_go && r_shared) begin
      aq_tlb_status_reg[r_slot_reg] <= r_status;
      aq_tlb_ppn_reg[r_slot_reg]    <= r_ppn;
      aq_shared_reg[r_slot_reg]     <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Refill priority window
  // ---------------------------------------------------------------------

  // Open the first-entry window on a restart. Close it when an access of a
  // later entry passes stage R, which needs every access of the first entry
  // to have left stage 3 or to be leaving it, or at a kill. A read alone does
  // not close it, because an ITLB miss or a refill can still replay the first
  // entry behind that read.
  wire r_first = aq_first_reg[r_slot_reg];

  always @* begin
    first_window_next = first_window_reg;
    if ((r_go && !r_first) || fetch_ic_kill) begin
      first_window_next = 1'b0;
    end
    if (rs_valid) begin
      first_window_next = 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      aq_head_reg      <= {AQ_PTR_W{1'b0}};
      aq_count_reg     <= {AQ_CNT_W{1'b0}};
      aq_issued_reg    <= {AQ_CNT_W{1'b0}};
      tlb_pend_reg     <= {LAT{1'b0}};
      tlb_slot_reg     <= {LAT * AQ_PTR_W{1'b0}};
      r_valid_reg      <= 1'b0;
      r_slot_reg       <= {AQ_PTR_W{1'b0}};
      r_par_reg        <= 1'b0;
      r_vsnap_reg      <= {WAYS{1'b0}};
      r_stale_reg      <= 1'b0;
      r_evicted_reg    <= 1'b0;
      r_seen_reg       <= 1'b0;
      s3_valid_reg     <= 1'b0;
      s3_mode_reg      <= S3_LOOKUP;
      s3_slot_reg      <= {AQ_PTR_W{1'b0}};
      s3_hit_reg       <= 1'b0;
      s3_way_reg       <= {WAY_W{1'b0}};
      s3_status_reg    <= `AF_ITLB_HIT;
      s3_id_reg        <= {ID_W{1'b0}};
      s3_stale_reg     <= 1'b0;
      s3_evicted_reg   <= 1'b0;
      first_window_reg <= 1'b1;
    end else begin
      aq_head_reg      <= aq_head_next;
      aq_count_reg     <= aq_count_next;
      aq_issued_reg    <= aq_issued_next;
      tlb_pend_reg     <= tlb_pend_next;
      tlb_slot_reg     <= tlb_slot_next;
      r_valid_reg      <= r_valid_next;
      r_slot_reg       <= r_slot_next;
      r_par_reg        <= r_par_next;
      r_vsnap_reg      <= r_vsnap_next;
      r_stale_reg      <= r_stale_next;
      r_evicted_reg    <= r_evicted_next;
      r_seen_reg       <= r_seen_next;
      s3_valid_reg     <= s3_valid_next;
      s3_mode_reg      <= s3_mode_next;
      s3_slot_reg      <= s3_slot_next;
      s3_hit_reg       <= s3_hit_next;
      s3_way_reg       <= s3_way_next;
      s3_status_reg    <= s3_status_next;
      s3_id_reg        <= s3_id_next;
      s3_stale_reg     <= s3_stale_next;
      s3_evicted_reg   <= s3_evicted_next;
      first_window_reg <= first_window_next;
    end
  end

  // Datapath registers without reset
  always @(posedge clk) begin
    s3_ppn_reg <= s3_ppn_next;
    r_seen_tag_reg <= r_seen_tag_next;
    s3_data_reg <= s3_data_next;
  end

endmodule
