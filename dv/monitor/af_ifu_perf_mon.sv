// Performance monitor for the top-level measurements

`include "af_defines.vh"

// Stop on a misspelt or missing wire rather than binding an implicit net
`default_nettype none

module af_ifu_perf_mon (
    input wire        clk,
    input wire        rst_n,
    input wire [1:0]  bpu_wr_valid,
    input wire [1:0]  bpu_wr_taken,
    input wire [63:0] bpu_wr_meta
);

  import "DPI-C" function void af_perf_bpu(
    input int valid,
    input int taken,
    input int l0_hit
  );

  // Report every cycle out of reset
  always @(posedge clk) begin
    if (rst_n)
      af_perf_bpu({30'd0, bpu_wr_valid}, {30'd0, bpu_wr_taken},
                  {30'd0, bpu_wr_meta[32+`AF_META_L0_HIT], bpu_wr_meta[`AF_META_L0_HIT]});
  end

endmodule

bind af_ifu af_ifu_perf_mon perf_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .bpu_wr_valid(bpu_wr_valid),
    .bpu_wr_taken(bpu_wr_taken),
    .bpu_wr_meta (bpu_wr_meta)
);

`default_nettype wire
