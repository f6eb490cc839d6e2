// Fusion pair check

`include "af_defines.vh"

module af_fuse (
    input  wire [15:0] head,
    input  wire [19:0] tail,
    output wire        fuse,
    output wire        fuse_jalr
);

  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_SP = 5'd2;

  // Head: LUI, C.LUI or AUIPC with a destination other than x0
  wire [4:0] head_rd = head[11:7];
  wire head_full = (head[1:0] == 2'b11);
  wire head_lui = head_full && (head[6:0] == OPC_LUI);
  wire head_auipc = head_full && (head[6:0] == OPC_AUIPC);
  wire head_clui = (head[1:0] == 2'b01) && (head[15:13] == 3'b011) && (head_rd != REG_SP) &&
      ({head[12], head[6:2]} != 6'd0);
  wire head_ok = (head_rd != 5'd0);

  // Tail: ADDI or C.ADDI rd, rd; JALR or C.JALR rd, 0(rd)
  wire [4:0] tail_rd = tail[11:7];
  wire tail_full = (tail[1:0] == 2'b11);
  wire tail_addi = tail_full && (tail[6:0] == OPC_OP_IMM) && (tail[14:12] == 3'b000) &&
      (tail_rd == head_rd) && (tail[19:15] == head_rd);
  wire tail_caddi = (tail[1:0] == 2'b01) && (tail[15:13] == 3'b000) && (tail_rd == head_rd);
  wire tail_jalr = tail_full && (tail[6:0] == OPC_JALR) && (tail[14:12] == 3'b000) &&
      (tail_rd == head_rd) && (tail[19:15] == head_rd);
  wire tail_cjalr = (tail[1:0] == 2'b10) && (tail[15:12] == 4'b1001) && (tail[6:2] == 5'd0) &&
      (tail_rd == REG_RA) && (head_rd == REG_RA);

  wire pair_addi = (head_lui || head_clui) && (tail_addi || tail_caddi);
  wire pair_jalr = head_auipc && (tail_jalr || tail_cjalr);

  assign fuse      = head_ok && (pair_addi || pair_jalr);
  assign fuse_jalr = head_ok && pair_jalr;

endmodule
