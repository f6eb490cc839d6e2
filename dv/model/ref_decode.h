// Reference decoder

#ifndef AFREF_REF_DECODE_H
#define AFREF_REF_DECODE_H

#include <cstdint>
#include <string>

namespace afref {

enum FuClass : unsigned {
  FU_ALU = 0,
  FU_BRANCH = 1,
  FU_JAL = 2,
  FU_JALR = 3,
  FU_LOAD = 4,
  FU_STA = 5,
  FU_STD = 6,
  FU_MUL = 7,
  FU_DIV = 8,
  FU_AMO = 9,
  FU_FPU = 10,
  FU_FLOAD = 11,
  FU_FSTD = 12,
  FU_CSR = 13,
  FU_FENCE = 14,
  FU_SYSTEM = 15
};

enum RegType : unsigned { RT_NONE = 0, RT_INT = 1, RT_FP = 2 };

enum ExcTag : unsigned { EXC_NONE = 0, EXC_ILLEGAL = 1, EXC_PAGE = 2, EXC_ACCESS = 3 };

constexpr unsigned kUopBits = 109;

struct Uop {
  uint32_t inst = 0, imm = 0;
  unsigned fu = 0, rd_t = 0, rd = 0, rs1_t = 0, rs1 = 0, rs2_t = 0, rs2 = 0, rs3_t = 0, rs3 = 0;
  bool fused = false, crack = false, last = false;
  unsigned hw_len = 0, pc_off = 0, exc = 0;
  bool exc_hi = false;

  void pack(uint32_t w[4]) const;
  static Uop unpack(const uint32_t w[4]);
  std::string str() const;
  bool operator==(const Uop &other) const;
  bool operator!=(const Uop &other) const { return !(*this == other); }
};

bool is_rvc(uint32_t raw);
uint32_t expand_rvc(uint16_t raw, bool *legal);
int decode_inst(uint32_t raw, unsigned pc_off, Uop out[2]);
bool fusible_head(uint32_t raw);
bool try_fuse(uint32_t raw_a, uint32_t raw_b, unsigned pc_off_a, Uop *out);
Uop fault_uop(unsigned exc, bool exc_hi, unsigned pc_off);

// Legality of a 32-bit encoding (low two bits 11)
bool legal32(uint32_t inst);

// Micro-ops that predecode counts for the instruction: two for a store, SC or AMO
int uop_count(uint32_t raw);

}  // namespace afref

#endif
