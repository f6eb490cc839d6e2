// Prefetcher miter for M04

`include "af_defines.vh"

module af_icache_pf_miter (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                rs_valid,
    input wire                                bpu_ovr_valid,
    input wire [           `AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire                                ctrl_pf_dis,
    input wire [              `AF_PRIV_W-1:0] cur_priv,
    input wire                                ftq_pf_valid,
    input wire [           `AF_FTQ_PTR_W-1:0] ftq_pf_idx,
    input wire [                `AF_PC_W-1:0] ftq_pf_pc,
    input wire                                tlb_busy,
    input wire                                itlb_resp_valid,
    input wire [              `AF_ITLB_W-1:0] itlb_resp_status,
    input wire [               `AF_PPN_W-1:0] itlb_resp_ppn,
    input wire                                a_want,
    input wire                                a_read,
    input wire                                r_hold,
    input wire [            `AF_IC_SET_W-1:0] a_set,
    input wire [             `AF_IC_WAYS-1:0] vsnap_gold,
    input wire [             `AF_IC_WAYS-1:0] vsnap_other,
    input wire [`AF_IC_WAYS*`AF_IC_TAG_W-1:0] tag_gold,
    input wire [`AF_IC_WAYS*`AF_IC_TAG_W-1:0] tag_other,
    input wire                                pf_req_ready,
    input wire                                fill_line_done,
    input wire [              `AF_LINE_W-1:0] mq_fill_line
);

  localparam SET_W = `AF_IC_SET_W;

  // The cache around the prefetcher: the tag port is shared with demand,
  // which wins and reads only when it wants the port
  always @* if (a_read) assume (a_want);
  wire tag_free = ~a_want & ~r_hold;

  wire gold_probe_valid;
  wire [SET_W-1:0] gold_probe_set;
  wire gate_probe_valid;
  wire [SET_W-1:0] gate_probe_set;

  // The valid snapshot is a function of the probed set in each cycle, so
  // the two copies see one value whenever they probe one set
  wire [`AF_IC_WAYS-1:0] vsnap_gate = (gate_probe_set == gold_probe_set) ? vsnap_gold : vsnap_other;

  // The tag RAM output is a function of the last address read. Demand reads
  // the same address for both copies. A probe reads each copy's own set.
  wire [SET_W-1:0] gold_addr = a_want ? a_set : gold_probe_set;
  wire [SET_W-1:0] gate_addr = a_want ? a_set : gate_probe_set;
  wire gold_read = a_read | gold_probe_valid;
  wire gate_read = a_read | gate_probe_valid;
  reg same_read_reg;
  always @(posedge clk) begin
    if (gold_read || gate_read) same_read_reg <= gold_read && gate_read && (gold_addr == gate_addr);
  end
  wire [`AF_IC_WAYS*`AF_IC_TAG_W-1:0] tag_gate = same_read_reg ? tag_gold : tag_other;

  wire                                gold_pf_take;
  wire                                gold_tlb_valid;
  wire [               `AF_VPN_W-1:0] gold_tlb_vpn;
  wire [              `AF_PRIV_W-1:0] gold_tlb_priv;
  wire                                gold_req_valid;
  wire [              `AF_LINE_W-1:0] gold_req_line;
  wire [              `AF_PRIV_W-1:0] gold_req_priv;
  wire                                gate_pf_take;
  wire                                gate_tlb_valid;
  wire [               `AF_VPN_W-1:0] gate_tlb_vpn;
  wire [              `AF_PRIV_W-1:0] gate_tlb_priv;
  wire                                gate_req_valid;
  wire [              `AF_LINE_W-1:0] gate_req_line;
  wire [              `AF_PRIV_W-1:0] gate_req_priv;

  af_icache_pf gold (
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
      .ic_pf_take      (gold_pf_take),
      .tlb_busy        (tlb_busy),
      .pf_tlb_valid    (gold_tlb_valid),
      .pf_tlb_vpn      (gold_tlb_vpn),
      .pf_tlb_priv     (gold_tlb_priv),
      .itlb_resp_valid (itlb_resp_valid),
      .itlb_resp_status(itlb_resp_status),
      .itlb_resp_ppn   (itlb_resp_ppn),
      .tag_free        (tag_free),
      .pf_probe_valid  (gold_probe_valid),
      .pf_probe_set    (gold_probe_set),
      .pf_probe_vsnap  (vsnap_gold),
      .tag_out         (tag_gold),
      .pf_req_valid    (gold_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_line     (gold_req_line),
      .pf_req_priv     (gold_req_priv),
      .fill_line_done  (fill_line_done),
      .mq_fill_line    (mq_fill_line)
  );

  af_icache_pf_mutant gate (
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
      .ic_pf_take      (gate_pf_take),
      .tlb_busy        (tlb_busy),
      .pf_tlb_valid    (gate_tlb_valid),
      .pf_tlb_vpn      (gate_tlb_vpn),
      .pf_tlb_priv     (gate_tlb_priv),
      .itlb_resp_valid (itlb_resp_valid),
      .itlb_resp_status(itlb_resp_status),
      .itlb_resp_ppn   (itlb_resp_ppn),
      .tag_free        (tag_free),
      .pf_probe_valid  (gate_probe_valid),
      .pf_probe_set    (gate_probe_set),
      .pf_probe_vsnap  (vsnap_gate),
      .tag_out         (tag_gate),
      .pf_req_valid    (gate_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_line     (gate_req_line),
      .pf_req_priv     (gate_req_priv),
      .fill_line_done  (fill_line_done),
      .mq_fill_line    (mq_fill_line)
  );

  // Start in reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Power up the mutant in the state of the original with the two probe
  // queue slots renamed, which is all that the mutant changes. Any power-up
  // state of the original then has a mutant state that no test can tell
  // apart from it.
  reg same_state;
  integer slot;
  always @* begin
    same_state = (gate.pq_head_reg == ~gold.pq_head_reg) && (gate.pq_count_reg == gold.pq_count_reg);
    for (slot = 0; slot < 2; slot = slot + 1) begin
      same_state = same_state && (gate.pq_ppn_reg[slot] == gold.pq_ppn_reg[1-slot]) &&
                   (gate.pq_set_reg[slot] == gold.pq_set_reg[1-slot]) &&
                   (gate.pq_priv_reg[slot] == gold.pq_priv_reg[1-slot]);
    end
    same_state = same_state && (gate.in_valid_reg == gold.in_valid_reg) &&
                 (gate.in_line_reg == gold.in_line_reg) && (gate.in_priv_reg == gold.in_priv_reg) &&
                 (gate.in_idx_reg == gold.in_idx_reg) && (gate.last_valid_reg == gold.last_valid_reg) &&
                 (gate.last_line_reg == gold.last_line_reg) && (gate.pend_reg == gold.pend_reg) &&
                 (gate.pend_set_reg == gold.pend_set_reg) && (gate.pend_priv_reg == gold.pend_priv_reg) &&
                 (gate.pr_valid_reg == gold.pr_valid_reg) && (gate.pr_ppn_reg == gold.pr_ppn_reg) &&
                 (gate.pr_set_reg == gold.pr_set_reg) && (gate.pr_priv_reg == gold.pr_priv_reg) &&
                 (gate.pr_vsnap_reg == gold.pr_vsnap_reg) && (gate.pr_stale_reg == gold.pr_stale_reg) &&
                 (gate.rq_valid_reg == gold.rq_valid_reg) && (gate.rq_ppn_reg == gold.rq_ppn_reg) &&
                 (gate.rq_set_reg == gold.rq_set_reg) && (gate.rq_priv_reg == gold.rq_priv_reg) &&
                 same_read_reg;
  end

  always @* if (!started) assume (same_state);

  // Both copies then write one slot under its two names, reset included,
  // so the relation holds in every cycle
  always @* assert (same_state);

  // Every output matches in every cycle
  always @* begin
    assert (gold_pf_take == gate_pf_take);
    assert (gold_tlb_valid == gate_tlb_valid);
    assert (gold_tlb_vpn == gate_tlb_vpn);
    assert (gold_tlb_priv == gate_tlb_priv);
    assert (gold_probe_valid == gate_probe_valid);
    assert (gold_probe_set == gate_probe_set);
    assert (gold_req_valid == gate_req_valid);
    assert (gold_req_line == gate_req_line);
    assert (gold_req_priv == gate_req_priv);
  end

endmodule
