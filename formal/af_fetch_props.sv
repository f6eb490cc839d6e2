// Fetch path switch formal properties

`include "af_defines.vh"

module af_fetch_props #(
    parameter LEAVE_BOUND = 6,
    parameter ADDR_KEEP   = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     rs_valid,
    input wire                     rs_flush,
    input wire [    ADDR_KEEP-1:0] rs_target,
    input wire [   `AF_PRIV_W-1:0] rs_priv,
    input wire                     ctrl_uc_dis,
    input wire [`AF_FTQ_PTR_W-1:0] ftq_tail,
    input wire                     ftq_restart_ok,
    input wire [              1:0] ftq_fetch_valid,
    input wire [  2*ADDR_KEEP-1:0] ftq_fetch_start_pc,
    input wire [  2*`AF_OFF_W-1:0] ftq_fetch_end_off,
    input wire [  2*`AF_OFF_W-1:0] bpu_wr_end_off,
    input wire                     uc_fetch_ready,
    input wire [              1:0] uc_fetch_hit,
    input wire [              1:0] uc_fetch_spill,
    input wire                     ic_fetch_ready,
    input wire                     live,
    input wire [`AF_FTQ_PTR_W-1:0] tag_idx
);

  localparam I = `AF_FTQ_PTR_W;
  localparam P = `AF_PC_W;

  // Keep every address in the lowest eight blocks. Block compares, parity
  // and the successor step still see every case, at a fraction of the
  // solver's work.
  wire [P-1:0] target = {{(P - ADDR_KEEP) {1'b0}}, rs_target};
  wire [2*P-1:0] start_pc = {
    {(P - ADDR_KEEP) {1'b0}},
    ftq_fetch_start_pc[ADDR_KEEP+:ADDR_KEEP],
    {(P - ADDR_KEEP) {1'b0}},
    ftq_fetch_start_pc[0+:ADDR_KEEP]
  };

  wire [1:0] fetch_ftq_take;
  wire [1:0] fetch_uc_valid;
  wire [2*I-1:0] fetch_uc_ftq_idx;
  wire fetch_uc_first;
  wire fetch_ic_kill;
  wire fetch_ic_valid;
  wire [I-1:0] fetch_ic_ftq_idx;
  wire fetch_ic_tail;
  wire fetch_ic_first;
  reg [I-1:0] next_idx;

  af_fetch #(
      .UOP_CACHE_EN(1)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rs_valid           (rs_valid),
      .rs_flush           (rs_flush),
      .rs_target          (target),
      .rs_priv            (rs_priv),
      .ctrl_uc_dis        (ctrl_uc_dis),
      .ftq_tail           (ftq_tail),
      .ftq_restart_ok     (ftq_restart_ok),
      .ftq_fetch_valid    (ftq_fetch_valid),
      .ftq_fetch_idx      (next_idx),
      .ftq_fetch_start_pc (start_pc),
      .ftq_fetch_end_off  (ftq_fetch_end_off),
      .fetch_ftq_take     (fetch_ftq_take),
      .bpu_wr_end_off     (bpu_wr_end_off),
      .bpu_ovr_valid      (1'b0),
      .bpu_ovr_idx        ({I{1'b0}}),
      .bpu_ovr_end_off    ({`AF_OFF_W{1'b0}}),
      .fetch_uc_valid     (fetch_uc_valid),
      .uc_fetch_ready     (uc_fetch_ready),
      .fetch_uc_pc        (),
      .fetch_uc_end_off   (),
      .fetch_uc_ftq_idx   (fetch_uc_ftq_idx),
      .fetch_uc_first     (fetch_uc_first),
      .uc_fetch_hit       (uc_fetch_hit),
      .uc_fetch_spill     (uc_fetch_spill),
      .fetch_ic_kill      (fetch_ic_kill),
      .fetch_first_end_off(),
      .fetch_ic_valid     (fetch_ic_valid),
      .ic_fetch_ready     (ic_fetch_ready),
      .fetch_ic_pc        (),
      .fetch_ic_start_off (),
      .fetch_ic_end_off   (),
      .fetch_ic_ftq_idx   (fetch_ic_ftq_idx),
      .fetch_ic_tail      (fetch_ic_tail),
      .fetch_ic_first     (fetch_ic_first),
      .cur_priv           ()
  );

  // Start in reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  reg reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire check = rst_n && reset_seen;

  // Keep the restart bus and ctrl_uc_dis quiet in reset, and hold
  // ctrl_uc_dis between restarts
  reg  uc_dis_last;
  always @(posedge clk) uc_dis_last <= ctrl_uc_dis;
  always @* begin
    if (!rst_n) assume (!rs_valid);
    if (started && !rs_valid) assume (ctrl_uc_dis == uc_dis_last);
  end

  // The FTQ: the first entry of a restart is at the tail, later entries
  // follow it in order and become readable after the first access
  wire first_go = dut.direct && !rs_valid;
  always @(posedge clk) begin
    if (first_go) begin
      next_idx <= ftq_tail + 1'b1;
    end else begin
      next_idx <= next_idx + fetch_ftq_take[0] + fetch_ftq_take[1] + fetch_ftq_take[1];
    end
  end
  reg ftq_open;
  always @(posedge clk) begin
    if (!rst_n || rs_valid) ftq_open <= 1'b0;
    else if (first_go) ftq_open <= 1'b1;
  end
  always @* begin
    if (ftq_fetch_valid[1]) assume (ftq_fetch_valid[0]);
    if (!check || !ftq_open) assume (ftq_fetch_valid == 2'b00);
  end

  // The micro-op cache answers only the lookups it took, and never holds off
  // a first lookup
  reg [1:0] look_reg;
  reg look_first_reg;
  reg [2*I-1:0] look_idx_reg;
  always @(posedge clk) begin
    look_reg       <= (rst_n && (uc_fetch_ready || fetch_uc_first)) ? fetch_uc_valid : 2'b00;
    look_first_reg <= rst_n && fetch_uc_first;
    look_idx_reg   <= fetch_uc_ftq_idx;
  end
  always @* assume ((uc_fetch_hit & ~look_reg) == 2'b00);

  // Count the deliveries of the tagged entry on each path since the last
  // restart. A first-entry access stays pending until the kill drops it.
  wire ic_take = check && fetch_ic_valid && ic_fetch_ready && !fetch_ic_tail && !rs_valid;
  wire tag_ic = ic_take && (fetch_ic_ftq_idx == tag_idx);
  wire tag_ic_first = tag_ic && fetch_ic_first;
  wire tag_tail = check && fetch_ic_valid && ic_fetch_ready && fetch_ic_tail && !rs_valid && (fetch_ic_ftq_idx == tag_idx);
  wire [1:0] uc_take = {2{check && !rs_valid}} & look_reg & uc_fetch_hit;
  wire tag_uc = (uc_take[0] && look_idx_reg[0+:I] == tag_idx) || (uc_take[1] && look_idx_reg[I+:I] == tag_idx);
  wire kill = check && fetch_ic_kill;
  wire first_hit = look_first_reg && uc_take[0];
  wire tag_first_hit = first_hit && (look_idx_reg[0+:I] == tag_idx);

  reg [1:0] ic_count;
  reg [1:0] ic_first_count;
  reg [1:0] uc_count;
  reg [1:0] ic_count_now;
  reg [1:0] ic_first_now;
  reg [1:0] uc_count_now;
  always @* begin
    ic_count_now = ic_count + tag_ic;
    ic_first_now = ic_first_count + tag_ic_first;
    if (kill) begin
      ic_count_now = ic_count_now - ic_first_now;
      ic_first_now = 2'd0;
    end
    uc_count_now = uc_count + tag_uc;
  end

  always @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      ic_count       <= 2'd0;
      ic_first_count <= 2'd0;
      uc_count       <= 2'd0;
    end else begin
      ic_count       <= ic_count_now;
      ic_first_count <= ic_first_now;
      uc_count       <= uc_count_now;
    end
  end

  // The tagged entry goes to one path at most once. It holds both paths only
  // in the cycle of its first hit, and then only through pending first-entry
  // accesses.
  wire one_path = ({1'b0, ic_count_now} + {1'b0, uc_count_now} <= 3'd1);
  wire first_overlap = tag_first_hit && ic_count_now == 2'd1 && ic_first_now == 2'd1 && uc_count_now == 2'd1;
  always @* if (check) assert (one_path || first_overlap);

  // A tail access of the tagged entry follows its own access on the decode
  // path, unless the kill drops it
  always @* if (tag_tail) assert (ic_count_now == 2'd1 || (kill && fetch_ic_first));

  // Kill in the cycle after a first hit, and only then
  reg first_hit_reg;
  always @(posedge clk) first_hit_reg <= rst_n && first_hit;
  always @* if (check) assert (fetch_ic_kill == first_hit_reg);

  // Each path sees its entries in FTQ order
  reg          ic_last_valid;
  reg  [I-1:0] ic_last;
  reg          uc_last_valid;
  reg  [I-1:0] uc_last;
  wire [I-1:0] ic_step = fetch_ic_ftq_idx - ic_last;
  wire [I-1:0] uc_step0 = look_idx_reg[0+:I] - uc_last;
  wire [I-1:0] uc_step1 = look_idx_reg[I+:I] - look_idx_reg[0+:I];
  always @* begin
    if (check) begin
      if (ic_take && ic_last_valid) assert (ic_step != {I{1'b0}} && !ic_step[I-1]);
      if (uc_take[0] && uc_last_valid) assert (uc_step0 != {I{1'b0}} && !uc_step0[I-1]);
      if (uc_take[1]) assert (uc_step1 != {I{1'b0}} && !uc_step1[I-1]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      ic_last_valid <= 1'b0;
      uc_last_valid <= 1'b0;
    end else begin
      if (ic_take) begin
        ic_last_valid <= 1'b1;
        ic_last       <= fetch_ic_ftq_idx;
      end
      if (uc_take != 2'b00) begin
        uc_last_valid <= 1'b1;
        uc_last       <= uc_take[1] ? look_idx_reg[I+:I] : look_idx_reg[0+:I];
      end
    end
  end

  // Follow the tagged entry from the FTQ read, or from the restart for the
  // first entry, to its path. With both paths ready and no restart, it must
  // reach one within LEAVE_BOUND cycles. The solver picks the tag in the
  // first cycle, and live marks the cycles in which both paths are ready.
  reg [I-1:0] tag_idx_first;
  always @(posedge clk) tag_idx_first <= tag_idx;
  always @* if (started) assume (tag_idx == tag_idx_first);

  wire tag_enter = check && !rs_valid && ((first_go && ftq_tail == tag_idx) ||
                   (fetch_ftq_take != 2'b00 && next_idx == tag_idx) ||
                   (fetch_ftq_take == 2'd2 && next_idx + 1'b1 == tag_idx));
  wire tag_there = (ic_count_now != 2'd0) || (uc_count_now != 2'd0);
  reg tag_waiting;
  reg [3:0] tag_wait;
  always @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      tag_waiting <= 1'b0;
      tag_wait    <= 4'd0;
    end else if (tag_enter) begin
      tag_waiting <= !tag_there;
      tag_wait    <= 4'd1;
    end else if (tag_waiting && tag_there) begin
      tag_waiting <= 1'b0;
    end else if (tag_waiting && tag_wait != 4'hf) begin
      tag_wait <= tag_wait + 1'b1;
    end
  end

  // Liveness window: both paths ready and no restart since the tag entered
  reg live_run;
  always @(posedge clk) begin
    if (!rst_n) live_run <= 1'b0;
    else if (tag_enter) live_run <= live;
    else live_run <= live_run && live;
  end
  always @* if (live) assume (ic_fetch_ready && uc_fetch_ready && !rs_valid);
  always @* begin
    if (check && live_run && live && tag_waiting && !tag_there) assert (tag_wait < LEAVE_BOUND);
  end

endmodule
