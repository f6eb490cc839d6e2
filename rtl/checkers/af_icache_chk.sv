// Instruction cache checker

`include "af_defines.vh"

module af_icache_chk #(
    parameter int ITLB_LATENCY = 1,
    parameter int AQ_PTR_W     = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rs_valid,
    input logic                               rs_flush,
    input logic [            `AF_FLUSH_W-1:0] rs_flush_kind,
    input logic                               fetch_ic_valid,
    input logic                               ic_fetch_ready,
    input logic [               `AF_PC_W-1:0] fetch_ic_pc,
    input logic [              `AF_OFF_W-1:0] fetch_ic_start_off,
    input logic [              `AF_OFF_W-1:0] fetch_ic_end_off,
    input logic [          `AF_FTQ_PTR_W-1:0] fetch_ic_ftq_idx,
    input logic                               fetch_ic_tail,
    input logic                               fetch_ic_first,
    input logic                               fetch_ic_kill,
    input logic                               ftq_pf_valid,
    input logic                               ic_pf_take,
    input logic                               ic_pd_valid,
    input logic                               pd_ic_ready,
    input logic [         `AF_BLOCK_BITS-1:0] ic_pd_data,
    input logic [               `AF_PC_W-1:0] ic_pd_pc,
    input logic [              `AF_OFF_W-1:0] ic_pd_start_off,
    input logic [              `AF_OFF_W-1:0] ic_pd_end_off,
    input logic [          `AF_FTQ_PTR_W-1:0] ic_pd_ftq_idx,
    input logic                               ic_pd_tail,
    input logic                               ic_pd_first,
    input logic [            `AF_FAULT_W-1:0] ic_pd_fault,
    input logic [           `AF_IC_WAY_W-1:0] ic_pd_way,
    input logic                               ic_uc_inv_valid,
    input logic                               itlb_req_valid,
    input logic                               itlb_resp_valid,
    input logic                               mq_req_valid,
    input logic                               mq_req_ready,
    input logic                               mq_req_prefetch,
    input logic [             `AF_LINE_W-1:0] mq_req_line,
    input logic [             `AF_PRIV_W-1:0] mq_req_priv,
    input logic [             `AF_MSHR_W-1:0] mq_req_id,
    input logic                               mq_done_valid,
    input logic [             `AF_MSHR_W-1:0] mq_done_id,
    input logic                               mq_fill_valid,
    input logic                               mq_fill_ready,
    input logic [             `AF_MSHR_W-1:0] mq_fill_id,
    input logic [             `AF_LINE_W-1:0] mq_fill_line,
    input logic                               mq_fill_half,
    input logic [         `AF_BLOCK_BITS-1:0] mq_fill_data,
    input logic                               mq_fill_wait4,
    input logic                               first_window,
    input logic [                        1:0] data_rd_par,
    input logic [                        1:0] data_wr_par,
    input logic                               fill_line_done,
    input logic                               tag_write,
    input logic [           `AF_IC_WAY_W-1:0] tag_write_way,
    input logic [           `AF_IC_WAY_W-1:0] fill_way,
    input logic [`AF_IC_SETS*`AF_IC_WAYS-1:0] valid_bits,
    input logic                               skid_valid,
    input logic                               r_valid,
    input logic [                        7:0] r_hit_vec,
    input logic                               r_hold,
    input logic [               AQ_PTR_W-1:0] r_slot,
    input logic [               AQ_PTR_W-1:0] s3_slot,
    input logic [               AQ_PTR_W-1:0] aq_head
);

  localparam int PTR_W = `AF_FTQ_PTR_W;
  localparam int MSHRS = `AF_MSHRS;
  localparam int ACC_W = `AF_PC_W + 2 * `AF_OFF_W + PTR_W + 2;

  logic fence;
  assign fence = rs_valid && rs_flush && rs_flush_kind == `AF_FLUSH_FENCEI;

  // A kill may withdraw a demand MSHR request of the first entry
  logic demand_drop;
  assign demand_drop = rs_valid || fetch_ic_kill;

  // ITLB timing
  a_itlb_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      itlb_req_valid |-> ##ITLB_LATENCY itlb_resp_valid);

  a_itlb_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) itlb_resp_valid |-> $past(
      itlb_req_valid, ITLB_LATENCY
  ));

  // Handshakes hold until taken, unless a restart or kill drops them
  a_pd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_pd_valid && !pd_ic_ready && !rs_valid && !(fetch_ic_kill && ic_pd_first)
      |=> ic_pd_valid && $stable(
      ic_pd_data
  ) && $stable(
      ic_pd_pc
  ) && $stable(
      ic_pd_start_off
  ) && $stable(
      ic_pd_end_off
  ) && $stable(
      ic_pd_ftq_idx
  ) && $stable(
      ic_pd_tail
  ) && $stable(
      ic_pd_first
  ) && $stable(
      ic_pd_fault
  ) && $stable(
      ic_pd_way
  ));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_req_valid && !mq_req_prefetch && !mq_req_ready && !demand_drop
      |=> demand_drop || mq_req_valid && !mq_req_prefetch && $stable(
      mq_req_line
  ) && $stable(
      mq_req_priv
  ));

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fill_valid && !mq_fill_ready && !fence
      |=> mq_fill_valid && $stable(
      mq_fill_id
  ) && $stable(
      mq_fill_line
  ) && $stable(
      mq_fill_half
  ) && $stable(
      mq_fill_data
  ));

  // Outside the first-entry window a half that has waited four cycles is
  // written in that cycle, held demand access or not, unless FENCE.I
  // withdraws it
  a_fill_prio_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fill_valid && mq_fill_wait4 && !first_window |-> mq_fill_ready || fence);

  // A held access sits right behind stage 3, which holds the queue head, so
  // issuing it again restarts the queue at its second entry
  a_hold_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_hold |-> s3_slot == aq_head && r_slot == AQ_PTR_W'(aq_head + 1'b1));

  // The skid register fills only behind a held output block
  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> ic_pd_valid);

  // Stage R selects the block by an AND-OR of the hit ways
  a_hit_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> $onehot0(r_hit_vec))
  else $error("af_icache_chk: a line hits in more than one way");

  a_pf_take :
  assert property (@(posedge clk) disable iff (!rst_n) ic_pf_take |-> ftq_pf_valid);

  // Fault blocks carry no data
  a_fault_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_pd_valid && ic_pd_fault != `AF_FAULT_NONE |-> ic_pd_data == '0 && ic_pd_way == '0);

  // A kill never comes in cycle 1 of a restart, where it would drop the new
  // first access before its lookup
  a_kill_not_cycle1 :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ic_kill |-> !$past(rs_valid));

  // No block of the first entry is left after a kill
  a_kill_first :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ic_kill |=> !(ic_pd_valid && ic_pd_first));

  a_ready_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid |=> ic_fetch_ready);

  // One data RAM never reads and writes in the same cycle
  a_data_port :
  assert property (@(posedge clk) disable iff (!rst_n) (data_rd_par & data_wr_par) == 2'b00);

  // FENCE.I leaves no valid line
  a_fence_clear :
  assert property (@(posedge clk) disable iff (!rst_n) fence |=> valid_bits == '0);

  // Track MSHRs that FENCE.I barred
  logic [MSHRS-1:0] busy_reg;
  logic [MSHRS-1:0] barred_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= '0;
      barred_reg <= '0;
    end else begin
      logic [MSHRS-1:0] busy;
      logic [MSHRS-1:0] barred;
      busy   = busy_reg;
      barred = barred_reg;
      if (mq_req_valid && mq_req_ready) busy[mq_req_id] = 1'b1;
      if (fence) barred = barred | busy;
      if (mq_done_valid) begin
        busy[mq_done_id]   = 1'b0;
        barred[mq_done_id] = 1'b0;
      end
      busy_reg   <= busy;
      barred_reg <= barred;
    end
  end

  a_no_barred_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fill_valid && mq_fill_ready |-> !barred_reg[mq_fill_id]);

  a_no_barred_line :
  assert property (@(posedge clk) disable iff (!rst_n) fill_line_done |-> !barred_reg[mq_fill_id]);

  // Mirror the tags as the tag RAMs hold them
  localparam int WAYS = `AF_IC_WAYS;
  localparam int SET_W = `AF_IC_SET_W;
  localparam int TAG_W = `AF_IC_TAG_W;

  logic [TAG_W-1:0] tag_mirror[`AF_IC_SETS][WAYS];

  always_ff @(posedge clk) begin
    if (tag_write) tag_mirror[mq_fill_line[SET_W-1:0]][tag_write_way] <= mq_fill_line[SET_W+:TAG_W];
  end

  // A line that becomes valid is in no other valid way of its set
  always_ff @(posedge clk) begin
    if (rst_n && fill_line_done) begin
      logic [SET_W-1:0] set;
      set = mq_fill_line[SET_W-1:0];
      for (int way = 0; way < WAYS; way++) begin
        a_no_duplicate_line :
        assert (way == int'(fill_way) || !valid_bits[int'(set)*WAYS+way]
                || tag_mirror[set][way] != mq_fill_line[SET_W+:TAG_W])
        else
          $error(
              "af_icache_chk: line %h made valid in way %0d while way %0d of its set holds it",
              mq_fill_line,
              fill_way,
              way
          );
      end
    end
  end

  // Blocks leave in the order accesses were accepted, less those dropped
  logic [ACC_W-1:0] order_q[$];
  logic [ACC_W-1:0] seen;

  assign seen = {ic_pd_pc, ic_pd_start_off, ic_pd_end_off, ic_pd_ftq_idx, ic_pd_tail, ic_pd_first};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (ic_pd_valid && pd_ic_ready) begin
        a_order :
        assert (order_q.size() != 0 && order_q[0] == seen)
        else $error("af_icache_chk: block %h delivered out of order", seen);
        if (order_q.size() != 0) void'(order_q.pop_front());
      end
      if (rs_valid) order_q.delete();
      if (fetch_ic_kill) begin
        for (int k = order_q.size() - 1; k >= 0; k--) begin
          if (order_q[k][0]) order_q.delete(k);
        end
      end
      if (fetch_ic_valid && ic_fetch_ready && !rs_valid && !(fetch_ic_kill && fetch_ic_first)) begin
        order_q.push_back({
                          fetch_ic_pc,
                          fetch_ic_start_off,
                          fetch_ic_end_off,
                          fetch_ic_ftq_idx,
                          fetch_ic_tail,
                          fetch_ic_first
                          });
      end
    end
  end

  // Nothing is offered or taken during reset. The first reset cycle is
  // skipped because registers are still unknown before the first edge.
  // Start cleared, because a random start state would otherwise arm the
  // check before the first edge of reset has cleared the unit
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n && reset_seen) begin
      a_reset_quiet :
      assert (!itlb_req_valid && !ic_pd_valid && !mq_req_valid && !mq_fill_ready
              && !ic_fetch_ready && !ic_pf_take && !ic_uc_inv_valid)
      else $error("af_icache_chk: transfer offered during reset");
    end
  end

endmodule

bind af_icache af_icache_chk #(
    .ITLB_LATENCY(ITLB_LATENCY),
    .AQ_PTR_W    (AQ_PTR_W)
) u_icache_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rs_valid          (rs_valid),
    .rs_flush          (rs_flush),
    .rs_flush_kind     (rs_flush_kind),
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
    .ic_uc_inv_valid   (ic_uc_inv_valid),
    .itlb_req_valid    (itlb_req_valid),
    .itlb_resp_valid   (itlb_resp_valid),
    .mq_req_valid      (mq_req_valid),
    .mq_req_ready      (mq_req_ready),
    .mq_req_prefetch   (mq_req_prefetch),
    .mq_req_line       (mq_req_line),
    .mq_req_priv       (mq_req_priv),
    .mq_req_id         (mq_req_id),
    .mq_done_valid     (mq_done_valid),
    .mq_done_id        (mq_done_id),
    .mq_fill_valid     (mq_fill_valid),
    .mq_fill_ready     (mq_fill_ready),
    .mq_fill_id        (mq_fill_id),
    .mq_fill_line      (mq_fill_line),
    .mq_fill_half      (mq_fill_half),
    .mq_fill_data      (mq_fill_data),
    .mq_fill_wait4     (mq_fill_wait4),
    .first_window      (first_window_reg),
    .data_rd_par       (u_array.data_rd_par),
    .data_wr_par       (u_array.data_wr_par),
    .fill_line_done    (u_fill.fill_line_done),
    .tag_write         (fill_first_write),
    .tag_write_way     (victim_way),
    .fill_way          (fill_way),
    .valid_bits        (u_fill.valid_reg),
    .skid_valid        (u_out.skid_valid_reg),
    .r_valid           (r_valid_reg),
    .r_hit_vec         (r_hit_vec),
    .r_hold            (r_hold),
    .r_slot            (r_slot_reg),
    .s3_slot           (s3_slot_reg),
    .aq_head           (aq_head_reg)
);
