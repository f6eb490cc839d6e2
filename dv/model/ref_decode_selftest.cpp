// Reference decoder self-check against the binutils disassembler

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "ref_decode.h"

using afref::Uop;

namespace {

struct Line {
  std::string mnemonic, operands;
  bool unknown = false;
};

// Assemble .insn lines and disassemble them, keyed by address. The object's attributes name
// rv64gc, so that the disassembler takes no other extension.
std::map<uint64_t, Line> disassemble(const std::string &dir, const std::string &name,
                                     const std::vector<std::pair<uint32_t, int>> &words) {
  std::string source = dir + "/" + name + ".s";
  std::string object = dir + "/" + name + ".o";
  std::string listing = dir + "/" + name + ".lst";
  {
    std::ofstream out(source);
    out << "\t.option norelax\n\t.text\n";
    char text[64];
    for (const auto &word : words) {
      std::snprintf(text, sizeof text, "\t.insn %d, 0x%x\n", word.second, word.first);
      out << text;
    }
  }
  std::string command = "riscv64-unknown-elf-as -march=rv64gc -o " + object + " " + source +
                        " && riscv64-unknown-elf-objdump -d -M no-aliases " + object + " > " +
                        listing;
  if (std::system(command.c_str()) != 0) {
    std::fprintf(stderr, "error: assembler or disassembler failed: %s\n", command.c_str());
    std::exit(2);
  }

  std::map<uint64_t, Line> result;
  std::ifstream in(listing);
  std::string text;
  while (std::getline(in, text)) {
    size_t colon = text.find(":\t");
    if (colon == std::string::npos || text.size() < 3 || text[0] != ' ') continue;
    uint64_t address = std::strtoull(text.c_str(), nullptr, 16);
    std::vector<std::string> fields;
    std::stringstream stream(text.substr(colon + 2));
    std::string field;
    while (std::getline(stream, field, '\t')) fields.push_back(field);
    if (fields.size() < 2) continue;
    Line line;
    line.mnemonic = fields[1];
    while (!line.mnemonic.empty() && line.mnemonic.back() == ' ') line.mnemonic.pop_back();
    if (fields.size() > 2) line.operands = fields[2];
    for (const char *marker : {" <", " #"}) {
      size_t comment = line.operands.find(marker);
      if (comment != std::string::npos) line.operands.erase(comment);
    }
    line.unknown = line.mnemonic == ".insn";
    result[address] = line;
  }
  return result;
}

std::vector<std::string> split(const std::string &text) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, ',')) parts.push_back(part);
  return parts;
}

// Turn a PC-relative target into an offset so that both copies compare
std::string relative(const std::string &target, uint64_t address) {
  long long value = static_cast<long long>(std::strtoull(target.c_str(), nullptr, 16));
  return "pc" + std::to_string(value - static_cast<long long>(address));
}

// Rewrite the disassembly of a compressed instruction into that of its base form
std::string base_form(const Line &line, uint64_t address) {
  const std::string &m = line.mnemonic;
  std::vector<std::string> ops = split(line.operands);
  auto join = [](const std::vector<std::string> &parts) {
    std::string text;
    for (size_t i = 0; i < parts.size(); ++i) text += (i ? "," : "") + parts[i];
    return text;
  };
  static const char *const two_operand[] = {"addi", "addiw", "andi", "srli", "srai", "slli",
                                            "sub",  "xor",   "or",   "and",  "subw", "addw",
                                            "add"};
  std::string name = m.substr(0, 2) == "c." ? m.substr(2) : m;
  for (const char *op : two_operand)
    if (name == op && ops.size() == 2) return name + " " + join({ops[0], ops[0], ops[1]});
  if (name == "slli64" || name == "srli64" || name == "srai64")
    return name.substr(0, 4) + " " + join({ops[0], ops[0], "0x0"});
  if (name == "nop") return "addi zero,zero," + (ops.empty() ? std::string("0") : ops[0]);
  if (name == "li") return "addi " + join({ops[0], "zero", ops[1]});
  if (name == "lui") return "lui " + line.operands;
  if (name == "addi16sp") return "addi " + join({"sp", "sp", ops[1]});
  if (name == "addi4spn") return "addi " + join({ops[0], ops[1], ops[2]});
  if (name == "mv") return "add " + join({ops[0], "zero", ops[1]});
  if (name == "j") return "jal zero," + relative(ops[0], address);
  if (name == "jr") return "jalr zero,0(" + ops[0] + ")";
  if (name == "jalr") return "jalr ra,0(" + ops[0] + ")";
  if (name == "beqz") return "beq " + ops[0] + ",zero," + relative(ops[1], address);
  if (name == "bnez") return "bne " + ops[0] + ",zero," + relative(ops[1], address);
  if (name == "ebreak") return "ebreak";
  if (name.size() > 2 && name.substr(name.size() - 2) == "sp") name.resize(name.size() - 2);
  return name + " " + line.operands;
}

std::string plain_form(const Line &line, uint64_t address) {
  const std::string &m = line.mnemonic;
  std::vector<std::string> ops = split(line.operands);
  if (m == "jal") return "jal " + ops[0] + "," + relative(ops[1], address);
  if (m == "beq" || m == "bne")
    return m + " " + ops[0] + "," + ops[1] + "," + relative(ops[2], address);
  return m + (line.operands.empty() ? "" : " " + line.operands);
}

// Known differences between the binutils view and the specification
std::string known_difference(uint32_t raw, bool compressed, const Line &line) {
  if (line.operands.find("unknown") != std::string::npos) return "static rm 5 or 6";
  if (line.mnemonic == "c.unimp") return "all-zero halfword shown as c.unimp";
  if (compressed) {
    unsigned quadrant = raw & 3, funct3 = (raw >> 13) & 7, rd = (raw >> 7) & 31;
    uint32_t imm = ((raw >> 12) & 1) | ((raw >> 2) & 0x1f);
    if (quadrant == 1 && funct3 == 3 && rd == 2 && imm == 0) return "C.ADDI16SP immediate 0";
    return "";
  }
  if (raw == 0x00200073u) return "URET";
  unsigned head = raw >> 20;
  if ((raw & 0x7f) == 0x53 && (head == 0x420 || head == 0xd20 || head == 0xd21))
    return "FCVT.D.S, FCVT.D.W, FCVT.D.WU with static rm other than 0";
  if ((raw & 0x707f) == 0x100f) return "FENCE.I with free fields set";
  if ((raw & 0x707f) == 0x000f) return "FENCE with free fields set";
  return "";
}

uint32_t random_word(std::mt19937 &rng) {
  static const unsigned opcodes[] = {0x03, 0x07, 0x0f, 0x13, 0x17, 0x1b, 0x23, 0x27,
                                     0x2f, 0x33, 0x37, 0x3b, 0x43, 0x47, 0x4b, 0x4f,
                                     0x53, 0x63, 0x67, 0x6f, 0x73};
  uint32_t word = rng();
  unsigned pick = rng() % 100;
  if (pick < 90) word = (word & ~0x7fu) | opcodes[rng() % 21];
  else word |= 3;

  // Bias the fixed fields toward their legal values
  if (rng() % 2) {
    unsigned opcode = word & 0x7f;
    if (opcode == 0x53 || opcode == 0x43 || opcode == 0x47 || opcode == 0x4b || opcode == 0x4f)
      word &= ~(2u << 25);
    if (opcode == 0x53 && rng() % 2) word &= ~(0x1fu << 20);
    if (opcode == 0x33 || opcode == 0x3b || opcode == 0x1b) word &= ~(0x5eu << 25);
    if (opcode == 0x73 && rng() % 4 == 0) word &= 0xfff07fffu;
  }
  return word;
}

// Register operands named in the disassembly, x0 left out
std::vector<std::string> named_registers(const std::string &operands) {
  static const char *const integer[32] = {
      "zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "s0", "s1", "a0",
      "a1",   "a2", "a3", "a4", "a5", "a6", "a7", "s2", "s3", "s4", "s5",
      "s6",   "s7", "s8", "s9", "s10", "s11", "t3", "t4", "t5", "t6"};
  static const char *const floating[32] = {
      "ft0", "ft1", "ft2",  "ft3",  "ft4", "ft5", "ft6",  "ft7",  "fs0",  "fs1", "fa0",
      "fa1", "fa2", "fa3",  "fa4",  "fa5", "fa6", "fa7",  "fs2",  "fs3",  "fs4", "fs5",
      "fs6", "fs7", "fs8",  "fs9",  "fs10", "fs11", "ft8", "ft9", "ft10", "ft11"};
  std::vector<std::string> found;
  std::string token;
  for (size_t i = 0; i <= operands.size(); ++i) {
    char c = i < operands.size() ? operands[i] : ',';
    if (c != ',' && c != '(' && c != ')') {
      token += c;
      continue;
    }
    for (int r = 1; r < 32; ++r)
      if (token == integer[r]) found.push_back("x" + std::to_string(r));
    for (int r = 0; r < 32; ++r)
      if (token == floating[r]) found.push_back("f" + std::to_string(r));
    token.clear();
  }
  std::sort(found.begin(), found.end());
  return found;
}

std::vector<std::string> uop_registers(const Uop *uops, int count) {
  std::vector<std::string> found;
  for (int i = 0; i < count; ++i) {
    const unsigned types[4] = {uops[i].rd_t, uops[i].rs1_t, uops[i].rs2_t, uops[i].rs3_t};
    const unsigned regs[4] = {uops[i].rd, uops[i].rs1, uops[i].rs2, uops[i].rs3};
    for (int k = 0; k < 4; ++k)
      if (types[k]) found.push_back((types[k] == afref::RT_FP ? "f" : "x") + std::to_string(regs[k]));
  }
  std::sort(found.begin(), found.end());
  return found;
}

// Class sequence expected from the mnemonic alone
std::string classes_of(const std::string &mnemonic) {
  auto starts = [&](const char *prefix) { return mnemonic.rfind(prefix, 0) == 0; };
  if (starts("lr.")) return "amo";
  if (starts("sc.") || starts("amo")) return "amo std";
  if (mnemonic == "flw" || mnemonic == "fld") return "fload";
  if (mnemonic == "fsw" || mnemonic == "fsd") return "sta fstd";
  if (starts("fence")) return "fence";
  if (starts("f")) return "fpu";
  if (starts("csr")) return "csr";
  if (mnemonic == "ecall" || mnemonic == "ebreak" || mnemonic == "mret" || mnemonic == "sret" ||
      mnemonic == "wfi" || mnemonic == "sfence.vma")
    return "system";
  if (starts("mul")) return "mul";
  if (starts("div") || starts("rem")) return "div";
  if (mnemonic == "jal") return "jal";
  if (mnemonic == "jalr") return "jalr";
  if (starts("b")) return "branch";
  if (mnemonic == "sb" || mnemonic == "sh" || mnemonic == "sw" || mnemonic == "sd")
    return "sta std";
  if (mnemonic.size() >= 2 && mnemonic[0] == 'l' && mnemonic != "lui") return "load";
  return "alu";
}

std::string uop_classes(const Uop *uops, int count) {
  static const char *const names[16] = {"alu", "branch", "jal",  "jalr", "load",  "sta",
                                        "std", "mul",    "div",  "amo",  "fpu",   "fload",
                                        "fstd", "csr",   "fence", "system"};
  std::string text;
  for (int i = 0; i < count; ++i) text += std::string(i ? " " : "") + names[uops[i].fu];
  return text;
}

}  // namespace

int main(int argc, char **argv) {
  std::string dir = argc > 1 ? argv[1] : "build/decode_tb/selftest";
  std::system(("mkdir -p " + dir).c_str());
  long passed = 0, failed = 0;
  std::map<std::string, long> differences;

  // Sample every halfword and random words
  std::vector<std::pair<uint32_t, int>> words;
  for (uint32_t half = 0; half < 0x10000; ++half)
    if ((half & 3) != 3) words.push_back({half, 2});
  for (uint32_t word : {0x00000073u, 0x00100073u, 0x00200073u, 0x10200073u, 0x30200073u,
                        0x10500073u, 0x12000073u, 0x12a58073u, 0x8330000fu, 0x0ff0000fu,
                        0x0000100fu, 0xc0001073u, 0x1005b52fu, 0x4200f153u})
    words.push_back({word, 4});
  std::mt19937 rng(20251);
  long long_encodings = 0;
  for (int i = 0; i < 200000; ++i) {
    uint32_t word = random_word(rng);

    // Leave out words with the 48-bit and longer length prefix, which .insn 4 refuses
    if ((word & 0x1c) == 0x1c) {
      ++long_encodings;
      continue;
    }
    words.push_back({word, 4});
  }
  std::printf("disassembling %zu encodings\n", words.size());
  std::fflush(stdout);
  std::map<uint64_t, Line> lines = disassemble(dir, "sample", words);

  // Expansions of the halfwords the reference calls legal
  std::vector<std::pair<uint32_t, int>> expansions;
  std::vector<uint64_t> rvc_address;
  uint64_t address = 0;
  std::vector<uint64_t> addresses;
  for (const auto &word : words) {
    addresses.push_back(address);
    address += word.second;
  }
  for (size_t i = 0; i < words.size(); ++i) {
    if (words[i].second != 2) continue;
    bool legal = false;
    uint32_t inst = afref::expand_rvc(static_cast<uint16_t>(words[i].first), &legal);
    if (!legal) continue;
    expansions.push_back({inst, 4});
    rvc_address.push_back(addresses[i]);
  }
  std::map<uint64_t, Line> expanded = disassemble(dir, "expanded", expansions);

  // Compare legality
  int shown = 0;
  for (size_t i = 0; i < words.size(); ++i) {
    uint32_t raw = words[i].first;
    bool compressed = words[i].second == 2;
    auto found = lines.find(addresses[i]);
    if (found == lines.end()) {
      std::printf("FAIL %08x: no disassembly line\n", raw);
      ++failed;
      continue;
    }
    Uop uops[2];
    afref::decode_inst(raw, 0, uops);
    bool legal = uops[0].exc == 0;
    bool theirs = !found->second.unknown;
    if (legal == theirs) {
      ++passed;
      continue;
    }
    std::string reason = known_difference(raw, compressed, found->second);
    if (!reason.empty()) {
      differences[reason + (legal ? " (spec legal, binutils refuses)"
                                  : " (spec illegal, binutils accepts)")]++;
      ++passed;
      continue;
    }
    ++failed;
    if (shown++ < 40)
      std::printf("FAIL %0*x: reference %s, binutils '%s %s'\n", compressed ? 4 : 8, raw,
                  legal ? "legal" : "illegal", found->second.mnemonic.c_str(),
                  found->second.operands.c_str());
  }
  std::printf("legality: %ld checked\n", passed + failed);
  std::fflush(stdout);

  // Compare each expansion with the compressed form
  uint64_t expanded_address = 0;
  shown = 0;
  for (size_t i = 0; i < expansions.size(); ++i, expanded_address += 4) {
    const Line &small = lines[rvc_address[i]];
    auto big = expanded.find(expanded_address);
    if (small.unknown) continue;
    if (big == expanded.end() || big->second.unknown) {
      ++failed;
      if (shown++ < 40) std::printf("FAIL expansion %08x is not disassembled\n", expansions[i].first);
      continue;
    }
    std::string want = base_form(small, rvc_address[i]);
    std::string got = plain_form(big->second, expanded_address);
    if (want == got) {
      ++passed;
    } else {
      ++failed;
      if (shown++ < 40)
        std::printf("FAIL expansion: '%s %s' -> %08x '%s', expected '%s'\n",
                    small.mnemonic.c_str(), small.operands.c_str(), expansions[i].first,
                    got.c_str(), want.c_str());
    }
  }
  std::printf("expansions: %zu compared\n", expansions.size());

  // Compare classes and register operands of every legal 32-bit word and expansion
  long operand_checks = 0;
  shown = 0;
  auto check_operands = [&](uint32_t inst, const Line &line) {
    Uop uops[2];
    int count = afref::decode_inst(inst, 0, uops);
    if (line.unknown || uops[0].exc) return;

    // Binutils names CSRRW x0, cycle, x0 as unimp
    if (inst == 0xc0001073u && line.mnemonic == "unimp") {
      differences["CSRRW x0, cycle, x0 shown as unimp (naming only)"]++;
      return;
    }
    ++operand_checks;
    std::string want_classes = classes_of(line.mnemonic);
    std::string got_classes = uop_classes(uops, count);
    bool same = want_classes == got_classes &&
                named_registers(line.operands) == uop_registers(uops, count);
    if (same) {
      ++passed;
      return;
    }
    ++failed;
    if (shown++ < 40)
      std::printf("FAIL operands %08x '%s %s': %s | %s\n", inst, line.mnemonic.c_str(),
                  line.operands.c_str(), got_classes.c_str(), uops[0].str().c_str());
  };
  for (size_t i = 0; i < words.size(); ++i)
    if (words[i].second == 4) check_operands(words[i].first, lines[addresses[i]]);
  expanded_address = 0;
  for (size_t i = 0; i < expansions.size(); ++i, expanded_address += 4)
    check_operands(expansions[i].first, expanded[expanded_address]);
  std::printf("classes and operands: %ld compared\n", operand_checks);

  std::printf("left out: %ld random words with a longer-encoding length prefix\n", long_encodings);
  std::printf("known differences, not counted as failures:\n");
  for (const auto &entry : differences)
    std::printf("  %-60s %ld\n", entry.first.c_str(), entry.second);
  std::printf("%ld passed, %ld failed\n", passed, failed);
  return failed ? 1 : 0;
}
