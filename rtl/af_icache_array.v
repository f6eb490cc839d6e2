// Instruction cache tag and data arrays

`include "af_defines.vh"

module af_icache_array (
    input wire clk,

    // Demand read
    input wire                    a_read,
    input wire                    a_want,
    input wire                    a_par,
    input wire [`AF_IC_SET_W-1:0] a_set,

    // Prefetch tag probe
    input wire                    pf_probe_valid,
    input wire [`AF_IC_SET_W-1:0] pf_probe_set,

    // Refill write
    input wire                      fill_write,
    input wire                      fill_first_write,
    input wire [  `AF_IC_WAY_W-1:0] fill_way,
    input wire [  `AF_IC_WAY_W-1:0] victim_way,
    input wire [    `AF_LINE_W-1:0] mq_fill_line,
    input wire                      mq_fill_half,
    input wire [`AF_BLOCK_BITS-1:0] mq_fill_data,

    // Read data, tags by way and blocks by way and parity
    output wire [`AF_IC_WAYS*`AF_IC_TAG_W-1:0] tag_out,
    output wire [2*`AF_IC_WAYS*`AF_BLOCK_BITS-1:0] data_out
);

  localparam WAYS = `AF_IC_WAYS;
  localparam WAY_W = `AF_IC_WAY_W;
  localparam SET_W = `AF_IC_SET_W;
  localparam TAG_W = `AF_IC_TAG_W;
  localparam BLK = `AF_BLOCK_BITS;
  localparam RF_W = 64;

  wire [SET_W-1:0] fill_set = mq_fill_line[0+:SET_W];
  wire [TAG_W-1:0] fill_tag = mq_fill_line[SET_W+:TAG_W];

  // Share the tag read port between demand and the prefetch probe
  wire [RF_W-1:0] tag_rd_data[0:WAYS-1];
  wire tag_rd_en = a_read | pf_probe_valid;
  wire [SET_W-1:0] tag_rd_addr = a_want ? a_set : pf_probe_set;
  wire [RF_W-TAG_W-1:0] tag_pad = {RF_W - TAG_W{1'b0}};

  // Demand reads and refill writes per data parity
  wire [1:0] data_rd_par = {a_read & a_par, a_read & ~a_par};
  wire [1:0] data_wr_par = {fill_write & mq_fill_half, fill_write & ~mq_fill_half};

  genvar gw;
  genvar gp;
  generate
    for (gw = 0; gw < WAYS; gw = gw + 1) begin : g_way
      localparam [WAY_W-1:0] WAY_ID = gw;

      af_ram_rf_64x64 u_tag (
          .clk    (clk),
          .rd_en  (tag_rd_en),
          .rd_addr(tag_rd_addr),
          .rd_data(tag_rd_data[gw]),
          .wr_en  (fill_first_write & (victim_way == WAY_ID)),
          .wr_addr(fill_set),
          .wr_data({tag_pad, fill_tag})
      );

      assign tag_out[gw*TAG_W+:TAG_W] = tag_rd_data[gw][TAG_W-1:0];

      for (gp = 0; gp < 2; gp = gp + 1) begin : g_par
        localparam PAR_ID = gp;
        wire data_wr = data_wr_par[gp] & (fill_way == WAY_ID);
        wire data_demand = a_want & (a_par == PAR_ID[0]);

        af_ram_sp_64x256 u_data (
            .clk    (clk),
            .en     (data_rd_par[gp] | data_wr),
            .wr_en  (data_wr),
            .addr   (data_demand ? a_set : fill_set),
            .wr_data(mq_fill_data),
            .rd_data(data_out[(2*gw+gp)*BLK+:BLK])
        );
      end
    end
  endgenerate

endmodule
