// Instruction cache miss unit

`include "af_defines.vh"

module af_icache_miss (
    input wire clk,
    input wire rst_n,

    // Restart bus
    input wire                   rs_valid,
    input wire                   rs_flush,
    input wire [`AF_FLUSH_W-1:0] rs_flush_kind,

    // Requests from the cache
    input  wire                  mq_req_valid,
    output wire                  mq_req_ready,
    input  wire [`AF_LINE_W-1:0] mq_req_line,
    input  wire                  mq_req_prefetch,
    input  wire [`AF_PRIV_W-1:0] mq_req_priv,
    output wire [`AF_MSHR_W-1:0] mq_req_id,

    // Completion
    output wire                  mq_done_valid,
    output wire [`AF_MSHR_W-1:0] mq_done_id,
    output wire                  mq_done_err,

    // Half-line fills
    output wire                      mq_fill_valid,
    input  wire                      mq_fill_ready,
    output wire [    `AF_MSHR_W-1:0] mq_fill_id,
    output wire [    `AF_LINE_W-1:0] mq_fill_line,
    output wire                      mq_fill_half,
    output wire [`AF_BLOCK_BITS-1:0] mq_fill_data,
    output wire                      mq_fill_wait4,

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

  localparam MSHRS = `AF_MSHRS;
  localparam ID_W = `AF_MSHR_W;
  localparam LW = `AF_LINE_W;
  localparam BEATS = 4;
  localparam BEAT_W = 2;
  localparam BEAT_BITS = `AF_AXI_DATA_W;
  localparam LINE_OFF_W = `AF_PA_W - `AF_LINE_W;
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] WAIT_LIMIT = 3'd4;
  localparam CNT_W = ID_W + 1;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  // MSHR state
  reg [MSHRS-1:0] busy_reg;
  reg [MSHRS-1:0] busy_next;
  reg [MSHRS-1:0] barred_reg;
  reg [MSHRS-1:0] barred_next;
  reg [MSHRS-1:0] demand_reg;
  reg [MSHRS-1:0] demand_next;
  reg [MSHRS-1:0] prot_reg;
  reg [MSHRS-1:0] prot_next;
  reg [MSHRS-1:0] err_reg;
  reg [MSHRS-1:0] err_next;
  reg [MSHRS-1:0] arrived_reg;
  reg [MSHRS-1:0] arrived_next;
  reg [2*MSHRS-1:0] written_reg;
  reg [2*MSHRS-1:0] written_next;
  reg [MSHRS*BEAT_W-1:0] beat_reg;
  reg [MSHRS*BEAT_W-1:0] beat_next;
  reg [MSHRS*LW-1:0] line_reg;
  reg [MSHRS*LW-1:0] line_next;

  // Line buffers, one beat per row, row index {mshr, beat}
  reg [BEAT_BITS-1:0] beat_buf_reg[0:MSHRS*BEATS-1];

  // AR queue in allocation order
  reg [MSHRS*ID_W-1:0] arq_reg;
  reg [MSHRS*ID_W-1:0] arq_next;
  reg [ID_W-1:0] arq_head_reg;
  reg [ID_W-1:0] arq_head_next;
  reg [CNT_W-1:0] arq_count_reg;
  reg [CNT_W-1:0] arq_count_next;

  // Fill offer
  reg offer_valid_reg;
  reg offer_valid_next;
  reg [ID_W-1:0] offer_id_reg;
  reg [ID_W-1:0] offer_id_next;
  reg offer_half_reg;
  reg offer_half_next;
  reg [LW-1:0] offer_line_reg;
  reg [LW-1:0] offer_line_next;
  reg [WAIT_W-1:0] offer_wait_reg;
  reg [WAIT_W-1:0] offer_wait_next;
  reg [ID_W-1:0] rr_reg;
  reg [ID_W-1:0] rr_next;

  integer i;

  // Decode FENCE.I
  wire fence = rs_valid & rs_flush & (rs_flush_kind == `AF_FLUSH_FENCEI);

  // Match the line against live MSHRs
  reg [MSHRS-1:0] match_vec;
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      match_vec[i] = busy_reg[i] & ~barred_reg[i] & (line_reg[i*LW+:LW] == mq_req_line);
    end
  end

  reg            match_any;
  reg [ID_W-1:0] match_id;
  reg            free_any;
  reg [ID_W-1:0] free_id;
  always @* begin
    match_any = 1'b0;
    match_id  = {ID_W{1'b0}};
    free_any  = 1'b0;
    free_id   = {ID_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (match_vec[i]) begin
        match_any = 1'b1;
        match_id  = i[ID_W-1:0];
      end
      if (!busy_reg[i]) begin
        free_any = 1'b1;
        free_id  = i[ID_W-1:0];
      end
    end
  end

  assign mq_req_ready = match_any | free_any;
  assign mq_req_id    = match_any ? match_id : free_id;

  wire             req_fire = mq_req_valid & mq_req_ready;
  wire             alloc = req_fire & ~match_any;
  wire             join_hit = req_fire & match_any;

  // Pick the MSHR to report as done
  reg  [MSHRS-1:0] finish_vec;
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      finish_vec[i] = busy_reg[i] & ((arrived_reg[i] & (err_reg[i] | barred_reg[i])) |
                                     (written_reg[2*i+:2] == 2'b11));
    end
  end

  reg            done_any;
  reg [ID_W-1:0] done_id;
  always @* begin
    done_any = 1'b0;
    done_id  = {ID_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (finish_vec[i]) begin
        done_any = 1'b1;
        done_id  = i[ID_W-1:0];
      end
    end
  end

  assign mq_done_valid = done_any;
  assign mq_done_id    = done_id;
  assign mq_done_err   = err_reg[done_id] & ~barred_reg[done_id];

  // Find halves waiting for the fill port. A line is offered only after its
  // last beat, because any later beat can still end the burst with an error.
  wire fill_fire = offer_valid_reg & mq_fill_ready;

  reg [MSHRS-1:0] pending_vec;
  reg [MSHRS-1:0] started_vec;
  reg [MSHRS-1:0] pending_demand_vec;
  reg [1:0] offered_halves;
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      offered_halves = (offer_valid_reg && offer_id_reg == i[ID_W-1:0]) ?
          (offer_half_reg ? 2'b10 : 2'b01) : 2'b00;
      pending_vec[i] = busy_reg[i] & ~barred_reg[i] & arrived_reg[i] & ~err_reg[i] &
                       ((~written_reg[2*i+:2] & ~offered_halves) != 2'b00);
      started_vec[i] = (written_reg[2*i+:2] | offered_halves) != 2'b00;
      pending_demand_vec[i] = pending_vec[i] & demand_reg[i];
    end
  end

  // Prefer a started line, then demand lines, round robin within a class
  reg [MSHRS-1:0] class_vec;
  always @* begin
    if ((pending_vec & started_vec) != {MSHRS{1'b0}}) begin
      class_vec = pending_vec & started_vec;
    end else if (pending_demand_vec != {MSHRS{1'b0}}) begin
      class_vec = pending_demand_vec;
    end else begin
      class_vec = pending_vec;
    end
  end

  reg [2*MSHRS-1:0] class_twice;
  reg [2*MSHRS-1:0] class_rot;
  reg               pick_any;
  reg [   ID_W-1:0] pick_id;
  always @* begin
    class_twice = {class_vec, class_vec};
    class_rot   = class_twice >> rr_reg;
    pick_any    = 1'b0;
    pick_id     = {ID_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (class_rot[i]) begin
        pick_any = 1'b1;
        pick_id  = i[ID_W-1:0] + rr_reg;
      end
    end
  end

  // Offer half 0 first, then half 1
  wire pick_half = written_reg[2*pick_id] | (offer_valid_reg & (offer_id_reg == pick_id) &
                                             ~offer_half_reg);

  // Load the next offer when the port is idle or the current half is taken
  always @* begin
    offer_valid_next = offer_valid_reg;
    offer_id_next    = offer_id_reg;
    offer_half_next  = offer_half_reg;
    offer_line_next  = offer_line_reg;
    offer_wait_next  = offer_wait_reg;
    rr_next          = rr_reg;
    if (offer_valid_reg && !mq_fill_ready && offer_wait_reg != WAIT_LIMIT) begin
      offer_wait_next = offer_wait_reg + 1'b1;
    end
    if (!offer_valid_reg || mq_fill_ready) begin
      offer_valid_next = pick_any;
      offer_id_next    = pick_id;
      offer_half_next  = pick_half;
      offer_line_next  = line_reg[pick_id*LW+:LW];
      offer_wait_next  = {WAIT_W{1'b0}};
      if (pick_any) begin
        rr_next = pick_id + 1'b1;
      end
    end
    if (fence) begin
      offer_valid_next = 1'b0;
    end
  end

  assign mq_fill_valid = offer_valid_reg;
  assign mq_fill_id = offer_id_reg;
  assign mq_fill_half = offer_half_reg;
  // Drive the line from its own register, because the cache indexes its
  // line state with it in the write cycle
  assign mq_fill_line = offer_line_reg;
  assign mq_fill_wait4 = offer_valid_reg & (offer_wait_reg == WAIT_LIMIT);
  assign mq_fill_data = {
    beat_buf_reg[{offer_id_reg, offer_half_reg, 1'b1}],
    beat_buf_reg[{offer_id_reg, offer_half_reg, 1'b0}]
  };

  // Store read beats
  wire              beat_fire = rst_n & m_axi_rvalid;
  wire [BEAT_W-1:0] beat_pos = beat_reg[m_axi_rid*BEAT_W+:BEAT_W];
  wire              beat_bad = (m_axi_rresp == RESP_SLVERR) | (m_axi_rresp == RESP_DECERR);

  always @(posedge clk) begin
    if (beat_fire) begin
      beat_buf_reg[{m_axi_rid, beat_pos}] <= m_axi_rdata;
    end
  end

  // Update the MSHRs
  always @* begin
    busy_next    = busy_reg;
    barred_next  = barred_reg;
    demand_next  = demand_reg;
    prot_next    = prot_reg;
    err_next     = err_reg;
    arrived_next = arrived_reg;
    written_next = written_reg;
    beat_next    = beat_reg;
    line_next    = line_reg;

    if (done_any) begin
      busy_next[done_id] = 1'b0;
    end

    // A join in the done cycle keeps the MSHR busy, so its done pulse repeats
    // next cycle for the new waiter.
    if (join_hit) begin
      busy_next[match_id] = 1'b1;
      if (!mq_req_prefetch) begin
        demand_next[match_id] = 1'b1;
      end
    end

    if (alloc) begin
      busy_next[free_id]                = 1'b1;
      barred_next[free_id]              = 1'b0;
      demand_next[free_id]              = ~mq_req_prefetch;
      prot_next[free_id]                = mq_req_priv != `AF_PRIV_U;
      err_next[free_id]                 = 1'b0;
      arrived_next[free_id]             = 1'b0;
      written_next[2*free_id+:2]        = 2'b00;
      beat_next[free_id*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
      line_next[free_id*LW+:LW]         = mq_req_line;
    end

    if (beat_fire) begin
      beat_next[m_axi_rid*BEAT_W+:BEAT_W] = beat_pos + 1'b1;
      if (beat_bad) begin
        err_next[m_axi_rid] = 1'b1;
      end
      if (m_axi_rlast) begin
        arrived_next[m_axi_rid] = 1'b1;
      end
    end

    if (fill_fire) begin
      written_next[2*offer_id_reg+offer_half_reg] = 1'b1;
    end

    // Bar every live MSHR, including one allocated this cycle
    if (fence) begin
      barred_next = busy_next;
    end
  end

  // Queue allocations for the address channel
  wire            ar_fire = m_axi_arvalid & m_axi_arready;
  wire [ID_W-1:0] arq_tail = arq_head_reg + arq_count_reg[ID_W-1:0];
  always @* begin
    arq_next       = arq_reg;
    arq_head_next  = arq_head_reg;
    arq_count_next = arq_count_reg;
    if (alloc) begin
      arq_next[arq_tail*ID_W+:ID_W] = free_id;
    end
    if (ar_fire) begin
      arq_head_next = arq_head_reg + 1'b1;
    end
    arq_count_next = arq_count_reg + {{CNT_W - 1{1'b0}}, alloc} - {{CNT_W - 1{1'b0}}, ar_fire};
  end

  wire [ID_W-1:0] ar_id = arq_reg[arq_head_reg*ID_W+:ID_W];

  // Gate ARVALID with reset, because the queue count clears only at the edge
  assign m_axi_arvalid = rst_n & (arq_count_reg != {CNT_W{1'b0}});
  assign m_axi_arid    = ar_id;
  assign m_axi_araddr  = {line_reg[ar_id*LW+:LW], {LINE_OFF_W{1'b0}}};
  assign m_axi_arlen   = 8'd3;
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0010;
  assign m_axi_arprot  = {1'b1, 1'b0, prot_reg[ar_id]};
  assign m_axi_rready  = rst_n;

  // Register state
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= {MSHRS{1'b0}};
      barred_reg      <= {MSHRS{1'b0}};
      demand_reg      <= {MSHRS{1'b0}};
      prot_reg        <= {MSHRS{1'b0}};
      err_reg         <= {MSHRS{1'b0}};
      arrived_reg     <= {MSHRS{1'b0}};
      written_reg     <= {2 * MSHRS{1'b0}};
      beat_reg        <= {MSHRS * BEAT_W{1'b0}};
      line_reg        <= {MSHRS * LW{1'b0}};
      arq_reg         <= {MSHRS * ID_W{1'b0}};
      arq_head_reg    <= {ID_W{1'b0}};
      arq_count_reg   <= {CNT_W{1'b0}};
      offer_valid_reg <= 1'b0;
      offer_id_reg    <= {ID_W{1'b0}};
      offer_half_reg  <= 1'b0;
      offer_line_reg  <= {LW{1'b0}};
      offer_wait_reg  <= {WAIT_W{1'b0}};
      rr_reg          <= {ID_W{1'b0}};
    end else begin
      busy_reg        <= busy_next;
      barred_reg      <= barred_next;
      demand_reg      <= demand_next;
      prot_reg        <= prot_next;
      err_reg         <= err_next;
      arrived_reg     <= arrived_next;
      written_reg     <= written_next;
      beat_reg        <= beat_next;
      line_reg        <= line_next;
      arq_reg         <= arq_next;
      arq_head_reg    <= arq_head_next;
      arq_count_reg   <= arq_count_next;
      offer_valid_reg <= offer_valid_next;
      offer_id_reg    <= offer_id_next;
      offer_half_reg  <= offer_half_next;
      offer_line_reg  <= offer_line_next;
      offer_wait_reg  <= offer_wait_next;
      rr_reg          <= rr_next;
    end
  end

endmodule
