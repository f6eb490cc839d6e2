// Reference decoder

#include "ref_decode.h"

#include <cstdio>

namespace afref {

namespace {

uint32_t bits(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((high - low == 31) ? 0xffffffffu : ((1u << (high - low + 1)) - 1));
}

uint32_t bit(uint32_t value, unsigned position) { return (value >> position) & 1u; }

uint32_t sext(uint32_t value, unsigned width) {
  uint32_t sign = 1u << (width - 1);
  value &= (width == 32) ? 0xffffffffu : ((1u << width) - 1);
  return (value ^ sign) - sign;
}

uint32_t imm_i(uint32_t inst) { return sext(inst >> 20, 12); }

uint32_t imm_s(uint32_t inst) { return sext((bits(inst, 31, 25) << 5) | bits(inst, 11, 7), 12); }

uint32_t imm_b(uint32_t inst) {
  return sext((bit(inst, 31) << 12) | (bit(inst, 7) << 11) | (bits(inst, 30, 25) << 5) |
                  (bits(inst, 11, 8) << 1),
              13);
}

uint32_t imm_u(uint32_t inst) { return inst & 0xfffff000u; }

uint32_t imm_j(uint32_t inst) {
  return sext((bit(inst, 31) << 20) | (bits(inst, 19, 12) << 12) | (bit(inst, 20) << 11) |
                  (bits(inst, 30, 21) << 1),
              21);
}

// Register operand helpers
void set_int(unsigned &type, unsigned &field, unsigned reg) {
  type = reg ? RT_INT : RT_NONE;
  field = reg;
}

void set_fp(unsigned &type, unsigned &field, unsigned reg) {
  type = RT_FP;
  field = reg;
}

// Canonical 32-bit encoders
uint32_t enc_r(unsigned funct7, unsigned rs2, unsigned rs1, unsigned funct3, unsigned rd,
               unsigned opcode) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t enc_i(uint32_t imm, unsigned rs1, unsigned funct3, unsigned rd, unsigned opcode) {
  return ((imm & 0xfff) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t enc_s(uint32_t imm, unsigned rs2, unsigned rs1, unsigned funct3, unsigned opcode) {
  return (bits(imm, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         (bits(imm, 4, 0) << 7) | opcode;
}

uint32_t enc_b(uint32_t imm, unsigned rs2, unsigned rs1, unsigned funct3) {
  return (bit(imm, 12) << 31) | (bits(imm, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) |
         (funct3 << 12) | (bits(imm, 4, 1) << 8) | (bit(imm, 11) << 7) | 0x63;
}

uint32_t enc_u(uint32_t imm, unsigned rd, unsigned opcode) {
  return (imm & 0xfffff000u) | (rd << 7) | opcode;
}

uint32_t enc_j(uint32_t imm, unsigned rd) {
  return (bit(imm, 20) << 31) | (bits(imm, 10, 1) << 21) | (bit(imm, 11) << 20) |
         (bits(imm, 19, 12) << 12) | (rd << 7) | 0x6f;
}

// Major opcodes
constexpr unsigned OP_LOAD = 0x03, OP_LOAD_FP = 0x07, OP_MISC_MEM = 0x0f, OP_OP_IMM = 0x13,
                   OP_AUIPC = 0x17, OP_OP_IMM_32 = 0x1b, OP_STORE = 0x23, OP_STORE_FP = 0x27,
                   OP_AMO = 0x2f, OP_OP = 0x33, OP_LUI = 0x37, OP_OP_32 = 0x3b, OP_MADD = 0x43,
                   OP_MSUB = 0x47, OP_NMSUB = 0x4b, OP_NMADD = 0x4f, OP_OP_FP = 0x53,
                   OP_BRANCH = 0x63, OP_JALR = 0x67, OP_JAL = 0x6f, OP_SYSTEM = 0x73;

bool rm_ok(uint32_t inst) {
  unsigned rm = bits(inst, 14, 12);
  return rm != 5 && rm != 6;
}

// Decode a 32-bit word into up to two micro-ops, none when it is illegal
int decode32(uint32_t inst, Uop out[2]) {
  unsigned opcode = bits(inst, 6, 0);
  unsigned rd = bits(inst, 11, 7);
  unsigned funct3 = bits(inst, 14, 12);
  unsigned rs1 = bits(inst, 19, 15);
  unsigned rs2 = bits(inst, 24, 20);
  unsigned rs3 = bits(inst, 31, 27);
  unsigned funct7 = bits(inst, 31, 25);
  Uop &u = out[0];
  Uop &v = out[1];
  u = Uop();
  v = Uop();
  u.inst = inst;
  v.inst = inst;

  switch (opcode) {
    case OP_LUI:
    case OP_AUIPC:
      u.fu = FU_ALU;
      set_int(u.rd_t, u.rd, rd);
      u.imm = imm_u(inst);
      return 1;

    case OP_JAL:
      u.fu = FU_JAL;
      set_int(u.rd_t, u.rd, rd);
      u.imm = imm_j(inst);
      return 1;

    case OP_JALR:
      if (funct3 != 0) return 0;
      u.fu = FU_JALR;
      set_int(u.rd_t, u.rd, rd);
      set_int(u.rs1_t, u.rs1, rs1);
      u.imm = imm_i(inst);
      return 1;

    case OP_BRANCH:
      if (funct3 == 2 || funct3 == 3) return 0;
      u.fu = FU_BRANCH;
      set_int(u.rs1_t, u.rs1, rs1);
      set_int(u.rs2_t, u.rs2, rs2);
      u.imm = imm_b(inst);
      return 1;

    case OP_LOAD:
      if (funct3 == 7) return 0;
      u.fu = FU_LOAD;
      set_int(u.rd_t, u.rd, rd);
      set_int(u.rs1_t, u.rs1, rs1);
      u.imm = imm_i(inst);
      return 1;

    case OP_LOAD_FP:
      if (funct3 != 2 && funct3 != 3) return 0;
      u.fu = FU_FLOAD;
      set_fp(u.rd_t, u.rd, rd);
      set_int(u.rs1_t, u.rs1, rs1);
      u.imm = imm_i(inst);
      return 1;

    case OP_STORE:
    case OP_STORE_FP:
      if (opcode == OP_STORE ? funct3 > 3 : (funct3 != 2 && funct3 != 3)) return 0;
      u.fu = FU_STA;
      set_int(u.rs1_t, u.rs1, rs1);
      u.imm = imm_s(inst);
      if (opcode == OP_STORE) {
        v.fu = FU_STD;
        set_int(v.rs2_t, v.rs2, rs2);
      } else {
        v.fu = FU_FSTD;
        set_fp(v.rs2_t, v.rs2, rs2);
      }
      return 2;

    case OP_OP_IMM:
      if (funct3 == 1 && bits(inst, 31, 26) != 0) return 0;
      if (funct3 == 5 && bits(inst, 31, 26) != 0 && bits(inst, 31, 26) != 0x10) return 0;
      u.fu = FU_ALU;
      set_int(u.rd_t, u.rd, rd);
      set_int(u.rs1_t, u.rs1, rs1);
      u.imm = imm_i(inst);
      return 1;

    case OP_OP_IMM_32:
      if (funct3 == 0) {
      } else if (funct3 == 1) {
        if (funct7 != 0) return 0;
      } else if (funct3 == 5) {
        if (funct7 != 0 && funct7 != 0x20) return 0;
      } else {
        return 0;
      }
      u.fu = FU_ALU;
      set_int(u.rd_t, u.rd, rd);
      set_int(u.rs1_t, u.rs1, rs1);
      u.imm = imm_i(inst);
      return 1;

    case OP_OP:
    case OP_OP_32: {
      bool word = opcode == OP_OP_32;
      if (funct7 == 1) {
        if (word && funct3 >= 1 && funct3 <= 3) return 0;
        u.fu = funct3 < 4 ? FU_MUL : FU_DIV;
      } else if (funct7 == 0) {
        if (word && funct3 != 0 && funct3 != 1 && funct3 != 5) return 0;
        u.fu = FU_ALU;
      } else if (funct7 == 0x20) {
        if (funct3 != 0 && funct3 != 5) return 0;
        u.fu = FU_ALU;
      } else {
        return 0;
      }
      set_int(u.rd_t, u.rd, rd);
      set_int(u.rs1_t, u.rs1, rs1);
      set_int(u.rs2_t, u.rs2, rs2);
      return 1;
    }

    case OP_AMO: {
      if (funct3 != 2 && funct3 != 3) return 0;
      unsigned funct5 = bits(inst, 31, 27);
      switch (funct5) {
        case 0x02:
          if (rs2 != 0) return 0;
          u.fu = FU_AMO;
          set_int(u.rd_t, u.rd, rd);
          set_int(u.rs1_t, u.rs1, rs1);
          return 1;
        case 0x03: case 0x01: case 0x00: case 0x04: case 0x0c:
        case 0x08: case 0x10: case 0x14: case 0x18: case 0x1c:
          u.fu = FU_AMO;
          set_int(u.rd_t, u.rd, rd);
          set_int(u.rs1_t, u.rs1, rs1);
          v.fu = FU_STD;
          set_int(v.rs2_t, v.rs2, rs2);
          return 2;
        default:
          return 0;
      }
    }

    case OP_MADD:
    case OP_MSUB:
    case OP_NMSUB:
    case OP_NMADD:
      if (bits(inst, 26, 25) > 1 || !rm_ok(inst)) return 0;
      u.fu = FU_FPU;
      set_fp(u.rd_t, u.rd, rd);
      set_fp(u.rs1_t, u.rs1, rs1);
      set_fp(u.rs2_t, u.rs2, rs2);
      set_fp(u.rs3_t, u.rs3, rs3);
      return 1;

    case OP_OP_FP: {
      unsigned fmt = bits(inst, 26, 25);
      unsigned funct5 = bits(inst, 31, 27);
      if (fmt > 1) return 0;
      u.fu = FU_FPU;
      switch (funct5) {
        // FADD, FSUB, FMUL, FDIV
        case 0x00: case 0x01: case 0x02: case 0x03:
          if (!rm_ok(inst)) return 0;
          set_fp(u.rd_t, u.rd, rd);
          set_fp(u.rs1_t, u.rs1, rs1);
          set_fp(u.rs2_t, u.rs2, rs2);
          return 1;
        // FSQRT
        case 0x0b:
          if (rs2 != 0 || !rm_ok(inst)) return 0;
          set_fp(u.rd_t, u.rd, rd);
          set_fp(u.rs1_t, u.rs1, rs1);
          return 1;
        // FSGNJ, FSGNJN, FSGNJX
        case 0x04:
          if (funct3 > 2) return 0;
          set_fp(u.rd_t, u.rd, rd);
          set_fp(u.rs1_t, u.rs1, rs1);
          set_fp(u.rs2_t, u.rs2, rs2);
          return 1;
        // FMIN, FMAX
        case 0x05:
          if (funct3 > 1) return 0;
          set_fp(u.rd_t, u.rd, rd);
          set_fp(u.rs1_t, u.rs1, rs1);
          set_fp(u.rs2_t, u.rs2, rs2);
          return 1;
        // FCVT.S.D and FCVT.D.S
        case 0x08:
          if (rs2 != (fmt == 0 ? 1u : 0u) || !rm_ok(inst)) return 0;
          set_fp(u.rd_t, u.rd, rd);
          set_fp(u.rs1_t, u.rs1, rs1);
          return 1;
        // FEQ, FLT, FLE
        case 0x14:
          if (funct3 > 2) return 0;
          set_int(u.rd_t, u.rd, rd);
          set_fp(u.rs1_t, u.rs1, rs1);
          set_fp(u.rs2_t, u.rs2, rs2);
          return 1;
        // FCVT to an integer
        case 0x18:
          if (rs2 > 3 || !rm_ok(inst)) return 0;
          set_int(u.rd_t, u.rd, rd);
          set_fp(u.rs1_t, u.rs1, rs1);
          return 1;
        // FCVT from an integer
        case 0x1a:
          if (rs2 > 3 || !rm_ok(inst)) return 0;
          set_fp(u.rd_t, u.rd, rd);
          set_int(u.rs1_t, u.rs1, rs1);
          return 1;
        // FMV.X and FCLASS
        case 0x1c:
          if (rs2 != 0 || funct3 > 1) return 0;
          set_int(u.rd_t, u.rd, rd);
          set_fp(u.rs1_t, u.rs1, rs1);
          return 1;
        // FMV from an integer
        case 0x1e:
          if (rs2 != 0 || funct3 != 0) return 0;
          set_fp(u.rd_t, u.rd, rd);
          set_int(u.rs1_t, u.rs1, rs1);
          return 1;
        default:
          return 0;
      }
    }

    case OP_MISC_MEM:
      if (funct3 > 1) return 0;
      u.fu = FU_FENCE;
      u.imm = imm_i(inst);
      return 1;

    case OP_SYSTEM:
      if (funct3 == 0) {
        bool plain = inst == 0x00000073u || inst == 0x00100073u || inst == 0x30200073u ||
                     inst == 0x10200073u || inst == 0x10500073u;
        bool sfence = funct7 == 0x09 && rd == 0;
        if (!plain && !sfence) return 0;
        u.fu = FU_SYSTEM;
        u.imm = imm_i(inst);
        if (sfence) {
          set_int(u.rs1_t, u.rs1, rs1);
          set_int(u.rs2_t, u.rs2, rs2);
        }
        return 1;
      }
      if (funct3 == 4) return 0;
      u.fu = FU_CSR;
      set_int(u.rd_t, u.rd, rd);
      if (funct3 & 4) {
        u.imm = bits(inst, 31, 20) | (rs1 << 12);
      } else {
        u.imm = bits(inst, 31, 20);
        set_int(u.rs1_t, u.rs1, rs1);
      }
      return 1;

    default:
      return 0;
  }
}

const char *const kFuNames[16] = {"alu", "branch", "jal",   "jalr",  "load", "sta",
                                  "std", "mul",    "div",   "amo",   "fpu",  "fload",
                                  "fstd", "csr",   "fence", "system"};

std::string operand(unsigned type, unsigned reg) {
  char text[8];
  if (type == RT_NONE) return reg ? "?" + std::to_string(reg) : "-";
  std::snprintf(text, sizeof text, "%c%u", type == RT_INT ? 'x' : (type == RT_FP ? 'f' : '?'),
                reg);
  return text;
}

}  // namespace

// Pack and unpack at the micro-op field positions
void Uop::pack(uint32_t w[4]) const {
  w[0] = inst;
  w[1] = imm;
  w[2] = (fu & 0xf) | ((rd_t & 3) << 4) | ((rd & 31) << 6) | ((rs1_t & 3) << 11) |
         ((rs1 & 31) << 13) | ((rs2_t & 3) << 18) | ((rs2 & 31) << 20) | ((rs3_t & 3) << 25) |
         ((rs3 & 31) << 27);
  w[3] = (fused ? 1u : 0u) | (crack ? 2u : 0u) | (last ? 4u : 0u) | ((hw_len & 7) << 3) |
         ((pc_off & 15) << 6) | ((exc & 3) << 10) | (exc_hi ? 1u << 12 : 0u);
}

Uop Uop::unpack(const uint32_t w[4]) {
  Uop u;
  u.inst = w[0];
  u.imm = w[1];
  u.fu = bits(w[2], 3, 0);
  u.rd_t = bits(w[2], 5, 4);
  u.rd = bits(w[2], 10, 6);
  u.rs1_t = bits(w[2], 12, 11);
  u.rs1 = bits(w[2], 17, 13);
  u.rs2_t = bits(w[2], 19, 18);
  u.rs2 = bits(w[2], 24, 20);
  u.rs3_t = bits(w[2], 26, 25);
  u.rs3 = bits(w[2], 31, 27);
  u.fused = bit(w[3], 0);
  u.crack = bit(w[3], 1);
  u.last = bit(w[3], 2);
  u.hw_len = bits(w[3], 5, 3);
  u.pc_off = bits(w[3], 9, 6);
  u.exc = bits(w[3], 11, 10);
  u.exc_hi = bit(w[3], 12);
  return u;
}

std::string Uop::str() const {
  char text[200];
  std::snprintf(text, sizeof text,
                "inst=%08x imm=%08x fu=%s rd=%s rs1=%s rs2=%s rs3=%s%s%s%s len=%u off=%u exc=%u%s",
                inst, imm, kFuNames[fu & 15], operand(rd_t, rd).c_str(),
                operand(rs1_t, rs1).c_str(), operand(rs2_t, rs2).c_str(),
                operand(rs3_t, rs3).c_str(), fused ? " fused" : "", crack ? " crack" : "",
                last ? " last" : "", hw_len, pc_off, exc, exc_hi ? " hi" : "");
  return text;
}

bool Uop::operator==(const Uop &other) const {
  uint32_t a[4], b[4];
  pack(a);
  other.pack(b);
  return a[0] == b[0] && a[1] == b[1] && a[2] == b[2] && a[3] == b[3];
}

bool is_rvc(uint32_t raw) { return (raw & 3) != 3; }

bool legal32(uint32_t inst) {
  Uop scratch[2];
  return (inst & 3) == 3 && decode32(inst, scratch) > 0;
}

// RVC expansion to the canonical 32-bit equivalent
uint32_t expand_rvc(uint16_t raw, bool *legal) {
  uint32_t c = raw;
  unsigned quadrant = c & 3;
  unsigned funct3 = bits(c, 15, 13);
  unsigned rd = bits(c, 11, 7);
  unsigned rs2 = bits(c, 6, 2);
  unsigned rdp = bits(c, 4, 2) + 8;
  unsigned rs1p = bits(c, 9, 7) + 8;
  uint32_t imm6 = sext((bit(c, 12) << 5) | bits(c, 6, 2), 6);
  uint32_t uimm6 = (bit(c, 12) << 5) | bits(c, 6, 2);
  uint32_t out = 0;
  bool ok = true;

  // Offsets of the register-based loads and stores
  uint32_t off_w = (bits(c, 12, 10) << 3) | (bit(c, 6) << 2) | (bit(c, 5) << 6);
  uint32_t off_d = (bits(c, 12, 10) << 3) | (bits(c, 6, 5) << 6);

  if (quadrant == 0) {
    switch (funct3) {
      case 0: {
        uint32_t nzuimm = (bits(c, 12, 11) << 4) | (bits(c, 10, 7) << 6) | (bit(c, 6) << 2) |
                          (bit(c, 5) << 3);
        ok = nzuimm != 0;
        out = enc_i(nzuimm, 2, 0, rdp, OP_OP_IMM);
        break;
      }
      case 1: out = enc_i(off_d, rs1p, 3, rdp, OP_LOAD_FP); break;
      case 2: out = enc_i(off_w, rs1p, 2, rdp, OP_LOAD); break;
      case 3: out = enc_i(off_d, rs1p, 3, rdp, OP_LOAD); break;
      case 4: ok = false; break;
      case 5: out = enc_s(off_d, rdp, rs1p, 3, OP_STORE_FP); break;
      case 6: out = enc_s(off_w, rdp, rs1p, 2, OP_STORE); break;
      case 7: out = enc_s(off_d, rdp, rs1p, 3, OP_STORE); break;
    }
  } else if (quadrant == 1) {
    switch (funct3) {
      case 0: out = enc_i(imm6, rd, 0, rd, OP_OP_IMM); break;
      case 1:
        ok = rd != 0;
        out = enc_i(imm6, rd, 0, rd, OP_OP_IMM_32);
        break;
      case 2: out = enc_i(imm6, 0, 0, rd, OP_OP_IMM); break;
      case 3:
        if (rd == 2) {
          uint32_t nzimm = sext((bit(c, 12) << 9) | (bit(c, 6) << 4) | (bit(c, 5) << 6) |
                                    (bits(c, 4, 3) << 7) | (bit(c, 2) << 5),
                                10);
          ok = nzimm != 0;
          out = enc_i(nzimm, 2, 0, 2, OP_OP_IMM);
        } else {
          ok = uimm6 != 0;
          out = enc_u(imm6 << 12, rd, OP_LUI);
        }
        break;
      case 4: {
        unsigned funct2 = bits(c, 11, 10);
        if (funct2 == 0) {
          out = enc_i(uimm6, rs1p, 5, rs1p, OP_OP_IMM);
        } else if (funct2 == 1) {
          out = enc_i(uimm6 | 0x400, rs1p, 5, rs1p, OP_OP_IMM);
        } else if (funct2 == 2) {
          out = enc_i(imm6, rs1p, 7, rs1p, OP_OP_IMM);
        } else {
          unsigned op2 = bits(c, 6, 5);
          if (!bit(c, 12)) {
            static const unsigned funct3s[4] = {0, 4, 6, 7};
            out = enc_r(op2 == 0 ? 0x20 : 0, rdp, rs1p, funct3s[op2], rs1p, OP_OP);
          } else if (op2 < 2) {
            out = enc_r(op2 == 0 ? 0x20 : 0, rdp, rs1p, 0, rs1p, OP_OP_32);
          } else {
            ok = false;
          }
        }
        break;
      }
      case 5: {
        uint32_t offset = sext((bit(c, 12) << 11) | (bit(c, 11) << 4) | (bits(c, 10, 9) << 8) |
                                   (bit(c, 8) << 10) | (bit(c, 7) << 6) | (bit(c, 6) << 7) |
                                   (bits(c, 5, 3) << 1) | (bit(c, 2) << 5),
                               12);
        out = enc_j(offset, 0);
        break;
      }
      case 6:
      case 7: {
        uint32_t offset = sext((bit(c, 12) << 8) | (bits(c, 11, 10) << 3) | (bits(c, 6, 5) << 6) |
                                   (bits(c, 4, 3) << 1) | (bit(c, 2) << 5),
                               9);
        out = enc_b(offset, 0, rs1p, funct3 == 6 ? 0 : 1);
        break;
      }
    }
  } else if (quadrant == 2) {
    uint32_t sp_d = (bit(c, 12) << 5) | (bits(c, 6, 5) << 3) | (bits(c, 4, 2) << 6);
    uint32_t sp_w = (bit(c, 12) << 5) | (bits(c, 6, 4) << 2) | (bits(c, 3, 2) << 6);
    uint32_t ss_d = (bits(c, 12, 10) << 3) | (bits(c, 9, 7) << 6);
    uint32_t ss_w = (bits(c, 12, 9) << 2) | (bits(c, 8, 7) << 6);
    switch (funct3) {
      case 0: out = enc_i(uimm6, rd, 1, rd, OP_OP_IMM); break;
      case 1: out = enc_i(sp_d, 2, 3, rd, OP_LOAD_FP); break;
      case 2:
        ok = rd != 0;
        out = enc_i(sp_w, 2, 2, rd, OP_LOAD);
        break;
      case 3:
        ok = rd != 0;
        out = enc_i(sp_d, 2, 3, rd, OP_LOAD);
        break;
      case 4:
        if (!bit(c, 12)) {
          if (rs2 == 0) {
            ok = rd != 0;
            out = enc_i(0, rd, 0, 0, OP_JALR);
          } else {
            out = enc_r(0, rs2, 0, 0, rd, OP_OP);
          }
        } else if (rs2 == 0) {
          out = rd == 0 ? 0x00100073u : enc_i(0, rd, 0, 1, OP_JALR);
        } else {
          out = enc_r(0, rs2, rd, 0, rd, OP_OP);
        }
        break;
      case 5: out = enc_s(ss_d, rs2, 2, 3, OP_STORE_FP); break;
      case 6: out = enc_s(ss_w, rs2, 2, 2, OP_STORE); break;
      case 7: out = enc_s(ss_d, rs2, 2, 3, OP_STORE); break;
    }
  } else {
    ok = false;
  }

  if (raw == 0) ok = false;
  if (legal) *legal = ok;
  return ok ? out : 0;
}

// One instruction to one or two micro-ops
int decode_inst(uint32_t raw, unsigned pc_off, Uop out[2]) {
  bool compressed = is_rvc(raw);
  unsigned hw_len = compressed ? 1 : 2;
  uint32_t inst = raw;
  bool ok = true;
  if (compressed) {
    raw &= 0xffff;
    inst = expand_rvc(static_cast<uint16_t>(raw), &ok);
  }

  int count = ok ? decode32(inst, out) : 0;
  if (count == 0) {
    out[0] = Uop();
    out[0].inst = raw;
    out[0].exc = EXC_ILLEGAL;
    out[0].hw_len = hw_len;
    out[0].pc_off = pc_off & 15;
    out[0].last = true;
    return 1;
  }

  for (int i = 0; i < count; ++i) {
    out[i].hw_len = hw_len;
    out[i].pc_off = pc_off & 15;
    out[i].last = i == count - 1;
    out[i].crack = i == 1;
  }
  return count;
}

int uop_count(uint32_t raw) {
  Uop scratch[2];
  return decode_inst(raw, 0, scratch);
}

// Expanded word of a legal instruction, or zero
static uint32_t expanded(uint32_t raw, bool *ok) {
  if (!is_rvc(raw)) {
    *ok = legal32(raw);
    return raw;
  }
  return expand_rvc(static_cast<uint16_t>(raw), ok);
}

bool fusible_head(uint32_t raw) {
  bool ok = false;
  uint32_t inst = expanded(raw, &ok);
  unsigned opcode = bits(inst, 6, 0);
  if (!ok || bits(inst, 11, 7) == 0) return false;
  if (is_rvc(raw)) return opcode == OP_LUI;
  return opcode == OP_LUI || opcode == OP_AUIPC;
}

// C.ADDI16SP also expands to ADDI x2, x2, imm but is not one of the fusion partners named
// for a LUI head, so it is told apart on the raw halfword.
bool try_fuse(uint32_t raw_a, uint32_t raw_b, unsigned pc_off_a, Uop *out) {
  if (!fusible_head(raw_a)) return false;
  bool ok_a = false, ok_b = false;
  uint32_t first = expanded(raw_a, &ok_a);
  uint32_t second = expanded(raw_b, &ok_b);
  if (!ok_b) return false;

  unsigned rd = bits(first, 11, 7);
  unsigned opcode_b = bits(second, 6, 0);
  bool same = bits(second, 11, 7) == rd && bits(second, 19, 15) == rd &&
              bits(second, 14, 12) == 0;
  bool lui = bits(first, 6, 0) == OP_LUI;
  bool partner;
  if (lui) {
    bool c_addi = is_rvc(raw_b) && bits(raw_b, 1, 0) == 1 && bits(raw_b, 15, 13) == 0;
    partner = opcode_b == OP_OP_IMM && (!is_rvc(raw_b) || c_addi);
  } else {
    bool c_jalr = is_rvc(raw_b) && bits(raw_b, 1, 0) == 2 && bits(raw_b, 15, 12) == 9;
    partner = opcode_b == OP_JALR && (!is_rvc(raw_b) || c_jalr);
  }
  if (!partner || !same) return false;

  Uop u;
  u.inst = second;
  u.imm = imm_u(first) | bits(second, 31, 20);
  u.fu = lui ? FU_ALU : FU_JALR;
  set_int(u.rd_t, u.rd, rd);
  u.fused = true;
  u.last = true;
  u.hw_len = (is_rvc(raw_a) ? 1 : 2) + (is_rvc(raw_b) ? 1 : 2);
  u.pc_off = pc_off_a & 15;
  *out = u;
  return true;
}

// A fault on the second half of a straddler sits at offset 15 and covers two halfwords.
Uop fault_uop(unsigned exc, bool exc_hi, unsigned pc_off) {
  Uop u;
  u.exc = exc & 3;
  u.exc_hi = exc_hi;
  u.last = true;
  u.hw_len = exc_hi ? 2 : 1;
  u.pc_off = exc_hi ? 15 : (pc_off & 15);
  return u;
}

}  // namespace afref
