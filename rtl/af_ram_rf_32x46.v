// 32 x 46 register file, one read and one write port

module af_ram_rf_32x46 (
    input  wire        clk,
    input  wire        rd_en,
    input  wire [ 4:0] rd_addr,
    output wire [45:0] rd_data,
    input  wire        wr_en,
    input  wire [ 4:0] wr_addr,
    input  wire [45:0] wr_data
);

`ifdef AF_ASAP7_MACROS

  fakeregfile_32x46 u_macro (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (rd_en),
      .raddr_in (rd_addr),
      .rdata_out(rd_data),
      .wen_in   (wr_en),
      .waddr_in (wr_addr),
      .wdata_in (wr_data),
      .wmask_in ({46{1'b1}})
  );

`else

  reg [45:0] mem_reg[0:31];
  reg [45:0] rd_data_reg;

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
