// Predecode checker

`include "af_defines.vh"

module af_predecode_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 rs_valid,
    input logic                                 bpu_ovr_valid,
    input logic                                 ic_pd_valid,
    input logic                                 pd_ic_ready,
    input logic [            `AF_FTQ_PTR_W-1:0] ic_pd_ftq_idx,
    input logic [                `AF_OFF_W-1:0] ic_pd_end_off,
    input logic                                 ic_pd_tail,
    input logic                                 pd_dec_valid,
    input logic                                 dec_pd_ready,
    input logic [            `AF_DEC_LANES-1:0] pd_dec_inst_valid,
    input logic [         `AF_DEC_LANES*32-1:0] pd_dec_inst,
    input logic [  `AF_DEC_LANES*`AF_OFF_W-1:0] pd_dec_pc_off,
    input logic [            `AF_DEC_LANES-1:0] pd_dec_cross,
    input logic [`AF_DEC_LANES*`AF_FAULT_W-1:0] pd_dec_fault,
    input logic [            `AF_DEC_LANES-1:0] pd_dec_fault_hi,
    input logic [            `AF_FTQ_PTR_W-1:0] pd_dec_ftq_idx,
    input logic [                 `AF_PC_W-1:0] pd_dec_pc,
    input logic                                 pd_dec_done,
    input logic                                 pd_dec_entry_done,
    input logic                                 work,
    input logic                                 cut_close
);

  localparam int LANES = `AF_DEC_LANES;
  localparam int OFF = `AF_OFF_W;
  localparam int FAULT_W = `AF_FAULT_W;
  localparam int PTR_W = `AF_FTQ_PTR_W;

  // Micro-ops that decode makes of a raw encoding
  // The weight depends on the opcode and funct fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int uop_weight(input logic [31:0] raw);
    if (raw[1:0] == 2'b11) begin
      if (raw[6:0] == 7'b0100011 || raw[6:0] == 7'b0100111) return 2;
      if (raw[6:0] == 7'b0101111 && raw[31:27] != 5'b00010) return 2;
      return 1;
    end
    if (raw[1:0] != 2'b01 && raw[15] && raw[14:13] != 2'b00) return 2;
    return 1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [4:0] group_uops;
  always_comb begin
    group_uops = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pd_dec_inst_valid[lane]) group_uops += 5'(uop_weight(pd_dec_inst[lane*32+:32]));
    end
  end

  // Nothing leaves during reset
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !pd_dec_valid);

  // Output group holds until decode takes it
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_dec_valid && !dec_pd_ready && !rs_valid && !bpu_ovr_valid |=>
      pd_dec_valid && $stable(
      pd_dec_inst_valid
  ) && $stable(
      pd_dec_inst
  ) && $stable(
      pd_dec_pc_off
  ) && $stable(
      pd_dec_cross
  ) && $stable(
      pd_dec_fault
  ) && $stable(
      pd_dec_ftq_idx
  ) && $stable(
      pd_dec_pc
  ) && $stable(
      pd_dec_done
  ) && $stable(
      pd_dec_entry_done
  ));

  // Instruction cache holds its block until taken
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_pd_valid && !pd_ic_ready && !rs_valid && !bpu_ovr_valid |=>
      ic_pd_valid && $stable(
      ic_pd_ftq_idx
  ) && $stable(
      ic_pd_tail
  ));

  // Lanes contiguous, in offset order, within the micro-op budget
  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_dec_valid |-> ((pd_dec_inst_valid & (pd_dec_inst_valid + 1'b1)) == '0));

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) pd_dec_valid |-> (group_uops <= 5'd8));

  for (genvar lane = 1; lane < LANES; lane++) begin : g_order
    a_offset_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        pd_dec_valid && pd_dec_inst_valid[lane] |->
        (pd_dec_pc_off[lane*OFF+:OFF] > pd_dec_pc_off[(lane-1)*OFF+:OFF]));
  end

  // A straddler or a fault is the only lane of its group
  a_cross_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_dec_valid && (pd_dec_cross != '0) |->
      (pd_dec_cross == 8'h01) && (pd_dec_inst_valid == 8'h01) &&
      (pd_dec_pc_off[OFF-1:0] == 4'hf));

  a_fault_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_dec_valid && (pd_dec_fault != '0) |->
      (pd_dec_inst_valid == 8'h01) && (pd_dec_fault[LANES*FAULT_W-1:FAULT_W] == '0));

  a_fault_hi_on_straddler :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_dec_valid && (pd_dec_fault_hi != '0) |->
      (pd_dec_fault_hi == 8'h01) && pd_dec_cross[0] && (pd_dec_fault[FAULT_W-1:0] != '0));

  // Only the last group of an access or entry has no instruction
  a_empty_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_dec_valid && (pd_dec_inst_valid == '0) |-> pd_dec_done || pd_dec_entry_done);

  // An entry whose straddler an override took away ends with an empty group
  a_cut_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cut_close |=> pd_dec_valid && pd_dec_inst_valid == '0 && pd_dec_entry_done && !pd_dec_done)
  else $error("af_predecode_chk: entry cut by an override not closed by an empty group");

  c_cut_close : cover property (@(posedge clk) disable iff (!rst_n) cut_close);

  // Track the last access taken that was not a tail
  logic             prior_valid;
  logic [PTR_W-1:0] prior_idx;
  logic             prior_end_last;
  logic             taken;
  assign taken = work && pd_ic_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || rs_valid) begin
      prior_valid <= 1'b0;
    end else if (taken && !ic_pd_tail) begin
      prior_valid    <= 1'b1;
      prior_idx      <= ic_pd_ftq_idx;
      prior_end_last <= ic_pd_end_off == '1;
    end
  end

  // A tail access follows an access of its own entry that ends at offset 15
  a_tail_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && ic_pd_tail |-> prior_valid && prior_idx == ic_pd_ftq_idx && prior_end_last);

endmodule

bind af_predecode af_predecode_chk u_predecode_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rs_valid         (rs_valid),
    .bpu_ovr_valid    (bpu_ovr_valid),
    .ic_pd_valid      (ic_pd_valid),
    .pd_ic_ready      (pd_ic_ready),
    .ic_pd_ftq_idx    (ic_pd_ftq_idx),
    .ic_pd_end_off    (ic_pd_end_off),
    .ic_pd_tail       (ic_pd_tail),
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
    .work             (work),
    .cut_close        (cut_close)
);
