// Register block checker

`include "af_defines.vh"

module af_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_reg_valid,
    input logic        s_reg_ready,
    input logic        s_reg_write,
    input logic        s_reg_rvalid,
    input logic [31:0] s_reg_rdata,
    input logic        s_reg_err
);

  logic accepted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) accepted_q <= 1'b0;
    else accepted_q <= s_reg_valid && s_reg_ready;
  end

  // Response exactly one cycle after acceptance
  a_rvalid_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) s_reg_rvalid == accepted_q);

  // No acceptance in reset
  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n |-> !s_reg_ready);

  a_ready_outside_reset :
  assert property (@(posedge clk) rst_n |-> s_reg_ready);

  // A write answers zero
  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_reg_valid && s_reg_ready && s_reg_write |=> s_reg_rdata == 32'd0);

  // An error answers zero
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) s_reg_err |-> s_reg_rvalid && s_reg_rdata == 32'd0);

endmodule

bind af_regs af_regs_chk u_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_reg_valid (s_reg_valid),
    .s_reg_ready (s_reg_ready),
    .s_reg_write (s_reg_write),
    .s_reg_rvalid(s_reg_rvalid),
    .s_reg_rdata (s_reg_rdata),
    .s_reg_err   (s_reg_err)
);
