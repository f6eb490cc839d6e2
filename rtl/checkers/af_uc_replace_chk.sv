// Micro-op cache replacement checker

`include "af_defines.vh"

module af_uc_replace_chk (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [                                     1:0] hit_valid,
    input logic                                            fill_valid,
    input logic                                            fill_two,
    input logic [                        `AF_UC_WAY_W-1:0] fill_first,
    input logic [                        `AF_UC_WAY_W-1:0] fill_second,
    input logic [`AF_UC_SETS*`AF_UC_WAYS*`AF_UC_WAY_W-1:0] pos_bits,
    input logic [`AF_UC_SETS*`AF_UC_WAYS*`AF_UC_WAY_W-1:0] rank_bits
);

  localparam int SETS = `AF_UC_SETS;
  localparam int WAYS = `AF_UC_WAYS;
  localparam int WAY_W = `AF_UC_WAY_W;

  // Every set's positions and ranks are permutations of 0 to 7
  function automatic logic permutations(input logic [SETS*WAYS*WAY_W-1:0] bits);
    logic [WAYS-1:0] seen;
    permutations = 1'b1;
    for (int set = 0; set < SETS; set++) begin
      seen = '0;
      for (int way = 0; way < WAYS; way++) begin
        seen[bits[(set*WAYS+way)*WAY_W+:WAY_W]] = 1'b1;
      end
      if (seen != '1) permutations = 1'b0;
    end
  endfunction

  a_positions :
  assert property (@(posedge clk) disable iff (!rst_n) permutations(pos_bits))
  else $error("af_uc_replace_chk: fill-stack positions are not a permutation");

  a_ranks :
  assert property (@(posedge clk) disable iff (!rst_n) permutations(rank_bits))
  else $error("af_uc_replace_chk: LRU ranks are not a permutation");

  // The fill sequencer keeps hits of a bank out of its fill's cycle, so the
  // victim sees every earlier hit without forwarding
  a_hit_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && hit_valid != 2'b00))
  else $error("af_uc_replace_chk: hit update in the cycle of a fill");

  a_two_ways_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_two |-> fill_first != fill_second);

endmodule

bind af_uc_replace af_uc_replace_chk u_uc_replace_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .hit_valid  (hit_valid),
    .fill_valid (fill_valid),
    .fill_two   (fill_two),
    .fill_first (fill_first),
    .fill_second(fill_second),
    .pos_bits   (pos_reg),
    .rank_bits  (rank_reg)
);
