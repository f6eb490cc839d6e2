// 64 x 64 register file, one read and one write port

module af_ram_rf_64x64 (
    input  wire        clk,
    input  wire        rd_en,
    input  wire [ 5:0] rd_addr,
    output wire [63:0] rd_data,
    input  wire        wr_en,
    input  wire [ 5:0] wr_addr,
    input  wire [63:0] wr_data
);

`ifdef AF_ASAP7_MACROS

  fakeregfile_64x64 u_macro (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (rd_en),
      .raddr_in (rd_addr),
      .rdata_out(rd_data),
      .wen_in   (wr_en),
      .waddr_in (wr_addr),
      .wdata_in (wr_data),
      .wmask_in ({64{1'b1}})
  );

`else

  reg [63:0] mem_reg[0:63];
  reg [63:0] rd_data_reg;

  // Read a row, keep it until the next read
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem_reg[rd_addr];
    end
  end

  // Write a row
  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  assign rd_data = rd_data_reg;

`endif

endmodule
