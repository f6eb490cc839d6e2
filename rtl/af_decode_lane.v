// Decode lane

`include "af_defines.vh"

module af_decode_lane (
    input  wire [           31:0] inst_raw,
    input  wire [  `AF_OFF_W-1:0] pc_off,
    input  wire [`AF_FAULT_W-1:0] fault,
    input  wire                   fault_hi,
    output wire [           31:0] inst_expanded,
    output wire [  `AF_UOP_W-1:0] uop_first,
    output wire [  `AF_UOP_W-1:0] uop_second,
    output wire                   uop_two
);

  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_AMO = 7'b0101111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_MADD = 7'b1000011;
  localparam [6:0] OPC_MSUB = 7'b1000111;
  localparam [6:0] OPC_NMSUB = 7'b1001011;
  localparam [6:0] OPC_NMADD = 7'b1001111;
  localparam [6:0] OPC_OP_FP = 7'b1010011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  localparam [6:0] FUNCT7_BASE = 7'b0000000;
  localparam [6:0] FUNCT7_ALT = 7'b0100000;
  localparam [6:0] FUNCT7_MULDIV = 7'b0000001;
  localparam [4:0] AMO_LR = 5'b00010;

  localparam [31:0] INST_ECALL = 32'h0000_0073;
  localparam [31:0] INST_EBREAK = 32'h0010_0073;
  localparam [31:0] INST_SRET = 32'h1020_0073;
  localparam [31:0] INST_MRET = 32'h3020_0073;
  localparam [31:0] INST_WFI = 32'h1050_0073;

  // Expand a compressed encoding
  wire        rvc = (inst_raw[1:0] != 2'b11);
  wire [31:0] rvc_word;
  wire        rvc_illegal;

  af_rvc_expand u_rvc_expand (
      .inst_in (inst_raw[15:0]),
      .inst_out(rvc_word),
      .illegal (rvc_illegal)
  );

  wire [31:0] inst = rvc ? rvc_word : inst_raw;
  assign inst_expanded = inst;

  // Fields
  wire [         6:0] opcode = inst[6:0];
  wire [         4:0] rd = inst[11:7];
  wire [         2:0] funct3 = inst[14:12];
  wire [         4:0] rs1 = inst[19:15];
  wire [         4:0] rs2 = inst[24:20];
  wire [         4:0] rs3 = inst[31:27];
  wire [         6:0] funct7 = inst[31:25];
  wire [         1:0] fp_fmt = inst[26:25];
  wire [         4:0] funct5 = inst[31:27];

  // Immediates per format
  wire [        31:0] imm_i = {{20{inst[31]}}, inst[31:20]};
  wire [        31:0] imm_s = {{20{inst[31]}}, inst[31:25], inst[11:7]};
  wire [        31:0] imm_b = {{19{inst[31]}}, inst[31], inst[7], inst[30:25], inst[11:8], 1'b0};
  wire [        31:0] imm_u = {inst[31:12], 12'd0};
  wire [        31:0] imm_j = {{11{inst[31]}}, inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};
  wire [        31:0] imm_csr = {15'd0, funct3[2] ? rs1 : 5'd0, inst[31:20]};

  // Rounding mode and format checks
  wire                rm_ok = (funct3 != 3'b101) && (funct3 != 3'b110);
  wire                fmt_ok = (fp_fmt == 2'b00) || (fp_fmt == 2'b01);

  // Operand selection and class
  reg                 legal;
  reg  [`AF_FU_W-1:0] fu;
  reg  [`AF_RT_W-1:0] rd_class;
  reg  [`AF_RT_W-1:0] rs1_class;
  reg  [`AF_RT_W-1:0] rs2_class;
  reg                 rs3_used;
  reg  [        31:0] imm;
  reg                 crack;
  reg  [`AF_FU_W-1:0] second_fu;
  reg  [`AF_RT_W-1:0] second_rs2_class;

  always @* begin
    legal            = 1'b0;
    fu               = `AF_FU_ALU;
    rd_class         = `AF_RT_NONE;
    rs1_class        = `AF_RT_NONE;
    rs2_class        = `AF_RT_NONE;
    rs3_used         = 1'b0;
    imm              = 32'd0;
    crack            = 1'b0;
    second_fu        = `AF_FU_STD;
    second_rs2_class = `AF_RT_INT;

    case (opcode)
      OPC_LUI, OPC_AUIPC: begin
        legal    = 1'b1;
        rd_class = `AF_RT_INT;
        imm      = imm_u;
      end

      OPC_JAL: begin
        legal    = 1'b1;
        fu       = `AF_FU_JAL;
        rd_class = `AF_RT_INT;
        imm      = imm_j;
      end

      OPC_JALR: begin
        legal     = (funct3 == 3'b000);
        fu        = `AF_FU_JALR;
        rd_class  = `AF_RT_INT;
        rs1_class = `AF_RT_INT;
        imm       = imm_i;
      end

      OPC_BRANCH: begin
        legal     = (funct3 != 3'b010) && (funct3 != 3'b011);
        fu        = `AF_FU_BRANCH;
        rs1_class = `AF_RT_INT;
        rs2_class = `AF_RT_INT;
        imm       = imm_b;
      end

      OPC_LOAD: begin
        legal     = (funct3 != 3'b111);
        fu        = `AF_FU_LOAD;
        rd_class  = `AF_RT_INT;
        rs1_class = `AF_RT_INT;
        imm       = imm_i;
      end

      OPC_STORE: begin
        legal     = !funct3[2];
        fu        = `AF_FU_STA;
        rs1_class = `AF_RT_INT;
        imm       = imm_s;
        crack     = 1'b1;
      end

      OPC_OP_IMM: begin
        case (funct3)
          3'b001:  legal = (inst[31:26] == 6'b000000);
          3'b101:  legal = (inst[31:26] == 6'b000000) || (inst[31:26] == 6'b010000);
          default: legal = 1'b1;
        endcase
        rd_class  = `AF_RT_INT;
        rs1_class = `AF_RT_INT;
        imm       = imm_i;
      end

      OPC_OP_IMM_32: begin
        case (funct3)
          3'b000:  legal = 1'b1;
          3'b001:  legal = (funct7 == FUNCT7_BASE);
          3'b101:  legal = (funct7 == FUNCT7_BASE) || (funct7 == FUNCT7_ALT);
          default: legal = 1'b0;
        endcase
        rd_class  = `AF_RT_INT;
        rs1_class = `AF_RT_INT;
        imm       = imm_i;
      end

      OPC_OP: begin
        case (funct7)
          FUNCT7_BASE: legal = 1'b1;
          FUNCT7_ALT: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          FUNCT7_MULDIV: legal = 1'b1;
          default: legal = 1'b0;
        endcase
        if (funct7 == FUNCT7_MULDIV) fu = funct3[2] ? `AF_FU_DIV : `AF_FU_MUL;
        rd_class  = `AF_RT_INT;
        rs1_class = `AF_RT_INT;
        rs2_class = `AF_RT_INT;
      end

      OPC_OP_32: begin
        case (funct7)
          FUNCT7_BASE: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
          FUNCT7_ALT: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          FUNCT7_MULDIV: legal = (funct3 == 3'b000) || funct3[2];
          default: legal = 1'b0;
        endcase
        if (funct7 == FUNCT7_MULDIV) fu = funct3[2] ? `AF_FU_DIV : `AF_FU_MUL;
        rd_class  = `AF_RT_INT;
        rs1_class = `AF_RT_INT;
        rs2_class = `AF_RT_INT;
      end

      OPC_MISC_MEM: begin
        legal = (funct3 == 3'b000) || (funct3 == 3'b001);
        fu    = `AF_FU_FENCE;
        imm   = imm_i;
      end

      OPC_SYSTEM: begin
        case (funct3)
          3'b000: begin
            fu  = `AF_FU_SYSTEM;
            imm = imm_i;
            if (funct7 == 7'b0001001 && rd == 5'd0) begin
              legal     = 1'b1;
              rs1_class = `AF_RT_INT;
              rs2_class = `AF_RT_INT;
            end else begin
              legal = (inst == INST_ECALL) || (inst == INST_EBREAK) || (inst == INST_SRET) ||
                  (inst == INST_MRET) || (inst == INST_WFI);
            end
          end
          3'b100: legal = 1'b0;
          default: begin
            legal     = 1'b1;
            fu        = `AF_FU_CSR;
            rd_class  = `AF_RT_INT;
            rs1_class = funct3[2] ? `AF_RT_NONE : `AF_RT_INT;
            imm       = imm_csr;
          end
        endcase
      end

      OPC_AMO: begin
        legal = ((funct3 == 3'b010) || (funct3 == 3'b011)) && (
            (funct5 == AMO_LR && rs2 == 5'd0) || funct5 == 5'b00011 || funct5 == 5'b00001 ||
            funct5 == 5'b00000 || funct5 == 5'b00100 || funct5 == 5'b01100 ||
            funct5 == 5'b01000 || funct5 == 5'b10000 || funct5 == 5'b10100 ||
            funct5 == 5'b11000 || funct5 == 5'b11100);
        fu = `AF_FU_AMO;
        rd_class = `AF_RT_INT;
        rs1_class = `AF_RT_INT;
        crack = (funct5 != AMO_LR);
      end

      OPC_LOAD_FP: begin
        legal     = (funct3 == 3'b010) || (funct3 == 3'b011);
        fu        = `AF_FU_FLOAD;
        rd_class  = `AF_RT_FP;
        rs1_class = `AF_RT_INT;
        imm       = imm_i;
      end

      OPC_STORE_FP: begin
        legal            = (funct3 == 3'b010) || (funct3 == 3'b011);
        fu               = `AF_FU_STA;
        rs1_class        = `AF_RT_INT;
        imm              = imm_s;
        crack            = 1'b1;
        second_fu        = `AF_FU_FSTD;
        second_rs2_class = `AF_RT_FP;
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        legal     = fmt_ok && rm_ok;
        fu        = `AF_FU_FPU;
        rd_class  = `AF_RT_FP;
        rs1_class = `AF_RT_FP;
        rs2_class = `AF_RT_FP;
        rs3_used  = 1'b1;
      end

      OPC_OP_FP: begin
        fu        = `AF_FU_FPU;
        rd_class  = `AF_RT_FP;
        rs1_class = `AF_RT_FP;
        rs2_class = `AF_RT_FP;
        case (funct5)
          // Arithmetic with a rounding mode
          5'b00000, 5'b00001, 5'b00010, 5'b00011: legal = rm_ok;
          5'b01011: begin
            legal     = rm_ok && (rs2 == 5'd0);
            rs2_class = `AF_RT_NONE;
          end
          // Sign injection, min and max
          5'b00100: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
          5'b00101: legal = (funct3 == 3'b000) || (funct3 == 3'b001);
          // Conversion between single and double
          5'b01000: begin
            legal     = rm_ok && (rs2 == {4'd0, !fp_fmt[0]});
            rs2_class = `AF_RT_NONE;
          end
          // Comparisons
          5'b10100: begin
            legal    = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            rd_class = `AF_RT_INT;
          end
          // Float to integer
          5'b11000: begin
            legal     = rm_ok && (rs2[4:2] == 3'b000);
            rd_class  = `AF_RT_INT;
            rs2_class = `AF_RT_NONE;
          end
          // Integer to float
          5'b11010: begin
            legal     = rm_ok && (rs2[4:2] == 3'b000);
            rs1_class = `AF_RT_INT;
            rs2_class = `AF_RT_NONE;
          end
          // Move to integer and classify
          5'b11100: begin
            legal     = (rs2 == 5'd0) && ((funct3 == 3'b000) || (funct3 == 3'b001));
            rd_class  = `AF_RT_INT;
            rs2_class = `AF_RT_NONE;
          end
          // Move from integer
          5'b11110: begin
            legal     = (rs2 == 5'd0) && (funct3 == 3'b000);
            rs1_class = `AF_RT_INT;
            rs2_class = `AF_RT_NONE;
          end
          default: legal = 1'b0;
        endcase
        if (!fmt_ok) legal = 1'b0;
      end

      default: legal = 1'b0;
    endcase

    if (rvc && rvc_illegal) legal = 1'b0;
  end

  // Operand type and number, x0 reads as no operand
  function [`AF_RT_W+4:0] operand;
    input [`AF_RT_W-1:0] class_in;
    input [4:0] number;
    begin
      if (class_in == `AF_RT_NONE || (class_in == `AF_RT_INT && number == 5'd0)) begin
        operand = {`AF_RT_NONE, 5'd0};
      end else begin
        operand = {class_in, number};
      end
    end
  endfunction

  wire [ `AF_RT_W+4:0] rd_operand = operand(rd_class, rd);
  wire [ `AF_RT_W+4:0] rs1_operand = operand(rs1_class, rs1);
  wire [ `AF_RT_W+4:0] rs2_operand = operand(rs2_class, rs2);
  wire [ `AF_RT_W+4:0] rs3_operand = operand(rs3_used ? `AF_RT_FP : `AF_RT_NONE, rs3);
  wire [ `AF_RT_W+4:0] second_rs2_operand = operand(second_rs2_class, rs2);

  wire [          2:0] hw_len = rvc ? 3'd1 : 3'd2;
  wire                 has_fault = (fault != `AF_FAULT_NONE);
  wire                 illegal = !has_fault && !legal;

  // First micro-op
  reg  [`AF_UOP_W-1:0] first;
  always @* begin
    first = {`AF_UOP_W{1'b0}};
    first[`AF_UOP_PCOFF] = pc_off;
    first[`AF_UOP_LAST] = 1'b1;
    if (has_fault) begin
      first[`AF_UOP_HWLEN] = fault_hi ? 3'd2 : 3'd1;
      first[`AF_UOP_EXC]   = fault;
      first[`AF_UOP_EXCHI] = fault_hi;
    end else if (illegal) begin
      first[`AF_UOP_INST]  = rvc ? {16'd0, inst_raw[15:0]} : inst_raw;
      first[`AF_UOP_HWLEN] = hw_len;
      first[`AF_UOP_EXC]   = `AF_EXC_ILLEGAL;
    end else begin
      first[`AF_UOP_INST] = inst;
      first[`AF_UOP_IMM] = imm;
      first[`AF_UOP_FU] = fu;
      {first[`AF_UOP_RD_T], first[`AF_UOP_RD]} = rd_operand;
      {first[`AF_UOP_RS1_T], first[`AF_UOP_RS1]} = rs1_operand;
      {first[`AF_UOP_RS2_T], first[`AF_UOP_RS2]} = rs2_operand;
      {first[`AF_UOP_RS3_T], first[`AF_UOP_RS3]} = rs3_operand;
      first[`AF_UOP_LAST] = !crack;
      first[`AF_UOP_HWLEN] = hw_len;
    end
  end

  // Second micro-op of a cracked instruction
  reg [`AF_UOP_W-1:0] second;
  always @* begin
    second = {`AF_UOP_W{1'b0}};
    second[`AF_UOP_INST] = inst;
    second[`AF_UOP_FU] = second_fu;
    {second[`AF_UOP_RS2_T], second[`AF_UOP_RS2]} = second_rs2_operand;
    second[`AF_UOP_CRACK] = 1'b1;
    second[`AF_UOP_LAST] = 1'b1;
    second[`AF_UOP_HWLEN] = hw_len;
    second[`AF_UOP_PCOFF] = pc_off;
  end

  assign uop_first  = first;
  assign uop_second = second;
  // Cracking from the raw fields, off the legality path because it steers compaction
  wire store_fp_width = (inst_raw[14:12] == 3'b010) || (inst_raw[14:12] == 3'b011);
  wire amo_op = (inst_raw[31:27] == 5'b00011) || (inst_raw[31:27] == 5'b00001) ||
      (inst_raw[31:27] == 5'b00000) || (inst_raw[31:27] == 5'b00100) ||
      (inst_raw[31:27] == 5'b01100) || (inst_raw[31:27] == 5'b01000) ||
      (inst_raw[31:27] == 5'b10000) || (inst_raw[31:27] == 5'b10100) ||
      (inst_raw[31:27] == 5'b11000) || (inst_raw[31:27] == 5'b11100);
  wire two_full = ((inst_raw[6:0] == OPC_STORE) && !inst_raw[14]) ||
      ((inst_raw[6:0] == OPC_STORE_FP) && store_fp_width) ||
      ((inst_raw[6:0] == OPC_AMO) && store_fp_width && amo_op);
  wire two_short = !inst_raw[0] && inst_raw[15] && (inst_raw[14:13] != 2'b00);

  assign uop_two = !has_fault && (rvc ? two_short : two_full);

endmodule
