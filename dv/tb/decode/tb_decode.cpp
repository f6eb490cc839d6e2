// Decode unit testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vaf_decode.h"
#include "ref_decode.h"
#include "verilated.h"

using afref::Uop;

namespace {

constexpr int kLanes = 8;
constexpr unsigned kUopBits = 109;
constexpr uint64_t kPcMask = (1ull << 39) - 1;
constexpr int kWatchdog = 2000;

struct Group {
  int count = 0;
  uint32_t inst[kLanes] = {};
  unsigned pc_off[kLanes] = {};
  bool cross[kLanes] = {};
  unsigned fault[kLanes] = {};
  bool fault_hi[kLanes] = {};
  unsigned ftq_idx = 0;
  uint64_t pc = 0;
  bool done = true, entry_done = true, first = false;
  unsigned way = 0;
  std::string phase;
};

struct Expected {
  std::vector<Uop> uops;
  Group group;
};

// Expected micro-ops of a group: faults, fusion of adjacent lanes, then plain decode
Expected expect(const Group &group) {
  Expected result;
  result.group = group;
  int lane = 0;
  while (lane < group.count) {
    if (group.fault[lane]) {
      result.uops.push_back(
          afref::fault_uop(group.fault[lane], group.fault_hi[lane], group.pc_off[lane]));
      ++lane;
      continue;
    }
    Uop fused;
    int next = lane + 1;
    if (next < group.count && !group.cross[lane] && !group.cross[next] && !group.fault[next] &&
        afref::try_fuse(group.inst[lane], group.inst[next], group.pc_off[lane], &fused)) {
      result.uops.push_back(fused);
      lane += 2;
      continue;
    }
    Uop uops[2];
    int count = afref::decode_inst(group.inst[lane], group.pc_off[lane], uops);
    for (int i = 0; i < count; ++i) result.uops.push_back(uops[i]);
    ++lane;
  }
  return result;
}

// Bit access on Verilator's word arrays
void put_bits(uint32_t *words, unsigned lsb, unsigned width, uint32_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned position = lsb + i;
    uint32_t mask = 1u << (position % 32);
    if ((value >> i) & 1) words[position / 32] |= mask;
    else words[position / 32] &= ~mask;
  }
}

uint32_t get_bits(const uint32_t *words, unsigned lsb, unsigned width) {
  uint32_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned position = lsb + i;
    value |= ((words[position / 32] >> (position % 32)) & 1u) << i;
  }
  return value;
}

std::string hex_inst(uint32_t raw) {
  char text[16];
  if (afref::is_rvc(raw)) std::snprintf(text, sizeof text, "%04x", raw & 0xffff);
  else std::snprintf(text, sizeof text, "%08x", raw);
  return text;
}

std::string describe(const Group &group) {
  std::string text = "phase " + group.phase + ", ftq " + std::to_string(group.ftq_idx) + ", lanes:";
  for (int lane = 0; lane < group.count; ++lane) {
    text += " [" + std::to_string(lane) + "] " + hex_inst(group.inst[lane]) + "@" +
            std::to_string(group.pc_off[lane]);
    if (group.cross[lane]) text += " cross";
    if (group.fault[lane])
      text += " fault" + std::to_string(group.fault[lane]) + (group.fault_hi[lane] ? "hi" : "");
  }
  if (group.count == 0) text += " none";
  return text;
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    top_ = std::make_unique<Vaf_decode>(context_.get());
    cases_ = std::fopen("build/decode_tb/mismatches.txt", "w");
  }

  ~Bench() {
    top_->final();
#if VM_COVERAGE
    context_->coveragep()->write("build/decode_tb/coverage.dat");
#endif
    if (cases_) std::fclose(cases_);
  }

  std::mt19937 &rng() { return rng_; }
  long passed() const { return passed_; }
  long failed() const { return failed_; }
  unsigned next_ftq() { return ftq_next_++ & 63; }
  void set_ready_percent(int percent) { ready_percent_ = percent; }
  void set_valid_percent(int percent) { valid_percent_ = percent; }
  void set_phase(const std::string &phase) { phase_ = phase; }
  uint64_t cycles() const { return cycle_; }
  long first_cycle_accepts() const { return first_cycle_accepts_; }

  void send(Group group) {
    group.phase = phase_;

    // Refuse a group that predecode could not form
    int uops = 0;
    for (int lane = 0; lane < group.count; ++lane)
      uops += group.fault[lane] ? 1 : afref::uop_count(group.inst[lane]);
    if (uops > kLanes) {
      std::printf("error: testbench built a group of %d micro-ops: %s\n", uops,
                  describe(group).c_str());
      std::exit(2);
    }
    stimulus_.push_back(group);
  }

  void fail(const std::string &message) {
    ++failed_;
    if (failed_ <= 40) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle_, message.c_str());
  }

  // Hold reset for a number of cycles
  void reset(int length) {
    for (int i = 0; i < length; ++i) {
      cycle(false, false, 0, i == 0);
    }
    stimulus_.clear();
    expected_.clear();
    stalled_ = 0;
  }

  // Run until every sent group has come out
  void drain(uint64_t limit = 2000000) {
    uint64_t start = cycle_;
    while ((!stimulus_.empty() || !expected_.empty() || presented_) && cycle_ - start < limit) {
      step();
      if (watchdog_tripped_) return;
    }
    if (!stimulus_.empty() || !expected_.empty()) fail("groups left over after the drain limit");
  }

  void step(bool restart = false, bool override_valid = false, unsigned override_idx = 0) {
    cycle(true, restart, override_valid, false, override_idx);
  }

  bool watchdog_tripped() const { return watchdog_tripped_; }

  // Entries older or equal to the index survive an override
  static bool younger(unsigned entry, unsigned index) {
    unsigned distance = (entry - index) & 63;
    return distance >= 1 && distance < 32;
  }

  // Predecode drops its queued work on an override, apart from a group already presented
  void drop_unpresented() {
    if (stimulus_.empty()) return;
    Group front = stimulus_.front();
    stimulus_.clear();
    if (presented_) stimulus_.push_back(front);
  }

  std::vector<unsigned> in_flight_entries() const {
    std::vector<unsigned> entries;
    for (const auto &item : expected_) entries.push_back(item.group.ftq_idx);
    if (presented_ && !stimulus_.empty()) entries.push_back(stimulus_.front().ftq_idx);
    return entries;
  }

 private:
  void drive_group(const Group *group) {
    // Lanes past the group carry noise, which decode must ignore
    uint32_t inst[kLanes];
    for (int lane = 0; lane < kLanes; ++lane) inst[lane] = rng_();
    uint32_t pc_off = rng_(), fault = rng_() & 0xffff, valid = 0, cross = rng_() & 0xff;
    uint32_t fault_hi = rng_() & 0xff;
    if (group) {
      uint32_t used = (1u << group->count) - 1;
      pc_off &= ~((1ull << (4 * group->count)) - 1);
      fault &= ~((1u << (2 * group->count)) - 1);
      cross &= ~used;
      fault_hi &= ~used;
      for (int lane = 0; lane < group->count; ++lane) {
        // Fill the upper half of a 16-bit lane with noise, since only bits 15:0 carry it
        inst[lane] = group->inst[lane];
        if (afref::is_rvc(inst[lane])) inst[lane] = (rng_() << 16) | (inst[lane] & 0xffff);
        pc_off |= (group->pc_off[lane] & 15) << (4 * lane);
        fault |= (group->fault[lane] & 3) << (2 * lane);
        valid |= 1u << lane;
        if (group->cross[lane]) cross |= 1u << lane;
        if (group->fault_hi[lane]) fault_hi |= 1u << lane;
      }
    }
    top_->pd_dec_valid = group != nullptr;
    top_->pd_dec_inst_valid = valid;
    for (int lane = 0; lane < kLanes; ++lane) top_->pd_dec_inst[lane] = inst[lane];
    top_->pd_dec_pc_off = pc_off;
    top_->pd_dec_cross = cross;
    top_->pd_dec_fault = fault;
    top_->pd_dec_fault_hi = fault_hi;
    top_->pd_dec_ftq_idx = group ? group->ftq_idx : 0;
    top_->pd_dec_pc = group ? (group->pc & kPcMask) : 0;
    top_->pd_dec_done = group ? group->done : 0;
    top_->pd_dec_entry_done = group ? group->entry_done : 0;
    top_->pd_dec_way = group ? group->way : 0;
    top_->pd_dec_first = group ? group->first : 0;
  }

  void compare(const Expected &want) {
    std::vector<Uop> seen;
    unsigned valid = top_->dec_uq_uop_valid;
    uint32_t words[28];
    for (int i = 0; i < 28; ++i) words[i] = top_->dec_uq_uop[i];
    int count = 0;
    while (count < kLanes && ((valid >> count) & 1)) ++count;
    for (int lane = 0; lane < count; ++lane) {
      uint32_t packed[4];
      for (int k = 0; k < 4; ++k) {
        unsigned width = k == 3 ? kUopBits - 96 : 32;
        packed[k] = get_bits(words, lane * kUopBits + 32 * k, width);
      }
      seen.push_back(Uop::unpack(packed));
    }

    const Group &group = want.group;
    std::string problem;
    if (valid != (1u << count) - 1) problem = "uop_valid not contiguous";
    else if (seen.size() != want.uops.size()) problem = "micro-op count";
    else {
      for (size_t i = 0; i < seen.size(); ++i)
        if (seen[i] != want.uops[i]) {
          problem = "micro-op " + std::to_string(i);
          break;
        }
    }
    if (problem.empty()) {
      if (top_->dec_uq_ftq_idx != group.ftq_idx) problem = "ftq_idx";
      else if (top_->dec_uq_pc != (group.pc & kPcMask)) problem = "pc";
      else if (top_->dec_uq_done != group.done) problem = "done";
      else if (top_->dec_uq_entry_done != group.entry_done) problem = "entry_done";
      else if (top_->dec_uq_way != group.way) problem = "way";
      else if (top_->dec_uq_first != group.first) problem = "first";
    }
    uops_ += seen.size();
    if (problem.empty()) {
      ++passed_;
      return;
    }

    ++failed_;
    std::string text = "mismatch (" + problem + "), " + describe(group) + "\n";
    for (size_t i = 0; i < want.uops.size() || i < seen.size(); ++i) {
      text += "  expected " + (i < want.uops.size() ? want.uops[i].str() : std::string("none")) + "\n";
      text += "  seen     " + (i < seen.size() ? seen[i].str() : std::string("none")) + "\n";
    }
    if (failed_ <= 40) std::printf("FAIL cycle %llu: %s", (unsigned long long)cycle_, text.c_str());
    if (cases_ && failed_ <= 2000) std::fprintf(cases_, "%s", text.c_str());
  }

  void cycle(bool running, bool restart, bool override_valid, bool first_reset_cycle,
             unsigned override_idx = 0) {
    // Present a group or idle
    const Group *group = nullptr;
    if (running && !stimulus_.empty()) {
      if (!presented_ && static_cast<int>(rng_() % 100) < valid_percent_) presented_ = true;
      if (presented_) group = &stimulus_.front();
    } else if (!running && first_reset_cycle && !stimulus_.empty()) {
      group = &stimulus_.front();
    }
    drive_group(group);
    top_->rst_n = running;
    top_->rs_valid = restart;
    top_->bpu_ovr_valid = override_valid;
    top_->bpu_ovr_idx = override_idx;
    bool ready = running ? static_cast<int>(rng_() % 100) < ready_percent_
                         : (first_reset_cycle && (rng_() & 1));
    top_->uq_dec_ready = ready;

    top_->clk = 0;
    top_->eval();

    // Sample handshakes ahead of the edge
    bool accept = running && group && top_->dec_pd_ready;
    bool fire = running && top_->dec_uq_valid && ready;
    if (!running && !first_reset_cycle) {
      if (top_->dec_pd_ready) fail("dec_pd_ready high in reset");
      if (top_->dec_uq_valid) fail("dec_uq_valid high in reset");
    }

    if (accept) {
      if (since_reset_ == 0) ++first_cycle_accepts_;
      expected_.push_back(expect(*group));
      stimulus_.pop_front();
      presented_ = false;
    }
    if (fire) {
      if (expected_.empty()) {
        std::string text = "unexpected group out, ftq " + std::to_string(top_->dec_uq_ftq_idx) +
                           ", uop_valid " + std::to_string(top_->dec_uq_uop_valid);
        fail(text);
      } else {
        compare(expected_.front());
        expected_.pop_front();
      }
      stalled_ = 0;
    } else if (!expected_.empty() || presented_) {
      if (++stalled_ > kWatchdog && !watchdog_tripped_) {
        watchdog_tripped_ = true;
        fail("watchdog: no group out for " + std::to_string(kWatchdog) + " cycles, " +
             std::to_string(expected_.size()) + " in flight");
      }
    }

    // Drop discarded work at the end of the cycle
    if (restart) {
      expected_.clear();
      stimulus_.clear();
      presented_ = false;
      stalled_ = 0;
    }
    if (override_valid) {
      std::deque<Expected> kept;
      for (auto &item : expected_)
        if (!younger(item.group.ftq_idx, override_idx)) kept.push_back(item);
      expected_.swap(kept);
      std::deque<Group> survivors;
      for (auto &item : stimulus_)
        if (!younger(item.ftq_idx, override_idx)) survivors.push_back(item);
      if (presented_ && (stimulus_.empty() || younger(stimulus_.front().ftq_idx, override_idx)))
        presented_ = false;
      stimulus_.swap(survivors);
    }

    since_reset_ = running ? since_reset_ + 1 : 0;
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    context_->timeInc(1);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vaf_decode> top_;
  std::mt19937 rng_;
  std::deque<Group> stimulus_;
  std::deque<Expected> expected_;
  bool presented_ = false;
  int ready_percent_ = 100, valid_percent_ = 100;
  long passed_ = 0, failed_ = 0, uops_ = 0;
  int stalled_ = 0;
  bool watchdog_tripped_ = false;
  uint64_t cycle_ = 0, since_reset_ = 0;
  long first_cycle_accepts_ = 0;
  unsigned ftq_next_ = 0;
  std::string phase_;
  FILE *cases_ = nullptr;
};

}  // namespace

namespace {

// Instruction generators
uint32_t random_rvc(std::mt19937 &rng) {
  uint32_t half = rng() & 0xffff;
  if ((half & 3) == 3) half &= ~1u;
  return half;
}

uint32_t random_word(std::mt19937 &rng) {
  static const unsigned opcodes[] = {0x03, 0x07, 0x0f, 0x13, 0x17, 0x1b, 0x23, 0x27,
                                     0x2f, 0x33, 0x37, 0x3b, 0x43, 0x47, 0x4b, 0x4f,
                                     0x53, 0x63, 0x67, 0x6f, 0x73};
  static const unsigned fp_funct5[] = {0x00, 0x01, 0x02, 0x03, 0x0b, 0x04, 0x05,
                                       0x08, 0x14, 0x18, 0x1a, 0x1c, 0x1e};
  static const unsigned amo_funct5[] = {0x02, 0x03, 0x01, 0x00, 0x04, 0x0c,
                                        0x08, 0x10, 0x14, 0x18, 0x1c};
  static const uint32_t system_words[] = {0x00000073u, 0x00100073u, 0x30200073u, 0x10200073u,
                                          0x10500073u};
  uint32_t word = rng();
  if (rng() % 100 >= 90) return word | 3;
  unsigned opcode = opcodes[rng() % 21];
  word = (word & ~0x7fu) | opcode;
  if (rng() % 100 >= 85) return word;

  // Pull fixed fields toward legal values
  auto set = [&word](unsigned high, unsigned low, uint32_t value) {
    uint32_t mask = ((high - low == 31) ? 0xffffffffu : ((1u << (high - low + 1)) - 1)) << low;
    word = (word & ~mask) | ((value << low) & mask);
  };
  unsigned funct3 = (word >> 12) & 7;
  switch (opcode) {
    case 0x03: if (funct3 == 7) set(14, 12, rng() % 7); break;
    case 0x07: case 0x27: set(14, 12, 2 + rng() % 2); break;
    case 0x23: set(14, 12, rng() % 4); break;
    case 0x0f: set(14, 12, rng() % 2); break;
    case 0x63: if (funct3 == 2 || funct3 == 3) set(14, 12, funct3 + 2); break;
    case 0x67: set(14, 12, 0); break;
    case 0x13: if (funct3 == 1 || funct3 == 5) set(31, 26, rng() % 2 ? 0 : 0x10 * (funct3 == 5)); break;
    case 0x1b:
      if (funct3 != 0 && funct3 != 1 && funct3 != 5) set(14, 12, 0);
      set(31, 25, (word >> 12 & 7) == 5 && rng() % 2 ? 0x20 : 0);
      break;
    case 0x33: case 0x3b: set(31, 25, rng() % 3 == 0 ? 1 : (rng() % 4 == 0 ? 0x20 : 0)); break;
    case 0x2f:
      set(14, 12, 2 + rng() % 2);
      set(31, 27, amo_funct5[rng() % 11]);
      if ((word >> 27) == 2) set(24, 20, 0);
      break;
    case 0x43: case 0x47: case 0x4b: case 0x4f:
      set(26, 25, rng() % 2);
      if (funct3 == 5 || funct3 == 6) set(14, 12, 7);
      break;
    case 0x53: {
      unsigned funct5 = fp_funct5[rng() % 13];
      set(31, 27, funct5);
      set(26, 25, rng() % 2);
      if (funct5 == 0x0b || funct5 == 0x1c || funct5 == 0x1e) set(24, 20, 0);
      if (funct5 == 0x08) set(24, 20, ((word >> 25) & 1) ? 0 : 1);
      if (funct5 == 0x18 || funct5 == 0x1a) set(24, 20, rng() % 4);
      if (funct5 == 0x04 || funct5 == 0x14) set(14, 12, rng() % 3);
      if (funct5 == 0x05 || funct5 == 0x1c) set(14, 12, rng() % 2);
      if (funct5 == 0x1e) set(14, 12, 0);
      if (((word >> 12) & 7) == 5 || ((word >> 12) & 7) == 6) set(14, 12, 7);
      break;
    }
    case 0x73:
      if (funct3 == 4) set(14, 12, 1 + rng() % 3);
      if (funct3 == 0) word = rng() % 3 ? system_words[rng() % 5] : ((word & 0x01ff8000u) | 0x12000073u);
      break;
    default: break;
  }
  return word;
}

uint32_t random_inst(std::mt19937 &rng) { return rng() % 2 ? random_rvc(rng) : random_word(rng); }

// Encoders for directed cases
uint32_t lui(unsigned rd, uint32_t imm20) { return (imm20 << 12) | (rd << 7) | 0x37; }
uint32_t auipc(unsigned rd, uint32_t imm20) { return (imm20 << 12) | (rd << 7) | 0x17; }
uint32_t itype(unsigned opcode, unsigned funct3, unsigned rd, unsigned rs1, uint32_t imm) {
  return ((imm & 0xfff) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}
uint32_t addi(unsigned rd, unsigned rs1, uint32_t imm) { return itype(0x13, 0, rd, rs1, imm); }
uint32_t jalr(unsigned rd, unsigned rs1, uint32_t imm) { return itype(0x67, 0, rd, rs1, imm); }
uint32_t c_lui(unsigned rd, unsigned imm6) {
  return 0x6001 | (((imm6 >> 5) & 1) << 12) | (rd << 7) | ((imm6 & 31) << 2);
}
uint32_t c_addi(unsigned rd, unsigned imm6) {
  return 0x0001 | (((imm6 >> 5) & 1) << 12) | (rd << 7) | ((imm6 & 31) << 2);
}
uint32_t c_li(unsigned rd, unsigned imm6) { return c_addi(rd, imm6) | 0x4000; }
uint32_t c_jalr(unsigned rs1) { return 0x9002 | (rs1 << 7); }
uint32_t c_jr(unsigned rs1) { return 0x8002 | (rs1 << 7); }
uint32_t c_mv(unsigned rd, unsigned rs2) { return 0x8002 | (rd << 7) | (rs2 << 2); }

// Offsets laid from a start, with a 32-bit instruction at 15 crossing the block end
Group make_group(const std::vector<uint32_t> &insts, unsigned start, unsigned entry) {
  Group group;
  unsigned offset = start;
  for (uint32_t raw : insts) {
    group.inst[group.count] = raw;
    group.pc_off[group.count] = offset & 15;
    group.cross[group.count] = offset == 15 && !afref::is_rvc(raw);
    offset += afref::is_rvc(raw) ? 1 : 2;
    ++group.count;
  }
  group.ftq_idx = entry;
  group.pc = 0x1000000000ull + entry * 64 + start * 2;
  return group;
}

// Split one access into groups as predecode does, then send them
class Stream {
 public:
  explicit Stream(Bench &bench) : bench_(bench) {}

  void mark_first() { first_ = true; }

  void send(const std::vector<uint32_t> &stream, bool random_range) {
    std::mt19937 &rng = bench_.rng();
    size_t position = 0;
    while (position < stream.size()) {
      unsigned entry = bench_.next_ftq();
      unsigned start = random_range && rng() % 4 == 0 ? rng() % 16 : 0;
      unsigned end = random_range && rng() % 3 == 0 ? start + rng() % (16 - start) : 15;
      uint64_t block = (static_cast<uint64_t>(rng()) << 6) & kPcMask & ~63ull;

      std::vector<uint32_t> body;
      unsigned offset = start;
      while (position < stream.size() && offset <= end) {
        body.push_back(stream[position]);
        offset += afref::is_rvc(stream[position]) ? 1 : 2;
        ++position;
      }
      bool straddle = offset == 17;
      uint32_t straddler = straddle ? body.back() : 0;
      if (straddle) body.pop_back();
      bool empty_tail = !straddle && end == 15 && rng() % 4 == 0;

      std::vector<Group> groups = split(body, start);
      if (groups.empty()) groups.push_back(Group());
      for (auto &group : groups) {
        group.ftq_idx = entry;
        group.pc = block | (start << 1);
        group.way = rng() & 7;
        group.first = first_;
        group.done = false;
        group.entry_done = false;
      }
      groups.back().done = true;
      groups.back().entry_done = !straddle && !empty_tail;
      if (straddle) {
        Group tail = make_group({straddler}, 15, entry);
        groups.push_back(tail);
      } else if (empty_tail) {
        groups.push_back(Group());
      }
      for (size_t i = groups.size() - (straddle || empty_tail ? 1 : 0); i < groups.size(); ++i) {
        groups[i].ftq_idx = entry;
        groups[i].pc = (block + 64) & kPcMask;
        groups[i].way = rng() & 7;
        groups[i].first = first_;
        groups[i].done = true;
        groups[i].entry_done = true;
      }
      for (const auto &group : groups) bench_.send(group);
      first_ = false;
    }
  }

 private:
  std::vector<Group> split(const std::vector<uint32_t> &body, unsigned start) {
    std::vector<Group> groups;
    size_t i = 0;
    unsigned offset = start;
    while (i < body.size()) {
      std::vector<uint32_t> lanes;
      int uops = 0;
      while (i < body.size() && lanes.size() < kLanes &&
             uops + afref::uop_count(body[i]) <= kLanes) {
        uops += afref::uop_count(body[i]);
        lanes.push_back(body[i++]);
      }

      // Hold a fusion head whose partner would start the next group
      Uop scratch;
      if (i < body.size() && lanes.size() > 1 && afref::fusible_head(lanes.back()) &&
          afref::try_fuse(lanes.back(), body[i], 0, &scratch)) {
        lanes.pop_back();
        --i;
      }
      groups.push_back(make_group(lanes, offset, 0));
      for (uint32_t raw : lanes) offset += afref::is_rvc(raw) ? 1 : 2;
    }
    return groups;
  }

  Bench &bench_;
  bool first_ = false;
};

void report(Bench &bench, const char *phase) {
  std::printf("%-10s done at cycle %llu, %ld passed, %ld failed so far\n", phase,
              (unsigned long long)bench.cycles(), bench.passed(), bench.failed());
  std::fflush(stdout);
}

// Send directed groups of a fixed shape: fillers, the case at a lane, fillers
void send_at_lanes(Bench &bench, const std::vector<uint32_t> &core) {
  std::mt19937 &rng = bench.rng();
  unsigned core_hw = 0;
  for (uint32_t raw : core) core_hw += afref::is_rvc(raw) ? 1 : 2;
  for (int lane = 0; lane + static_cast<int>(core.size()) <= kLanes; ++lane) {
    std::vector<uint32_t> insts;
    for (int i = 0; i < lane; ++i) insts.push_back(c_mv(8 + rng() % 8, 9 + rng() % 20));
    for (uint32_t raw : core) insts.push_back(raw);
    unsigned used = lane + core_hw;
    while (static_cast<int>(insts.size()) < kLanes && used < 16 && rng() % 4) {
      insts.push_back(c_mv(8 + rng() % 8, 9 + rng() % 20));
      ++used;
    }
    if (lane + core_hw > 17) continue;
    Group group = make_group(insts, 0, bench.next_ftq());
    group.way = rng() & 7;
    bench.send(group);
  }
}

}  // namespace

int main(int argc, char **argv) {
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = std::strtoul(argv[i] + 6, nullptr, 0);
  std::system("mkdir -p build/decode_tb");
  Bench bench(seed);
  std::mt19937 &rng = bench.rng();
  Stream stream(bench);
  std::printf("decode test, seed %u\n", seed);

  // Reset, then a group in the first cycle after reset
  bench.set_phase("first");
  bench.reset(5);
  stream.mark_first();
  stream.send({lui(5, 0x12345), addi(5, 5, 0x678), 0x00a5a023u, 0x4501u}, false);
  bench.drain();
  report(bench, "first");

  // Every halfword encoding
  bench.set_phase("rvc_all");
  bench.set_ready_percent(70);
  bench.set_valid_percent(90);
  {
    std::vector<uint32_t> all;
    for (uint32_t half = 0; half < 0x10000; ++half)
      if ((half & 3) != 3) all.push_back(half);
    stream.send(all, true);
    bench.drain();
  }
  report(bench, "rvc_all");

  // Random words on fixed seeds, with three backpressure levels
  bench.set_phase("random");
  const int ready_levels[3] = {100, 50, 10};
  for (int round = 0; round < 3 && !bench.watchdog_tripped(); ++round) {
    bench.set_ready_percent(ready_levels[round]);
    bench.set_valid_percent(round == 0 ? 100 : 80);
    std::vector<uint32_t> words;
    for (int i = 0; i < 60000; ++i) words.push_back(random_inst(rng));
    stream.send(words, true);
    bench.drain();
  }
  report(bench, "random");

  // Fusion, each case at every lane
  bench.set_phase("fusion");
  bench.set_ready_percent(60);
  {
    const std::vector<std::vector<uint32_t>> cases = {
        {lui(5, 0x12345), addi(5, 5, 0x678)},
        {lui(7, 0xfffff), addi(7, 7, 0x800)},
        {c_lui(9, 0x1f), addi(9, 9, 0xfff)},
        {lui(10, 0x80000), c_addi(10, 5)},
        {c_lui(11, 0x21), c_addi(11, 0x3d)},
        {c_lui(12, 1), c_addi(12, 0)},
        {auipc(1, 0x00010), jalr(1, 1, 16)},
        {auipc(1, 0xfffff), c_jalr(1)},
        {auipc(6, 0x7ffff), jalr(6, 6, 0xff8)},
        {lui(5, 1), addi(6, 5, 1)},
        {lui(5, 1), addi(5, 6, 1)},
        {lui(0, 1), addi(0, 0, 1)},
        {c_lui(0, 3), c_addi(0, 1)},
        {auipc(0, 1), jalr(0, 0, 0)},
        {auipc(1, 1), jalr(0, 1, 0)},
        {auipc(1, 1), jalr(1, 2, 0)},
        {auipc(5, 1), c_jr(5)},
        {auipc(5, 1), c_jalr(5)},
        {lui(5, 1), itype(0x1b, 0, 5, 5, 1)},
        {lui(2, 1), 0x6141u},
        {lui(5, 1), c_li(5, 1)},
        {auipc(5, 1), addi(5, 5, 1)},
        {lui(5, 1), jalr(5, 5, 0)},
        {auipc(5, 1), itype(0x67, 1, 5, 5, 0)},
        {c_lui(5, 0), c_addi(5, 1)},
        {lui(5, 1), lui(5, 2), addi(5, 5, 3)},
        {lui(5, 1), addi(5, 5, 3), addi(5, 5, 4)},
        {auipc(1, 2), auipc(1, 3), jalr(1, 1, 4)},
        {lui(5, 1), addi(5, 5, 1), auipc(6, 2), jalr(6, 6, 2)},
    };
    for (const auto &core : cases) send_at_lanes(bench, core);

    // Compaction: groups of eight with several pairs
    for (int i = 0; i < 400; ++i) {
      std::vector<uint32_t> insts;
      unsigned used = 0;
      int uops = 0;
      while (insts.size() < kLanes && used < 15 && uops < kLanes) {
        unsigned rd = 8 + rng() % 8;
        uint32_t pick = rng() % 4;
        if (pick == 0 && insts.size() + 2 <= kLanes && used + 2 <= 16 && uops + 2 <= kLanes) {
          insts.push_back(c_lui(rd, 1 + rng() % 31));
          insts.push_back(c_addi(rd, rng() & 63));
          used += 2;
          uops += 2;
        } else if (pick == 1 && uops + 2 <= kLanes) {
          insts.push_back(0xc000u | (rng() & 0x1ffcu));
          used += 1;
          uops += 2;
        } else {
          insts.push_back(c_mv(rd, 1 + rng() % 31));
          used += 1;
          ++uops;
        }
      }
      Group group = make_group(insts, 16 - used > 0 ? rng() % (17 - used) : 0, bench.next_ftq());
      bench.send(group);
    }

    // A partner that crosses the block end, and a fault beside a pair
    Group cross_a = make_group({lui(5, 1), addi(5, 5, 1)}, 13, bench.next_ftq());
    Group cross_b = make_group({c_lui(9, 2), addi(9, 9, 1)}, 14, bench.next_ftq());
    Group cross_c = make_group({auipc(1, 2), jalr(1, 1, 8)}, 13, bench.next_ftq());
    bench.send(cross_a);
    bench.send(cross_b);
    bench.send(cross_c);
    for (int lane = 0; lane < 2; ++lane) {
      Group faulted = make_group({lui(5, 1), addi(5, 5, 1), c_mv(8, 9)}, 0, bench.next_ftq());
      faulted.fault[lane] = 2 + (rng() & 1);
      bench.send(faulted);
    }
    bench.drain();
  }
  report(bench, "fusion");

  // Cracking: stores, SC, AMO and LR in groups of up to eight micro-ops
  bench.set_phase("crack");
  bench.set_ready_percent(50);
  {
    std::vector<uint32_t> memory;
    static const unsigned amo_funct5[] = {0x02, 0x03, 0x01, 0x00, 0x04, 0x0c,
                                          0x08, 0x10, 0x14, 0x18, 0x1c};
    for (int i = 0; i < 20000; ++i) {
      uint32_t word = rng();
      switch (rng() % 8) {
        case 0: word = (word & ~0x707fu) | ((rng() % 4) << 12) | 0x23; break;
        case 1: word = (word & ~0x707fu) | ((2 + rng() % 2) << 12) | 0x27; break;
        case 2:
          word = (word & 0x07ff8f80u) | (amo_funct5[rng() % 11] << 27) |
                 ((2 + rng() % 2) << 12) | 0x2f;
          if ((word >> 27) == 2 && rng() % 4) word &= ~(31u << 20);
          break;
        case 3: word = (rng() & 0xffff) | 0xc000u; word &= ~3u; break;
        case 4: word = ((rng() & 0x1fff) | 0xe000u) & ~3u; break;
        case 5: word = ((rng() & 0x1fff) | 0xa000u) & ~3u; break;
        case 6: word = ((rng() & 0x1ffc) | 0xc002u); break;
        default: word = random_inst(rng); break;
      }
      memory.push_back(word);
    }
    stream.send(memory, true);
    bench.drain();
  }
  report(bench, "crack");

  // Illegal encodings
  bench.set_phase("illegal");
  {
    std::vector<uint32_t> illegal = {
        0x0000u, 0x0004u, 0x0040u, 0x6081u, 0x6101u, 0x4002u, 0x6002u, 0x8002u,
        0x2001u, 0x8000u, 0x9c41u, 0x9c61u, 0x00005053u, 0x0000e053u, 0x0000d043u,
        0x1005a52fu, 0x1005a52fu | (1u << 20), 0x0200109bu, 0x0200509bu, 0x4200509bu,
        0x0000707bu, 0x00000000u | 0x7fu, 0xffffffffu, 0x0000200fu, 0x00200073u,
        0x00000173u, 0x12345077u, 0x0000406fu | 0x1000u, 0x00007003u, 0x00004023u,
        0x0000a007u, 0x06000053u, 0x0400f0d3u, 0x0000c0e7u, 0x00002063u};
    for (int i = 0; i < 8; ++i) stream.send(illegal, true);
    bench.drain();
  }
  report(bench, "illegal");

  // Fetch faults: whole-access faults, second-half faults, and faults beside instructions
  bench.set_phase("fault");
  bench.set_ready_percent(70);
  for (int i = 0; i < 3000; ++i) {
    Group group;
    unsigned kind = 2 + (rng() & 1);
    switch (rng() % 3) {
      case 0:
        group.count = 1;
        group.pc_off[0] = rng() % 16;
        group.fault[0] = kind;
        break;
      case 1:
        group.count = 1;
        group.pc_off[0] = 15;
        group.cross[0] = true;
        group.fault[0] = kind;
        group.fault_hi[0] = true;
        break;
      default: {
        std::vector<uint32_t> insts;
        int count = 1 + rng() % 8;
        int uops = 0;
        for (int lane = 0; lane < count; ++lane) {
          uint32_t raw = random_rvc(rng);
          if (uops == kLanes) break;
          if (uops + afref::uop_count(raw) > kLanes) raw = c_mv(8, 9);
          uops += afref::uop_count(raw);
          insts.push_back(raw);
        }
        count = static_cast<int>(insts.size());
        group = make_group(insts, rng() % (17 - count), 0);
        int lane = rng() % count;
        group.fault[lane] = kind;
        group.inst[lane] = 0;
        break;
      }
    }
    group.ftq_idx = bench.next_ftq();
    group.pc = (static_cast<uint64_t>(rng()) << 6) & kPcMask;
    group.way = rng() & 7;
    bench.send(group);
  }
  bench.drain();
  report(bench, "fault");

  // Restart and override in mid-traffic
  for (int mode = 0; mode < 2 && !bench.watchdog_tripped(); ++mode) {
    bench.set_phase(mode == 0 ? "restart" : "override");
    bench.set_ready_percent(60);
    bench.set_valid_percent(85);
    for (int burst = 0; burst < 600 && !bench.watchdog_tripped(); ++burst) {
      std::vector<uint32_t> words;
      int length = 4 + rng() % 60;
      for (int i = 0; i < length; ++i) words.push_back(random_inst(rng));
      stream.send(words, true);
      int wait = rng() % 12;
      for (int i = 0; i < wait; ++i) bench.step();
      if (mode == 0) {
        bench.step(true);
        stream.mark_first();
      } else {
        bench.drop_unpresented();
        std::vector<unsigned> entries = bench.in_flight_entries();
        unsigned index = entries.empty() ? bench.next_ftq() : entries[rng() % entries.size()];
        bench.step(false, true, index);
      }
    }
    bench.drain();
    report(bench, mode == 0 ? "restart" : "override");
  }

  // Reset in mid-traffic, then a group in the first cycle after it
  bench.set_phase("reset");
  for (int burst = 0; burst < 300 && !bench.watchdog_tripped(); ++burst) {
    bench.set_valid_percent(85);
    std::vector<uint32_t> words;
    int length = 4 + rng() % 40;
    for (int i = 0; i < length; ++i) words.push_back(random_inst(rng));
    stream.send(words, true);
    int wait = rng() % 10;
    for (int i = 0; i < wait; ++i) bench.step();
    bench.reset(1 + rng() % 4);
    bench.set_valid_percent(100);
    stream.mark_first();
    std::vector<uint32_t> after;
    for (int i = 0; i < 8; ++i) after.push_back(random_inst(rng));
    stream.send(after, false);
    bench.step();
  }
  bench.drain();
  report(bench, "reset");
  std::printf("groups taken in the first cycle after a reset: %ld\n", bench.first_cycle_accepts());

  std::printf("%ld passed, %ld failed\n", bench.passed(), bench.failed());
  return bench.failed() || bench.watchdog_tripped() ? 1 : 0;
}
