// Instruction cache prefetcher

`include "af_defines.vh"

module af_icache_pf #(
    parameter ITLB_LATENCY = 1
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     rs_valid,
    input wire                     bpu_ovr_valid,
    input wire [`AF_FTQ_PTR_W-1:0] bpu_ovr_idx,
    input wire                     ctrl_pf_dis,
    input wire [   `AF_PRIV_W-1:0] cur_priv,

    // Entries from the FTQ
    input  wire                     ftq_pf_valid,
    input  wire [`AF_FTQ_PTR_W-1:0] ftq_pf_idx,
    // The prefetcher works on lines, so the offset bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `AF_PC_W-1:0] ftq_pf_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     ic_pf_take,

    // ITLB, used when demand leaves it free
    input  wire                  tlb_busy,
    output wire                  pf_tlb_valid,
    output wire [ `AF_VPN_W-1:0] pf_tlb_vpn,
    output wire [`AF_PRIV_W-1:0] pf_tlb_priv,
    input  wire                  itlb_resp_valid,
    input  wire [`AF_ITLB_W-1:0] itlb_resp_status,
    input  wire [ `AF_PPN_W-1:0] itlb_resp_ppn,

    // Tag probe on the tag read port
    input  wire                                tag_free,
    output wire                                pf_probe_valid,
    output wire [            `AF_IC_SET_W-1:0] pf_probe_set,
    input  wire [             `AF_IC_WAYS-1:0] pf_probe_vsnap,
    input  wire [`AF_IC_WAYS*`AF_IC_TAG_W-1:0] tag_out,

    // MSHR request
    output wire                  pf_req_valid,
    input  wire                  pf_req_ready,
    output wire [`AF_LINE_W-1:0] pf_req_line,
    output wire [`AF_PRIV_W-1:0] pf_req_priv,

    // Refill that makes a line valid this cycle
    input wire                  fill_line_done,
    input wire [`AF_LINE_W-1:0] mq_fill_line
);

  localparam PTR_W = `AF_FTQ_PTR_W;
  localparam LAT = ITLB_LATENCY;
  localparam WAYS = `AF_IC_WAYS;
  localparam SET_W = `AF_IC_SET_W;
  localparam TAG_W = `AF_IC_TAG_W;
  localparam PRIV_W = `AF_PRIV_W;
  localparam VPN_W = `AF_VPN_W;

  // Virtual line address VA[38:6]: the set below the virtual page number
  localparam SET_LO = 6;
  localparam VLINE_W = `AF_PC_W - SET_LO;

  // Probe queue of translated prefetches
  localparam PQ_DEPTH = 2;
  localparam PQ_CNT_W = 2;
  localparam [PQ_CNT_W-1:0] PQ_FULL = PQ_DEPTH;

  localparam [PTR_W-1:0] YOUNGER_MAX = `AF_FTQ_DEPTH;

  integer i;

  // Taken entry waiting for the ITLB
  reg in_valid_reg;
  reg in_valid_next;
  reg [VLINE_W-1:0] in_line_reg;
  reg [VLINE_W-1:0] in_line_next;
  reg [PRIV_W-1:0] in_priv_reg;
  reg [PRIV_W-1:0] in_priv_next;
  reg [PTR_W-1:0] in_idx_reg;
  reg [PTR_W-1:0] in_idx_next;

  // Line of the last entry taken, to skip repeats
  reg last_valid_reg;
  reg last_valid_next;
  reg [VLINE_W-1:0] last_line_reg;
  reg [VLINE_W-1:0] last_line_next;

  // Translations in flight
  reg [LAT-1:0] pend_reg;
  reg [LAT-1:0] pend_next;
  reg [LAT*SET_W-1:0] pend_set_reg;
  reg [LAT*SET_W-1:0] pend_set_next;
  reg [LAT*PRIV_W-1:0] pend_priv_reg;
  reg [LAT*PRIV_W-1:0] pend_priv_next;

  // Probe queue
  reg [TAG_W-1:0] pq_ppn_reg[0:PQ_DEPTH-1];
  reg [SET_W-1:0] pq_set_reg[0:PQ_DEPTH-1];
  reg [PRIV_W-1:0] pq_priv_reg[0:PQ_DEPTH-1];
  reg pq_head_reg;
  reg pq_head_next;
  reg [PQ_CNT_W-1:0] pq_count_reg;
  reg [PQ_CNT_W-1:0] pq_count_next;

  // Probe compare stage
  reg pr_valid_reg;
  reg pr_valid_next;
  reg [TAG_W-1:0] pr_ppn_reg;
  reg [TAG_W-1:0] pr_ppn_next;
  reg [SET_W-1:0] pr_set_reg;
  reg [SET_W-1:0] pr_set_next;
  reg [PRIV_W-1:0] pr_priv_reg;
  reg [PRIV_W-1:0] pr_priv_next;
  reg [WAYS-1:0] pr_vsnap_reg;
  reg [WAYS-1:0] pr_vsnap_next;
  reg pr_stale_reg;
  reg pr_stale_next;

  // Request to the miss unit
  reg rq_valid_reg;
  reg rq_valid_next;
  reg [TAG_W-1:0] rq_ppn_reg;
  reg [TAG_W-1:0] rq_ppn_next;
  reg [SET_W-1:0] rq_set_reg;
  reg [SET_W-1:0] rq_set_next;
  reg [PRIV_W-1:0] rq_priv_reg;
  reg [PRIV_W-1:0] rq_priv_next;

  // Drop a waiting entry that an override removed
  wire [PTR_W-1:0] in_dist = in_idx_reg - bpu_ovr_idx;
  wire in_kill = bpu_ovr_valid & (in_dist != {PTR_W{1'b0}}) & (in_dist <= YOUNGER_MAX);

  // Count translations in flight
  reg [PQ_CNT_W:0] pend_count;
  always @* begin
    pend_count = {PQ_CNT_W + 1{1'b0}};
    for (i = 0; i < LAT; i = i + 1) begin
      pend_count = pend_count + {{PQ_CNT_W{1'b0}}, pend_reg[i]};
    end
  end

  // Translate when demand leaves the ITLB free and the probe queue has room
  // for every answer in flight
  wire pq_room = ({1'b0, pq_count_reg} + pend_count) < {1'b0, PQ_FULL};
  // The request leaves the restart out, as a demand lookup does, and the
  // translation is not counted in a restart cycle
  wire tlb_ask = rst_n & in_valid_reg & ~in_kill & ~tlb_busy & pq_room;
  wire tlb_go = tlb_ask & ~rs_valid;

  assign pf_tlb_valid = tlb_ask;
  assign pf_tlb_vpn = in_line_reg[VLINE_W-1-:VPN_W];
  assign pf_tlb_priv = in_priv_reg;

  // Take an entry when the input stage is free
  assign ic_pf_take = rst_n & ~rs_valid & ~ctrl_pf_dis & ftq_pf_valid &
                      (~in_valid_reg | tlb_go | in_kill);

  wire [VLINE_W-1:0] take_line = ftq_pf_pc[`AF_PC_W-1:SET_LO];
  wire               take_new = ic_pf_take & ~(last_valid_reg & (last_line_reg == take_line));

  always @* begin
    in_valid_next   = in_valid_reg & ~in_kill & ~tlb_go;
    in_line_next    = in_line_reg;
    in_priv_next    = in_priv_reg;
    in_idx_next     = in_idx_reg;
    last_valid_next = last_valid_reg;
    last_line_next  = last_line_reg;
    if (ic_pf_take) begin
      last_valid_next = 1'b1;
      last_line_next  = take_line;
    end
    if (take_new) begin
      in_valid_next = 1'b1;
      in_line_next  = take_line;
      in_priv_next  = cur_priv;
      in_idx_next   = ftq_pf_idx;
    end
    if (rs_valid) begin
      in_valid_next   = 1'b0;
      last_valid_next = 1'b0;
    end
  end

  // Track translations in flight
  always @* begin
    pend_next                 = {LAT{1'b0}};
    pend_set_next             = pend_set_reg;
    pend_priv_next            = pend_priv_reg;
    pend_next[0]              = tlb_go;
    pend_set_next[0+:SET_W]   = in_line_reg[SET_W-1:0];
    pend_priv_next[0+:PRIV_W] = in_priv_reg;
    for (i = 1; i < LAT; i = i + 1) begin
      pend_next[i]                     = pend_reg[i-1];
      pend_set_next[i*SET_W+:SET_W]    = pend_set_reg[(i-1)*SET_W+:SET_W];
      pend_priv_next[i*PRIV_W+:PRIV_W] = pend_priv_reg[(i-1)*PRIV_W+:PRIV_W];
    end
    if (rs_valid) begin
      pend_next = {LAT{1'b0}};
    end
  end

  // Queue a hit for the probe; drop misses and faults
  wire pq_push = pend_reg[LAT-1] & itlb_resp_valid & (itlb_resp_status == `AF_ITLB_HIT) & ~rs_valid;
  wire pq_tail = pq_head_reg + pq_count_reg[0];

  // Probe the tags when demand leaves the read port free
  assign pf_probe_valid = rst_n & ~rs_valid & (pq_count_reg != {PQ_CNT_W{1'b0}}) & tag_free &
                          ~rq_valid_reg;
  assign pf_probe_set = pq_set_reg[pq_head_reg];

  always @* begin
    pq_head_next = pq_head_reg + pf_probe_valid;
    pq_count_next = pq_count_reg + {{PQ_CNT_W - 1{1'b0}}, pq_push} -
                    {{PQ_CNT_W - 1{1'b0}}, pf_probe_valid};
    if (rs_valid) begin
      pq_count_next = {PQ_CNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (pq_push) begin
      pq_ppn_reg[pq_tail]  <= itlb_resp_ppn;
      pq_set_reg[pq_tail]  <= pend_set_reg[(LAT-1)*SET_W+:SET_W];
      pq_priv_reg[pq_tail] <= pend_priv_reg[(LAT-1)*PRIV_W+:PRIV_W];
    end
  end

  // Compare the probed tags
  reg [WAYS-1:0] pr_hit_vec;
  always @* begin
    for (i = 0; i < WAYS; i = i + 1) begin
      pr_hit_vec[i] = pr_vsnap_reg[i] & (tag_out[i*TAG_W+:TAG_W] == pr_ppn_reg);
    end
  end

  wire pr_miss = pr_valid_reg & (pr_hit_vec == {WAYS{1'b0}});
  wire rq_fire = rq_valid_reg & pf_req_ready;

  // Drop a probe or request whose line finishes a refill after the probe's
  // valid snapshot. Its MSHR may be gone by the time the request is taken,
  // and a new one would place the line in a second way.
  wire probe_done = fill_line_done & (mq_fill_line == {pq_ppn_reg[pq_head_reg], pf_probe_set});
  wire pr_done = fill_line_done & (mq_fill_line == {pr_ppn_reg, pr_set_reg});
  wire rq_done = fill_line_done & (mq_fill_line == {rq_ppn_reg, rq_set_reg});

  always @* begin
    pr_valid_next = pf_probe_valid;
    pr_ppn_next   = pq_ppn_reg[pq_head_reg];
    pr_set_next   = pf_probe_set;
    pr_priv_next  = pq_priv_reg[pq_head_reg];
    pr_vsnap_next = pf_probe_vsnap;
    pr_stale_next = probe_done;

    // A miss that finds the request stage still busy is dropped
    rq_valid_next = rq_valid_reg & ~rq_fire & ~rq_done;
    rq_ppn_next   = rq_ppn_reg;
    rq_set_next   = rq_set_reg;
    rq_priv_next  = rq_priv_reg;
    if (pr_miss && !pr_stale_reg && !pr_done && !rq_valid_next) begin
      rq_valid_next = 1'b1;
      rq_ppn_next   = pr_ppn_reg;
      rq_set_next   = pr_set_reg;
      rq_priv_next  = pr_priv_reg;
    end

    if (rs_valid) begin
      pr_valid_next = 1'b0;
      rq_valid_next = 1'b0;
    end
  end

  assign pf_req_valid = rq_valid_reg;
  assign pf_req_line  = {rq_ppn_reg, rq_set_reg};
  assign pf_req_priv  = rq_priv_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      in_idx_reg     <= {PTR_W{1'b0}};
      last_valid_reg <= 1'b0;
      pend_reg       <= {LAT{1'b0}};
      pq_head_reg    <= 1'b0;
      pq_count_reg   <= {PQ_CNT_W{1'b0}};
      pr_valid_reg   <= 1'b0;
      rq_valid_reg   <= 1'b0;
    end else begin
      in_valid_reg   <= in_valid_next;
      in_idx_reg     <= in_idx_next;
      last_valid_reg <= last_valid_next;
      pend_reg       <= pend_next;
      pq_head_reg    <= pq_head_next;
      pq_count_reg   <= pq_count_next;
      pr_valid_reg   <= pr_valid_next;
      rq_valid_reg   <= rq_valid_next;
    end
  end

  // Datapath registers without reset
  always @(posedge clk) begin
    in_line_reg   <= in_line_next;
    in_priv_reg   <= in_priv_next;
    last_line_reg <= last_line_next;
    pend_set_reg  <= pend_set_next;
    pend_priv_reg <= pend_priv_next;
    pr_ppn_reg    <= pr_ppn_next;
    pr_set_reg    <= pr_set_next;
    pr_priv_reg   <= pr_priv_next;
    pr_vsnap_reg  <= pr_vsnap_next;
    pr_stale_reg  <= pr_stale_next;
    rq_ppn_reg    <= rq_ppn_next;
    rq_set_reg    <= rq_set_next;
    rq_priv_reg   <= rq_priv_next;
  end

endmodule
