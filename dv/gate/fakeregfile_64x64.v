// 64 x 64 PDK register file, simulation model

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem_reg[0:63];
  reg [63:0] rdata_out_reg;

  // Read a row, keep it until the next read
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out_reg <= mem_reg[raddr_in];
    end
  end

  // Write the bits of a row that the mask selects
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  assign rdata_out = rdata_out_reg;

endmodule
