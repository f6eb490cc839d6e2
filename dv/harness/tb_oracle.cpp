// Program loading and the Spike commit-log oracle

#include <cstring>
#include <elf.h>
#include <fstream>
#include <sstream>

#include "tb.h"

uint8_t Memory::read8(uint64_t pa) const {
  auto it = pages.find(pa >> 12);
  return it == pages.end() ? 0 : it->second[pa & 0xfff];
}

void Memory::write8(uint64_t pa, uint8_t value) {
  auto &page = pages[pa >> 12];
  if (page.empty()) page.assign(4096, 0);
  page[pa & 0xfff] = value;
}

uint64_t Memory::read(uint64_t pa, unsigned bytes) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < bytes; i++) value |= uint64_t(read8(pa + i)) << (8 * i);
  return value;
}

void Memory::write(uint64_t pa, uint64_t value, unsigned bytes) {
  for (unsigned i = 0; i < bytes; i++) write8(pa + i, uint8_t(value >> (8 * i)));
}

bool Program::load_elf(const std::string &path, std::string &error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> image((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (image.size() < sizeof(Elf64_Ehdr) || memcmp(image.data(), ELFMAG, SELFMAG) != 0) {
    error = path + " is not an ELF file";
    return false;
  }
  const Elf64_Ehdr *header = reinterpret_cast<const Elf64_Ehdr *>(image.data());
  if (header->e_ident[EI_CLASS] != ELFCLASS64 || header->e_machine != EM_RISCV) {
    error = path + " is not a 64-bit RISC-V ELF file";
    return false;
  }
  entry = header->e_entry;

  // Load segments
  for (unsigned i = 0; i < header->e_phnum; i++) {
    const Elf64_Phdr *ph =
        reinterpret_cast<const Elf64_Phdr *>(image.data() + header->e_phoff + i * header->e_phentsize);
    if (ph->p_type != PT_LOAD || ph->p_filesz == 0) continue;
    Segment segment;
    segment.addr = ph->p_paddr;
    segment.bytes.assign(image.begin() + ph->p_offset, image.begin() + ph->p_offset + ph->p_filesz);
    segments.push_back(segment);
  }

  // Read the symbol table
  for (unsigned i = 0; i < header->e_shnum; i++) {
    const Elf64_Shdr *sh =
        reinterpret_cast<const Elf64_Shdr *>(image.data() + header->e_shoff + i * header->e_shentsize);
    if (sh->sh_type != SHT_SYMTAB) continue;
    const Elf64_Shdr *strtab =
        reinterpret_cast<const Elf64_Shdr *>(image.data() + header->e_shoff + sh->sh_link * header->e_shentsize);
    for (uint64_t off = 0; off + sizeof(Elf64_Sym) <= sh->sh_size; off += sizeof(Elf64_Sym)) {
      const Elf64_Sym *sym = reinterpret_cast<const Elf64_Sym *>(image.data() + sh->sh_offset + off);
      if (sym->st_name == 0) continue;
      symbols[reinterpret_cast<const char *>(image.data() + strtab->sh_offset + sym->st_name)] = sym->st_value;
    }
  }
  if (!symbols.count("tohost")) {
    error = path + " has no tohost symbol";
    return false;
  }
  return true;
}

void Program::load_into(Memory &memory) const {
  for (const auto &segment : segments)
    for (size_t i = 0; i < segment.bytes.size(); i++) memory.write8(segment.addr + i, segment.bytes[i]);
}

static bool parse_hex(const std::string &text, uint64_t &value, unsigned *digits = nullptr) {
  if (text.size() < 3 || text[0] != '0' || text[1] != 'x') return false;
  std::string body = text.substr(2);
  while (!body.empty() && (body.back() == ')' || body.back() == ',')) body.pop_back();
  if (body.empty() || body.size() > 16) return false;
  for (char c : body)
    if (!isxdigit(static_cast<unsigned char>(c))) return false;
  value = std::stoull(body, nullptr, 16);
  if (digits) *digits = unsigned(body.size());
  return true;
}

bool parse_oracle(const std::string &path, const Program &program, std::vector<OracleInst> &stream,
                  std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  const uint64_t tohost = program.symbols.at("tohost");
  bool started = false, finished = false;
  unsigned priv = 3;
  uint64_t mstatus = 0;
  uint64_t fetch_pc = ~0ull;
  uint32_t fetch_raw = 0;
  bool fetch_committed = true;
  std::string line;
  unsigned line_no = 0;

  while (!finished && std::getline(file, line)) {
    line_no++;
    const std::string where = path + ":" + std::to_string(line_no) + ": ";
    size_t colon = line.find(':');
    if (line.compare(0, 5, "core ") != 0 || colon == std::string::npos) {
      if (started) {
        error = where + "unparsed line";
        return false;
      }
      continue;
    }
    std::istringstream in(line.substr(colon + 1));
    std::vector<std::string> tok;
    for (std::string word; in >> word;) tok.push_back(word);
    if (tok.empty() || tok[0] == ">>>>") continue;

    // Instruction fetched (-l line)
    uint64_t value;
    if (parse_hex(tok[0], value)) {
      uint64_t raw;
      if (tok.size() < 2 || !parse_hex(tok[1].substr(1), raw)) {
        error = where + "unparsed fetch line";
        return false;
      }
      fetch_pc = value;
      fetch_raw = uint32_t(raw);
      if ((fetch_raw & 3) != 3) fetch_raw &= 0xffff;
      fetch_committed = false;
      if (value == program.entry) started = true;
      continue;
    }
    if (!started) continue;

    // Exception
    if (tok[0] == "exception") {
      if (tok.size() < 4 || tok[2] != "epc" || !parse_hex(tok[3], value)) {
        error = where + "unparsed exception line";
        return false;
      }
      OracleInst inst;
      inst.pc = value;
      inst.exception = true;
      inst.cause = tok[1].substr(0, tok[1].size() - 1);
      inst.priv = priv;
      inst.flush = FLUSH_TRAP;
      if (!fetch_committed && fetch_pc == value) {
        inst.raw = fetch_raw;
        inst.len = (fetch_raw & 3) == 3 ? 4 : 2;
      } else if (inst.cause == "trap_instruction_page_fault") {
        inst.fetch_exc = 2;
      } else if (inst.cause == "trap_instruction_access_fault") {
        inst.fetch_exc = 3;
      } else {
        error = where + "exception without a fetched instruction";
        return false;
      }
      stream.push_back(inst);
      fetch_committed = true;
      mstatus = (mstatus & ~0x1800ull) | (uint64_t(priv) << 11);
      priv = 3;
      continue;
    }
    if (tok[0] == "tval") {
      if (stream.empty() || !stream.back().exception || tok.size() < 2 || !parse_hex(tok[1], value)) {
        error = where + "unparsed tval line";
        return false;
      }
      OracleInst &inst = stream.back();
      inst.tval = value;
      if (inst.fetch_exc) inst.exc_hi = value != inst.pc;
      continue;
    }

    // Committed instruction
    if (tok[0].size() != 1 || !isdigit(static_cast<unsigned char>(tok[0][0])) || tok.size() < 3 ||
        !parse_hex(tok[1], value)) {
      error = where + "unparsed commit line";
      return false;
    }
    OracleInst inst;
    inst.priv = unsigned(tok[0][0] - '0');
    if (inst.priv != priv) {
      error = where + "privilege " + tok[0] + " differs from the tracked level " + std::to_string(priv);
      return false;
    }
    inst.pc = value;
    uint64_t raw;
    unsigned digits;
    if (!parse_hex(tok[2].substr(1), raw, &digits)) {
      error = where + "unparsed encoding";
      return false;
    }
    inst.raw = uint32_t(raw);
    inst.len = (inst.raw & 3) == 3 ? 4 : 2;
    fetch_committed = true;

    // Flushes by instruction
    const uint32_t r = inst.raw;
    if (r == 0x30200073) {
      priv = unsigned((mstatus >> 11) & 3);
      inst.flush = FLUSH_TRAP;
    } else if (r == 0x10200073) {
      priv = unsigned((mstatus >> 8) & 1);
      inst.flush = FLUSH_TRAP;
    } else if ((r & 0x707f) == 0x100f) {
      inst.flush = FLUSH_FENCEI;
    } else if ((r & 0xfe007fff) == 0x12000073) {
      inst.flush = FLUSH_XLATE;
    }

    // Register, CSR and memory effects
    for (size_t i = 3; i < tok.size(); i++) {
      const std::string &t = tok[i];
      if (t == "mem") {
        uint64_t addr, data;
        unsigned width;
        if (i + 1 >= tok.size() || !parse_hex(tok[i + 1], addr)) {
          error = where + "unparsed memory access";
          return false;
        }
        i++;
        if (i + 1 < tok.size() && parse_hex(tok[i + 1], data, &width)) {
          inst.stores.push_back({addr, data, width / 2});
          if (addr == tohost) finished = true;
          i++;
        }
      } else if (t[0] == 'c' && t.find('_') != std::string::npos && isdigit(static_cast<unsigned char>(t[1]))) {
        unsigned csr = unsigned(std::stoul(t.substr(1, t.find('_') - 1)));
        if (i + 1 >= tok.size() || !parse_hex(tok[i + 1], value)) {
          error = where + "unparsed CSR write";
          return false;
        }
        i++;
        if (csr == 0x300) mstatus = value;
        if (csr == 0x100) mstatus = (mstatus & ~0x100ull) | (value & 0x100);
        if (csr == 0x180) {
          inst.satp_write = true;
          inst.satp = value;
          inst.flush = FLUSH_XLATE;
        }
        if (csr >= 0x3a0 && csr <= 0x3ef) inst.flush = FLUSH_XLATE;
      } else if ((t[0] == 'x' || t[0] == 'f') && t.size() <= 3 && i + 1 < tok.size()) {
        i++;
      }
    }
    stream.push_back(inst);
  }

  if (!finished) {
    error = path + ": no store to tohost";
    return false;
  }

  // Link every item to the next one
  for (size_t i = 0; i < stream.size(); i++) {
    if (i + 1 < stream.size()) {
      stream[i].next_pc = stream[i + 1].pc;
      stream[i].next_priv = stream[i + 1].priv;
    } else {
      stream[i].next_pc = stream[i].pc + stream[i].len;
      stream[i].next_priv = stream[i].priv;
    }
  }
  return true;
}
