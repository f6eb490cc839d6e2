// L0 BTB formal properties

`include "af_defines.vh"

module af_l0_btb_props (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     l0_rd1_valid,
    input wire                     l0_rd1_cam,
    input wire [ `AF_L0_IDX_W-1:0] l0_rd1_idx,
    input wire [  `AF_BLOCK_W-1:0] l0_rd1_block,
    input wire [    `AF_OFF_W-1:0] l0_rd1_off,
    input wire                     l0_rd2_en,
    input wire [              2:0] l0_wr_req,
    input wire [3*`AF_BLOCK_W-1:0] l0_wr_block,
    input wire [  3*`AF_OFF_W-1:0] l0_wr_end_off,
    input wire [          3*3-1:0] l0_wr_hw_len,
    input wire [  3*`AF_OFF_W-1:0] l0_wr_next_off,
    input wire [ 3*`AF_KIND_W-1:0] l0_wr_kind,
    input wire [              2:0] l0_wr_taken,
    input wire [   3*`AF_PC_W-1:0] l0_wr_target
);

  localparam ENTRIES = `AF_L0_ENTRIES;
  localparam IDX_W = `AF_L0_IDX_W;

  wire             l0_hit1;
  wire             l0_e1_link_valid;
  wire [IDX_W-1:0] l0_e1_link;

  af_l0_btb #(
      .DUAL_TAKEN_EN(1)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .l0_rd1_valid    (l0_rd1_valid),
      .l0_rd1_cam      (l0_rd1_cam),
      .l0_rd1_idx      (l0_rd1_idx),
      .l0_rd1_block    (l0_rd1_block),
      .l0_rd1_off      (l0_rd1_off),
      .l0_hit1         (l0_hit1),
      .l0_hit1_idx     (),
      .l0_e1_end_off   (),
      .l0_e1_hw_len    (),
      .l0_e1_next_off  (),
      .l0_e1_kind      (),
      .l0_e1_taken     (),
      .l0_e1_target    (),
      .l0_e1_link_valid(l0_e1_link_valid),
      .l0_e1_link      (l0_e1_link),
      .l0_rd2_en       (l0_rd2_en),
      .l0_hit2         (),
      .l0_hit2_idx     (),
      .l0_e2_end_off   (),
      .l0_e2_hw_len    (),
      .l0_e2_next_off  (),
      .l0_e2_kind      (),
      .l0_e2_taken     (),
      .l0_e2_target    (),
      .l0_e2_link_valid(),
      .l0_e2_link      (),
      .l0_wr_req       (l0_wr_req),
      .l0_wr_block     (l0_wr_block),
      .l0_wr_end_off   (l0_wr_end_off),
      .l0_wr_hw_len    (l0_wr_hw_len),
      .l0_wr_next_off  (l0_wr_next_off),
      .l0_wr_kind      (l0_wr_kind),
      .l0_wr_taken     (l0_wr_taken),
      .l0_wr_target    (l0_wr_target),
      .l0_upd_change   (),
      .l0_wr_valid     (),
      .l0_wr_idx       (),
      .l0_wr_alloc     ()
  );

  // Start in reset
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // An entry is hit from every start offset at or below its end, so its
  // start range is [0, end]. Two ranges overlap when each starts at or below
  // the other's end.
  function overlap;
    input [`AF_OFF_W-1:0] end_a;
    input [`AF_OFF_W-1:0] end_b;
    reg [`AF_OFF_W-1:0] start_a;
    reg [`AF_OFF_W-1:0] start_b;
    begin
      start_a = {`AF_OFF_W{1'b0}};
      start_b = {`AF_OFF_W{1'b0}};
      overlap = (start_a <= end_b) && (start_b <= end_a);
    end
  endfunction

  // Two valid entries of one block never overlap, and every link joins two
  // valid entries
  integer a;
  integer b;
  always @* begin
    if (started && rst_n) begin
      for (a = 0; a < ENTRIES; a = a + 1) begin
        for (b = a + 1; b < ENTRIES; b = b + 1) begin
          if (dut.valid_reg[a] && dut.valid_reg[b] && dut.block_reg[a] == dut.block_reg[b]) begin
            assert (!overlap(dut.end_off_reg[a], dut.end_off_reg[b]));
          end
        end
        if (dut.link_valid_reg[a]) assert (dut.valid_reg[a] && dut.valid_reg[dut.link_reg[a]]);
      end
    end
  end

  // A link that port 1 hands on names a valid entry
  always @* begin
    if (started && rst_n && l0_hit1 && l0_e1_link_valid) assert (dut.valid_reg[l0_e1_link]);
  end

endmodule
