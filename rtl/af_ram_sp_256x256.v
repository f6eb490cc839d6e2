// 256 x 256 single-port RAM

module af_ram_sp_256x256 (
    input  wire         clk,
    input  wire         en,
    input  wire         wr_en,
    input  wire [  7:0] addr,
    input  wire [255:0] wr_data,
    output wire [255:0] rd_data
);

`ifdef AF_ASAP7_MACROS

  fakeram7_256x256 u_macro (
      .clk    (clk),
      .ce_in  (en),
      .we_in  (wr_en),
      .addr_in(addr),
      .wd_in  (wr_data),
      .rd_out (rd_data)
  );

`else

  reg [255:0] mem_reg[0:255];
  reg [255:0] rd_data_reg;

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
