// Register block

`include "af_defines.vh"

module af_regs #(
    parameter UOP_CACHE_EN      = 1,
    parameter DUAL_TAKEN_EN     = 1,
    parameter COARSE_REPLACE_EN = 1,
    parameter EPOCH_FILLS       = 256,
    parameter HOLD_EPOCHS       = 8,
    parameter ITLB_LATENCY      = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_reg_valid,
    output wire                      s_reg_ready,
    input  wire                      s_reg_write,
    input  wire [`AF_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [              31:0] s_reg_wdata,
    output wire                      s_reg_rvalid,
    output wire [              31:0] s_reg_rdata,
    output wire                      s_reg_err,
    input  wire [               2:0] status_escape,
    input  wire                      status_train,
    input  wire [               7:0] status_epoch,
    output wire                      ctrl_uc_dis,
    output wire                      ctrl_dual_dis,
    output wire                      ctrl_coarse_dis,
    output wire                      ctrl_pf_dis
);

  // CTRL fields
  localparam CTRL_UC_DIS = 0;
  localparam CTRL_DUAL_DIS = 1;
  localparam CTRL_COARSE_DIS = 2;
  localparam CTRL_PF_DIS = 3;
  localparam CTRL_W = 4;

  function integer log2_of;
    input integer value;
    integer n;
    begin
      log2_of = 0;
      for (n = 0; n < 31; n = n + 1) begin
        if ((1 << n) <= value) begin
          log2_of = n;
        end
      end
    end
  endfunction

  localparam integer EPOCH_LOG2 = log2_of(EPOCH_FILLS);
  localparam integer HOLD_LOG2 = log2_of(HOLD_EPOCHS);

  localparam [31:0] CONFIG_VALUE = {
    18'd0,
    ITLB_LATENCY[1:0],
    HOLD_LOG2[3:0],
    EPOCH_LOG2[3:0],
    1'b0,
    COARSE_REPLACE_EN[0],
    DUAL_TAKEN_EN[0],
    UOP_CACHE_EN[0]
  };

  reg  [CTRL_W-1:0] ctrl_reg;
  reg  [CTRL_W-1:0] ctrl_next;
  reg               rvalid_reg;
  reg  [      31:0] rdata_reg;
  reg  [      31:0] rdata_next;
  reg               err_reg;
  reg               err_next;

  // Upper CTRL bits are reserved and read as zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire              wdata_unused = ^s_reg_wdata[31:CTRL_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests are taken in any cycle outside reset
  wire              accept = s_reg_valid && rst_n;

  always @* begin
    ctrl_next  = ctrl_reg;
    rdata_next = 32'd0;
    err_next   = 1'b0;
    case (s_reg_addr)
      `AF_REG_CTRL: begin
        if (s_reg_write) begin
          ctrl_next = s_reg_wdata[CTRL_W-1:0];
        end else begin
          rdata_next = {{(32 - CTRL_W) {1'b0}}, ctrl_reg};
        end
      end
      `AF_REG_STATUS: begin
        if (!s_reg_write) begin
          rdata_next = {16'd0, status_epoch, 4'd0, status_train, status_escape};
        end
      end
      `AF_REG_CONFIG: begin
        if (!s_reg_write) begin
          rdata_next = CONFIG_VALUE;
        end
      end
      `AF_REG_ID: begin
        if (!s_reg_write) begin
          rdata_next = `AF_REG_ID_VALUE;
        end
      end
      default: begin
        err_next = 1'b1;
      end
    endcase
    if (!accept) begin
      ctrl_next = ctrl_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg   <= {CTRL_W{1'b0}};
      rvalid_reg <= 1'b0;
      err_reg    <= 1'b0;
      rdata_reg  <= 32'd0;
    end else begin
      ctrl_reg   <= ctrl_next;
      rvalid_reg <= accept;
      err_reg    <= accept && err_next;
      rdata_reg  <= accept ? rdata_next : 32'd0;
    end
  end

  assign s_reg_ready     = rst_n;
  assign s_reg_rvalid    = rvalid_reg;
  assign s_reg_rdata     = rdata_reg;
  assign s_reg_err       = err_reg;

  assign ctrl_uc_dis     = ctrl_reg[CTRL_UC_DIS];
  assign ctrl_dual_dis   = ctrl_reg[CTRL_DUAL_DIS];
  assign ctrl_coarse_dis = ctrl_reg[CTRL_COARSE_DIS];
  assign ctrl_pf_dis     = ctrl_reg[CTRL_PF_DIS];

endmodule
