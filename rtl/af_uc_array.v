// Micro-op cache tag and data RAMs

`include "af_defines.vh"

module af_uc_array #(
    parameter DATA_W = 768
) (
    input wire clk,

    // Tag reads, one per bank
    input  wire [                           1:0] tag_rd_en,
    input  wire [            2*`AF_UC_SET_W-1:0] tag_rd_set,
    output wire [2*`AF_UC_WAYS*`AF_UC_TAG_W-1:0] tag_rd_data,

    // Tag writes, one set in one bank
    input wire [           2*`AF_UC_WAYS-1:0] tag_wr_en,
    input wire [            `AF_UC_SET_W-1:0] tag_wr_set,
    input wire [`AF_UC_WAYS*`AF_UC_TAG_W-1:0] tag_wr_data,

    // Data reads, one per bank
    input  wire [                     1:0] data_rd_en,
    input  wire [      2*`AF_UC_SET_W-1:0] data_rd_set,
    output wire [2*`AF_UC_WAYS*DATA_W-1:0] data_rd_data,

    // Data writes, one set in one bank
    input wire [2*`AF_UC_WAYS-1:0] data_wr_en,
    input wire [`AF_UC_SET_W-1:0] data_wr_set,
    input wire [1:0] data_wr_pick,
    input wire [`AF_UC_WAYS*DATA_W-1:0] data_wr_data
);

  localparam WAYS = `AF_UC_WAYS;
  localparam SET_W = `AF_UC_SET_W;
  localparam TAG_W = `AF_UC_TAG_W;
  localparam SLICE_W = 256;
  localparam SLICES = DATA_W / SLICE_W;

  genvar bank;
  genvar way;
  genvar slice;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      for (way = 0; way < WAYS; way = way + 1) begin : g_way

        af_ram_rf_32x46 u_tag (
            .clk    (clk),
            .rd_en  (tag_rd_en[bank]),
            .rd_addr(tag_rd_set[bank*SET_W+:SET_W]),
            .rd_data(tag_rd_data[(bank*WAYS+way)*TAG_W+:TAG_W]),
            .wr_en  (tag_wr_en[bank*WAYS+way]),
            .wr_addr(tag_wr_set),
            .wr_data(tag_wr_data[way*TAG_W+:TAG_W])
        );

        // A read and a write never meet in one bank. The address follows
        // data_wr_pick, which is set in every write cycle of the bank and in
        // no read cycle of it.
        wire data_write = data_wr_en[bank*WAYS+way];
        wire data_en = data_write | data_rd_en[bank];
        wire [SET_W-1:0] data_set = data_wr_pick[bank] ? data_wr_set : data_rd_set[bank*SET_W+:SET_W];

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          af_ram_sp_64x256 u_data (
              .clk    (clk),
              .en     (data_en),
              .wr_en  (data_write),
              .addr   ({1'b0, data_set}),
              .wr_data(data_wr_data[way*DATA_W+slice*SLICE_W+:SLICE_W]),
              .rd_data(data_rd_data[(bank*WAYS+way)*DATA_W+slice*SLICE_W+:SLICE_W])
          );
        end

      end
    end
  endgenerate

endmodule
