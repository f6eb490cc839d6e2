// RVC expansion

`include "af_defines.vh"

module af_rvc_expand (
    input  wire [15:0] inst_in,
    output reg  [31:0] inst_out,
    output reg         illegal
);

  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [31:0] INST_EBREAK = 32'h0010_0073;

  localparam [4:0] REG_ZERO = 5'd0;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_SP = 5'd2;

  // Encoders for the 32-bit formats
  function [31:0] enc_i;
    input [11:0] field_imm;
    input [4:0] field_rs1;
    input [2:0] field_funct3;
    input [4:0] field_rd;
    input [6:0] field_opcode;
    begin
      enc_i = {field_imm, field_rs1, field_funct3, field_rd, field_opcode};
    end
  endfunction

  function [31:0] enc_s;
    input [11:0] field_imm;
    input [4:0] field_rs2;
    input [4:0] field_rs1;
    input [2:0] field_funct3;
    input [6:0] field_opcode;
    begin
      enc_s = {field_imm[11:5], field_rs2, field_rs1, field_funct3, field_imm[4:0], field_opcode};
    end
  endfunction

  function [31:0] enc_r;
    input [6:0] field_funct7;
    input [4:0] field_rs2;
    input [4:0] field_rs1;
    input [2:0] field_funct3;
    input [4:0] field_rd;
    input [6:0] field_opcode;
    begin
      enc_r = {field_funct7, field_rs2, field_rs1, field_funct3, field_rd, field_opcode};
    end
  endfunction

  function [31:0] enc_b;
    input [12:1] field_offset;
    input [4:0] field_rs2;
    input [4:0] field_rs1;
    input [2:0] field_funct3;
    begin
      enc_b = {
        field_offset[12],
        field_offset[10:5],
        field_rs2,
        field_rs1,
        field_funct3,
        field_offset[4:1],
        field_offset[11],
        OPC_BRANCH
      };
    end
  endfunction

  function [31:0] enc_j;
    input [20:1] field_offset;
    input [4:0] field_rd;
    begin
      enc_j = {
        field_offset[20],
        field_offset[10:1],
        field_offset[11],
        field_offset[19:12],
        field_rd,
        OPC_JAL
      };
    end
  endfunction

  // Fields
  wire [2:0] funct3 = inst_in[15:13];
  wire [4:0] rd_full = inst_in[11:7];
  wire [4:0] rs2_full = inst_in[6:2];
  wire [4:0] rd_short = {2'b01, inst_in[4:2]};
  wire [4:0] rs1_short = {2'b01, inst_in[9:7]};

  // Immediates
  wire [5:0] imm6 = {inst_in[12], inst_in[6:2]};
  wire [11:0] imm6_sext = {{6{inst_in[12]}}, imm6};
  wire [9:0] addi4spn_imm = {inst_in[10:7], inst_in[12:11], inst_in[5], inst_in[6], 2'b00};
  wire [6:0] lw_imm = {inst_in[5], inst_in[12:10], inst_in[6], 2'b00};
  wire [7:0] ld_imm = {inst_in[6:5], inst_in[12:10], 3'b000};
  wire [9:0] addi16sp_imm = {
    inst_in[12], inst_in[4:3], inst_in[5], inst_in[2], inst_in[6], 4'b0000
  };
  wire [19:0] lui_imm = {{14{inst_in[12]}}, imm6};
  wire [11:1] j_imm = {
    inst_in[12],
    inst_in[8],
    inst_in[10:9],
    inst_in[6],
    inst_in[7],
    inst_in[2],
    inst_in[11],
    inst_in[5:3]
  };
  wire [8:1] b_imm = {inst_in[12], inst_in[6:5], inst_in[2], inst_in[11:10], inst_in[4:3]};
  wire [7:0] lwsp_imm = {inst_in[3:2], inst_in[12], inst_in[6:4], 2'b00};
  wire [8:0] ldsp_imm = {inst_in[4:2], inst_in[12], inst_in[6:5], 3'b000};
  wire [7:0] swsp_imm = {inst_in[8:7], inst_in[12:9], 2'b00};
  wire [8:0] sdsp_imm = {inst_in[9:7], inst_in[12:10], 3'b000};

  always @* begin
    inst_out = 32'd0;
    illegal  = 1'b0;
    case (inst_in[1:0])

      // Quadrant 0
      2'b00: begin
        case (funct3)
          3'b000: begin
            inst_out = enc_i({2'b00, addi4spn_imm}, REG_SP, 3'b000, rd_short, OPC_OP_IMM);
            illegal  = (addi4spn_imm == 10'd0);
          end
          3'b001:  inst_out = enc_i({4'd0, ld_imm}, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
          3'b010:  inst_out = enc_i({5'd0, lw_imm}, rs1_short, 3'b010, rd_short, OPC_LOAD);
          3'b011:  inst_out = enc_i({4'd0, ld_imm}, rs1_short, 3'b011, rd_short, OPC_LOAD);
          3'b101:  inst_out = enc_s({4'd0, ld_imm}, rd_short, rs1_short, 3'b011, OPC_STORE_FP);
          3'b110:  inst_out = enc_s({5'd0, lw_imm}, rd_short, rs1_short, 3'b010, OPC_STORE);
          3'b111:  inst_out = enc_s({4'd0, ld_imm}, rd_short, rs1_short, 3'b011, OPC_STORE);
          default: illegal = 1'b1;
        endcase
      end

      // Quadrant 1
      2'b01: begin
        case (funct3)
          3'b000:  inst_out = enc_i(imm6_sext, rd_full, 3'b000, rd_full, OPC_OP_IMM);
          3'b001: begin
            inst_out = enc_i(imm6_sext, rd_full, 3'b000, rd_full, OPC_OP_IMM_32);
            illegal  = (rd_full == REG_ZERO);
          end
          3'b010:  inst_out = enc_i(imm6_sext, REG_ZERO, 3'b000, rd_full, OPC_OP_IMM);
          3'b011: begin
            if (rd_full == REG_SP) begin
              inst_out =
                  enc_i({{2{addi16sp_imm[9]}}, addi16sp_imm}, REG_SP, 3'b000, REG_SP, OPC_OP_IMM);
              illegal = (addi16sp_imm == 10'd0);
            end else begin
              inst_out = {lui_imm, rd_full, OPC_LUI};
              illegal  = (imm6 == 6'd0);
            end
          end
          3'b100: begin
            case (inst_in[11:10])
              2'b00: inst_out = enc_i({6'b000000, imm6}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b01: inst_out = enc_i({6'b010000, imm6}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b10: inst_out = enc_i(imm6_sext, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
              default: begin
                case ({
                  inst_in[12], inst_in[6:5]
                })
                  3'b000:
                  inst_out = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP);
                  3'b001:
                  inst_out = enc_r(7'b0000000, rd_short, rs1_short, 3'b100, rs1_short, OPC_OP);
                  3'b010:
                  inst_out = enc_r(7'b0000000, rd_short, rs1_short, 3'b110, rs1_short, OPC_OP);
                  3'b011:
                  inst_out = enc_r(7'b0000000, rd_short, rs1_short, 3'b111, rs1_short, OPC_OP);
                  3'b100:
                  inst_out = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  3'b101:
                  inst_out = enc_r(7'b0000000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  default: illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  inst_out = enc_j({{9{j_imm[11]}}, j_imm}, REG_ZERO);
          3'b110:  inst_out = enc_b({{4{b_imm[8]}}, b_imm}, REG_ZERO, rs1_short, 3'b000);
          default: inst_out = enc_b({{4{b_imm[8]}}, b_imm}, REG_ZERO, rs1_short, 3'b001);
        endcase
      end

      // Quadrant 2
      2'b10: begin
        case (funct3)
          3'b000:  inst_out = enc_i({6'b000000, imm6}, rd_full, 3'b001, rd_full, OPC_OP_IMM);
          3'b001:  inst_out = enc_i({3'd0, ldsp_imm}, REG_SP, 3'b011, rd_full, OPC_LOAD_FP);
          3'b010: begin
            inst_out = enc_i({4'd0, lwsp_imm}, REG_SP, 3'b010, rd_full, OPC_LOAD);
            illegal  = (rd_full == REG_ZERO);
          end
          3'b011: begin
            inst_out = enc_i({3'd0, ldsp_imm}, REG_SP, 3'b011, rd_full, OPC_LOAD);
            illegal  = (rd_full == REG_ZERO);
          end
          3'b100: begin
            if (!inst_in[12]) begin
              if (rs2_full == REG_ZERO) begin
                inst_out = enc_i(12'd0, rd_full, 3'b000, REG_ZERO, OPC_JALR);
                illegal  = (rd_full == REG_ZERO);
              end else begin
                inst_out = enc_r(7'd0, rs2_full, REG_ZERO, 3'b000, rd_full, OPC_OP);
              end
            end else begin
              if (rs2_full != REG_ZERO) begin
                inst_out = enc_r(7'd0, rs2_full, rd_full, 3'b000, rd_full, OPC_OP);
              end else if (rd_full == REG_ZERO) begin
                inst_out = INST_EBREAK;
              end else begin
                inst_out = enc_i(12'd0, rd_full, 3'b000, REG_RA, OPC_JALR);
              end
            end
          end
          3'b101:  inst_out = enc_s({3'd0, sdsp_imm}, rs2_full, REG_SP, 3'b011, OPC_STORE_FP);
          3'b110:  inst_out = enc_s({4'd0, swsp_imm}, rs2_full, REG_SP, 3'b010, OPC_STORE);
          default: inst_out = enc_s({3'd0, sdsp_imm}, rs2_full, REG_SP, 3'b011, OPC_STORE);
        endcase
      end

      // Not compressed
      default: illegal = 1'b1;
    endcase
  end

endmodule
