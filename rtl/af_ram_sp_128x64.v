// 128 x 64 single-port RAM

module af_ram_sp_128x64 (
    input  wire        clk,
    input  wire        en,
    input  wire        wr_en,
    input  wire [ 6:0] addr,
    input  wire [63:0] wr_data,
    output wire [63:0] rd_data
);

`ifdef AF_ASAP7_MACROS

  fakeram7_128x64 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (wr_en),
      .addr_in(addr),
      .wd_in  (wr_data),
      .rd_out (rd_data)
  );

`else

  reg [63:0] mem_reg[0:127];
  reg [63:0] rd_data_reg;

  // Read or write a row; the read data holds until the next read
  always @(posedge clk) begin
    if (en) begin
      if (wr_en) begin
        mem_reg[addr] <= wr_data;
      end else begin
        rd_data_reg <= mem_reg[addr];
      end
    end
  end

  assign rd_data = rd_data_reg;

`endif

endmodule
