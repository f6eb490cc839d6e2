// L0 BTB unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vaf_l0_btb.h"
#include "ref_pred.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef TB_DUAL_TAKEN_EN
#define TB_DUAL_TAKEN_EN 1
#endif

using namespace afref;

namespace {

constexpr unsigned kBlockBits = 34;
constexpr unsigned kPcBits = 39;

template <typename T>
void put(T &signal, unsigned low, unsigned width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  signal = T((uint64_t(signal) & ~(mask << low)) | ((value & mask) << low));
}

template <std::size_t N>
void put(VlWide<N> &signal, unsigned low, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned position = low + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1)
      signal[position / 32] |= mask;
    else
      signal[position / 32] &= ~mask;
  }
}

template <typename T>
uint64_t get(const T &signal, unsigned low, unsigned width) {
  const uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  return (uint64_t(signal) >> low) & mask;
}

template <std::size_t N>
uint64_t get(const VlWide<N> &signal, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned position = low + bit;
    value |= uint64_t((signal[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

// Port 2's index, an input only where P1 registers it: the link of the entry that port 1 reads
template <typename Top>
auto drive_port2_index(Top &top, unsigned index, int) -> decltype(top.l0_rd2_idx = index, void()) {
  top.l0_rd2_idx = index;
}
template <typename Top>
void drive_port2_index(Top &, unsigned, long) {}

// The offset after the exit, driven and read only where the unit has it, so that a unit without it
// fails the straddle case instead of the build
template <typename Top>
auto drive_next_off(Top &top, unsigned request, unsigned value, int) -> decltype(top.l0_wr_next_off, bool()) {
  put(top.l0_wr_next_off, request * 4, 4, value);
  return true;
}
template <typename Top>
bool drive_next_off(Top &, unsigned, unsigned, long) {
  return false;
}
template <typename Top>
auto read_next_off(const Top &top, unsigned port, int) -> decltype(top.l0_e1_next_off, top.l0_e2_next_off, int()) {
  return int(port == 1 ? top.l0_e1_next_off : top.l0_e2_next_off);
}
template <typename Top>
int read_next_off(const Top &, unsigned, long) {
  return -1;
}

// Outputs for P1's registered next state, read only where the unit has them
struct NextState {
  bool present = false;
  unsigned e1_next_link = 0, e2_next_link = 0;
  uint64_t e2_start = 0;
  bool e2_after_ret = false;
};
template <typename Top>
auto next_state(const Top &top, int)
    -> decltype(top.l0_e1_next_link, top.l0_e2_next_link, top.l0_e2_start, top.l0_e2_after_ret, NextState()) {
  NextState state;
  state.present = true;
  state.e1_next_link = top.l0_e1_next_link;
  state.e2_next_link = top.l0_e2_next_link;
  state.e2_start = uint64_t(top.l0_e2_start);
  state.e2_after_ret = top.l0_e2_after_ret;
  return state;
}
template <typename Top>
NextState next_state(const Top &, long) {
  return NextState();
}

// One cycle of stimulus
struct Stimulus {
  bool reset = false;
  bool lookup = false;
  bool cam = true;
  unsigned index = 0;
  uint64_t block = 0;
  unsigned offset = 0;
  bool port2 = true;
  L0Request requests[3];
};

struct ReadOut {
  bool hit = false;
  unsigned index = 0;
  L0Entry entry;
};

class Bench {
 public:
  Bench(VerilatedContext *context, uint64_t seed)
      : context_(context), top_(new Vaf_l0_btb(context)), rng_(seed) {}
  ~Bench() { top_->final(); }

  RefL0 model;
  std::string error;
  uint64_t cycle = 0;
  unsigned long lookups = 0, hits1 = 0, hits2 = 0, writes = 0, allocs = 0, dual_writes = 0, next_checks = 0, cam_next_checks = 0;
  std::mt19937_64 &rng() { return rng_; }
  bool has_next_off() const { return drive_next_off(*top_, 0, 0, 0) && read_next_off(*top_, 1, 0) >= 0; }

  // Drive one cycle, compare the same-cycle outputs, then clock both sides
  bool run(const Stimulus &stimulus) {
    drive(stimulus);
    top_->clk = 0;
    top_->eval();
    bool ok = true;
    if (!stimulus.reset) ok = compare(stimulus);
    top_->clk = 1;
    top_->eval();
    if (context_->gotError()) {
      fail("a bound checker assertion failed at this edge");
      context_->gotError(false);
      ok = false;
    }
    cycle++;
    if (stimulus.reset) {
      model.reset();
    } else {
      model.step(stimulus.requests);
      std::string message;
      if (!model.consistent(message)) {
        fail("model: " + message);
        ok = false;
      }
    }
    return ok;
  }

  void reset(unsigned cycles) {
    Stimulus stimulus;
    stimulus.reset = true;
    for (unsigned i = 0; i < cycles; i++) run(stimulus);
  }

  // Print the first difference at once, since an assertion may end the run at the next edge
  void fail(const std::string &what) {
    if (!error.empty()) return;
    error = "cycle " + std::to_string(cycle) + ": " + what;
    printf("  first difference, %s\n", error.c_str());
    fflush(stdout);
  }

 private:
  VerilatedContext *context_;
  std::unique_ptr<Vaf_l0_btb> top_;
  std::mt19937_64 rng_;

  void drive(const Stimulus &stimulus) {
    top_->rst_n = !stimulus.reset;
    top_->l0_rd1_valid = stimulus.lookup;
    top_->l0_rd1_cam = stimulus.cam;
    top_->l0_rd1_idx = stimulus.index;
    top_->l0_rd1_block = stimulus.block;
    top_->l0_rd1_off = stimulus.offset;
    top_->l0_rd2_en = stimulus.port2;
    drive_port2_index(*top_, model.entry(stimulus.index % kL0Entries).link, 0);
    unsigned valid = 0;
    for (unsigned i = 0; i < 3; i++) {
      const L0Request &request = stimulus.requests[i];
      valid |= unsigned(request.valid) << i;
      put(top_->l0_wr_block, i * kBlockBits, kBlockBits, request.block);
      put(top_->l0_wr_end_off, i * 4, 4, request.end_off);
      put(top_->l0_wr_hw_len, i * 3, 3, request.hw_len);
      drive_next_off(*top_, i, request.next_off, 0);
      put(top_->l0_wr_kind, i * 3, 3, request.kind);
      put(top_->l0_wr_taken, i, 1, request.taken);
      put(top_->l0_wr_target, i * kPcBits, kPcBits, request.target);
    }
    top_->l0_wr_req = valid;
  }

  bool compare_entry(const char *port, const L0Entry &want, unsigned end_off, unsigned hw_len, int next_off,
                     unsigned kind, bool taken, uint64_t target, bool link_valid, unsigned link) {
    const bool same = want.end_off == end_off && want.hw_len == hw_len &&
                      (next_off < 0 || want.next_off == unsigned(next_off)) && want.kind == kind &&
                      want.taken == taken && want.target == target && want.link_valid == link_valid &&
                      (!want.link_valid || want.link == link);
    if (!same) {
      char text[320];
      snprintf(text, sizeof text,
               "%s entry fields: expected %s, seen end %u len %u next %d kind %u taken %d target %010llx link %d/%u",
               port, want.str().c_str(), end_off, hw_len, next_off, kind, taken, (unsigned long long)target,
               link_valid, link);
      fail(text);
    }
    return same;
  }

  bool compare(const Stimulus &stimulus) {
    bool ok = true;
    char text[240];

    // Port 1 and port 2
    if (stimulus.lookup) {
      lookups++;
      const L0Lookup first = stimulus.cam ? model.lookup(stimulus.block, stimulus.offset)
                                          : model.read(stimulus.index, stimulus.block, stimulus.offset);
      const bool hit1 = top_->l0_hit1;
      if (hit1 != first.hit || (first.hit && top_->l0_hit1_idx != first.index)) {
        snprintf(text, sizeof text, "port 1 %s block %09llx offset %u: expected hit %d entry %u, seen hit %d entry %u",
                 stimulus.cam ? "compare" : ("read " + std::to_string(stimulus.index)).c_str(),
                 (unsigned long long)stimulus.block, stimulus.offset, first.hit, first.index, hit1,
                 unsigned(top_->l0_hit1_idx));
        fail(text);
        ok = false;
      } else if (first.hit) {
        hits1++;
        ok &= compare_entry("port 1", model.entry(first.index), top_->l0_e1_end_off, top_->l0_e1_hw_len,
                            read_next_off(*top_, 1, 0), top_->l0_e1_kind, top_->l0_e1_taken, get(top_->l0_e1_target, 0, kPcBits),
                            top_->l0_e1_link_valid, top_->l0_e1_link);
      }
      // Next-state outputs of an indexed port-1 hit, each only where the links it follows are valid.
      // They serve port 2, so a build without it is not checked.
      const NextState next = next_state(*top_, 0);
      if (ok && TB_DUAL_TAKEN_EN && next.present && first.hit && !stimulus.cam) {
        next_checks++;
        const L0Entry &entry = model.entry(first.index);
        const L0Entry &linked = model.entry(entry.link);
        if (next.e2_start != entry.target || next.e2_after_ret != (entry.taken && entry.kind == kKindRet) ||
            (entry.link_valid && linked.link_valid && next.e1_next_link != linked.link)) {
          snprintf(text, sizeof text,
                   "next state of entry %u: expected start %010llx after-return %d next link %d/%u, seen start "
                   "%010llx after-return %d next link %u",
                   first.index, (unsigned long long)entry.target, entry.taken && entry.kind == kKindRet,
                   entry.link_valid && linked.link_valid, linked.link, (unsigned long long)next.e2_start,
                   next.e2_after_ret, next.e1_next_link);
          fail(text);
          ok = false;
        }
      }

      // After a compare of all blocks the next cycle follows the hit's link, so
      // the link of that link is checked there too
      if (ok && TB_DUAL_TAKEN_EN && next.present && first.hit && stimulus.cam) {
        const L0Entry &entry = model.entry(first.index);
        const L0Entry &linked = model.entry(entry.link);
        if (entry.link_valid && linked.link_valid) {
          cam_next_checks++;
          if (next.e1_next_link != linked.link) {
            snprintf(text, sizeof text, "next link after a compare hit on entry %u: expected %u, seen %u",
                     first.index, linked.link, next.e1_next_link);
            fail(text);
            ok = false;
          }
        }
      }

      // Port 2 is tied low when not built, and follows only an indexed read
      const bool port2 = TB_DUAL_TAKEN_EN && stimulus.port2 && !stimulus.cam;
      const L0Lookup second = model.follow(first, port2);
      const bool hit2 = top_->l0_hit2;
      if (ok && (hit2 != second.hit || (second.hit && top_->l0_hit2_idx != second.index))) {
        snprintf(text, sizeof text, "port 2 after entry %u: expected hit %d entry %u, seen hit %d entry %u",
                 first.index, second.hit, second.index, hit2, unsigned(top_->l0_hit2_idx));
        fail(text);
        ok = false;
      } else if (ok && second.hit) {
        hits2++;
        const L0Entry &entry = model.entry(second.index);
        if (TB_DUAL_TAKEN_EN && next.present && entry.link_valid && model.entry(entry.link).link_valid &&
            next.e2_next_link != model.entry(entry.link).link) {
          snprintf(text, sizeof text, "next link of port 2's entry %u: expected %u, seen %u", second.index,
                   model.entry(entry.link).link, next.e2_next_link);
          fail(text);
          ok = false;
        }
        ok &= compare_entry("port 2", model.entry(second.index), top_->l0_e2_end_off, top_->l0_e2_hw_len,
                            read_next_off(*top_, 2, 0), top_->l0_e2_kind, top_->l0_e2_taken, get(top_->l0_e2_target, 0, kPcBits),
                            top_->l0_e2_link_valid, top_->l0_e2_link);
      }
    }

    // Write evaluation and the writes made
    const L0Cycle expected = model.outcome(stimulus.requests);
    if (expected.conflict) {
      fail("model: both write ports on one entry");
      ok = false;
    }
    for (unsigned i = 0; i < 2; i++) {
      if (!stimulus.requests[i].valid) continue;
      const bool change = get(top_->l0_upd_change, i, 1);
      if (change != expected.change[i]) {
        snprintf(text, sizeof text, "update request %u (%s): expected change %d, seen %d", i,
                 stimulus.requests[i].str().c_str(), expected.change[i], change);
        fail(text);
        ok = false;
      }
    }
    static const char *names[2] = {"update", "P2"};
    std::string writes_seen;
    bool writes_ok = true;
    for (unsigned port = 0; port < 2; port++) {
      const L0Write &want = expected.write[port];
      const bool valid = get(top_->l0_wr_valid, port, 1);
      const unsigned index = unsigned(get(top_->l0_wr_idx, port * 6, 6));
      const bool alloc = get(top_->l0_wr_alloc, port, 1);
      if (valid != want.valid || (want.valid && (index != want.index || alloc != want.alloc))) writes_ok = false;
      snprintf(text, sizeof text, "%s%s expected valid %d entry %u alloc %d, seen valid %d entry %u alloc %d",
               port ? "; " : "", names[port], want.valid, want.index, want.alloc, valid, index, alloc);
      writes_seen += text;
      if (want.valid) {
        writes++;
        allocs += want.alloc;
      }
    }
    if (!writes_ok) {
      fail("writes: " + writes_seen);
      ok = false;
    }
    dual_writes += expected.write[0].valid && expected.write[1].valid;
    return ok;
  }
};

// Request shapes that training and P2 produce
L0Request taken_request(uint64_t block, unsigned end_off, unsigned hw_len, unsigned kind, uint64_t target) {
  L0Request request;
  request.valid = true;
  request.block = block;
  request.end_off = end_off;
  request.hw_len = hw_len;
  request.next_off = (end_off + 1) & 15;
  request.kind = kind;
  request.taken = true;
  request.target = target & kPcMask;
  return request;
}

L0Request through_request(uint64_t block, unsigned hw_len) {
  L0Request request;
  request.valid = true;
  request.block = block;
  request.end_off = 15;
  request.hw_len = hw_len;
  request.taken = false;
  request.target = block_pc((block + 1) & kBlockMask, 0);
  return request;
}

// The request that would write a held entry again
L0Request held_request(const L0Entry &entry) {
  L0Request request;
  request.valid = true;
  request.block = entry.block;
  request.end_off = entry.end_off;
  request.hw_len = entry.hw_len;
  request.next_off = entry.next_off;
  request.kind = entry.kind;
  request.taken = entry.taken;
  request.target = entry.target;
  return request;
}

Stimulus lookup_at(uint64_t pc) {
  Stimulus stimulus;
  stimulus.lookup = true;
  stimulus.block = block_of(pc);
  stimulus.offset = offset_of(pc);
  return stimulus;
}

Stimulus write_one(const L0Request &request) {
  Stimulus stimulus;
  stimulus.requests[0] = request;
  return stimulus;
}

const uint64_t kBase = 0x80000000ull;

// Blocks A (even) and B (odd) that jump to each other
const uint64_t kBlockA = block_of(kBase);
const uint64_t kBlockB = block_of(kBase + 0x120);

void write_ab(Bench &bench) {
  bench.run(write_one(taken_request(kBlockA, 7, 2, 1, kBase + 0x124)));
  bench.run(write_one(taken_request(kBlockB, 9, 2, 2, kBase + 0x4)));
  bench.run(write_one(taken_request(kBlockA, 7, 2, 1, kBase + 0x124)));
}

void test_cam_lookup(Bench &bench) {
  write_ab(bench);
  bench.run(lookup_at(kBase));
  bench.run(lookup_at(kBase + 14));
  bench.run(lookup_at(kBase + 16));
  bench.run(lookup_at(kBase + 0x120 + 18));
  bench.run(lookup_at(kBase + 0x120 + 20));
  bench.run(lookup_at(kBase + 0x40));
  bench.run(write_one(through_request(block_of(kBase + 0x40), 2)));
  bench.run(lookup_at(kBase + 0x40 + 30));
}

void test_link_follow(Bench &bench) {
  write_ab(bench);
  Stimulus stimulus = lookup_at(kBase + 2);
  bench.run(stimulus);
  stimulus.port2 = false;
  bench.run(stimulus);

  // Follow A's link on port 1 as the steady state does
  stimulus = lookup_at(kBase + 0x124);
  stimulus.cam = false;
  stimulus.index = bench.model.entry(0).link;
  bench.run(stimulus);
}

void test_link_mismatch(Bench &bench) {
  write_ab(bench);

  // Port 1 reads an entry of another block
  Stimulus stimulus = lookup_at(kBase + 0x120);
  stimulus.cam = false;
  stimulus.index = 0;
  bench.run(stimulus);

  // A's target moves to offset 12 of B, above B's end
  bench.run(write_one(taken_request(kBlockA, 7, 2, 1, kBase + 0x120 + 24)));
  bench.run(lookup_at(kBase));

  // A's target moves to block C, then C is written and A keeps no link
  bench.run(write_one(taken_request(kBlockA, 7, 2, 1, kBase + 0x60)));
  bench.run(write_one(through_request(block_of(kBase + 0x60), 1)));
  bench.run(lookup_at(kBase));
}

void test_alloc_over_existing(Bench &bench) {
  write_ab(bench);
  bench.run(write_one(taken_request(kBlockA, 11, 1, 3, kBase + 0x124)));
  bench.run(lookup_at(kBase + 22));
  bench.run(write_one(through_request(kBlockA, 2)));
  bench.run(lookup_at(kBase + 30));
  bench.run(write_one(through_request(kBlockA, 2)));
}

void fill(Bench &bench, uint64_t first_block) {
  for (unsigned pass = 0; pass < 2; pass++)
    for (unsigned i = 0; i < kL0Entries; i++)
      bench.run(write_one(taken_request(first_block + i, 5, 2, 2, block_pc(first_block + (i + 1) % kL0Entries, 0))));
}

void test_replacement(Bench &bench) {
  const uint64_t first = 0x1000;
  fill(bench, first);
  bench.run(lookup_at(block_pc(first + 63, 0)));
  for (unsigned i = 0; i < 5; i++) {
    bench.run(write_one(taken_request(0x2000 + i, 3, 1, 1, block_pc(first + i, 0))));
    bench.run(lookup_at(block_pc(first + (i + 63) % 64, 0)));
    bench.run(lookup_at(block_pc(0x2000 + i, 0)));
  }
}

void test_two_writes(Bench &bench) {
  write_ab(bench);

  // Same block: P2 wins
  Stimulus stimulus;
  stimulus.requests[0] = taken_request(kBlockA, 9, 2, 1, kBase + 0x124);
  stimulus.requests[2] = taken_request(kBlockA, 13, 1, 5, kBase + 0x128);
  bench.run(stimulus);
  bench.run(lookup_at(kBase));

  // Two blocks present: both overwrite
  stimulus.requests[0] = taken_request(kBlockA, 7, 2, 1, kBase + 0x124);
  stimulus.requests[2] = taken_request(kBlockB, 11, 2, 2, kBase);
  bench.run(stimulus);
  bench.run(lookup_at(kBase));

  // One new block on each port in turn, the other overwriting
  stimulus.requests[0] = taken_request(block_of(kBase + 0x200), 4, 2, 1, kBase);
  stimulus.requests[2] = taken_request(kBlockB, 12, 2, 2, kBase);
  bench.run(stimulus);
  stimulus.requests[0] = taken_request(kBlockA, 6, 1, 1, kBase + 0x124);
  stimulus.requests[2] = taken_request(block_of(kBase + 0x240), 4, 2, 1, kBase + 0x200);
  bench.run(stimulus);
  bench.run(lookup_at(kBase + 0x240));
}

void test_two_allocations(Bench &bench) {
  write_ab(bench);
  Stimulus stimulus;
  stimulus.requests[0] = taken_request(block_of(kBase + 0x300), 4, 2, 1, kBase);
  stimulus.requests[2] = taken_request(block_of(kBase + 0x340), 4, 2, 1, kBase + 0x300);
  bench.run(stimulus);
  bench.run(lookup_at(kBase + 0x300));
  bench.run(lookup_at(kBase + 0x340));

  // In a full L0, victims from the pointer, each port skipping the other's entry
  const uint64_t first = 0x5000;
  fill(bench, first);
  for (unsigned round = 0; round < 70; round++) {
    const unsigned pointer = bench.model.pointer();
    const uint64_t at_pointer = bench.model.entry(pointer).block;
    const uint64_t fresh = 0x6000 + 2 * round;
    Stimulus both;
    switch (round % 4) {
      case 0:
        both.requests[0] = taken_request(at_pointer, 1 + round % 14, 1, 1, block_pc(fresh, 0));
        both.requests[2] = taken_request(fresh, 3, 1, 1, block_pc(at_pointer, 0));
        break;
      case 1:
        both.requests[0] = taken_request(fresh, 3, 1, 1, block_pc(at_pointer, 0));
        both.requests[2] = taken_request(at_pointer, 1 + round % 14, 1, 2, block_pc(fresh, 0));
        break;
      case 2:
        both.requests[0] = taken_request(fresh, 3, 1, 1, block_pc(fresh + 1, 0));
        both.requests[2] = taken_request(fresh + 1, 3, 1, 1, block_pc(fresh, 0));
        break;
      default:
        both.requests[0] = held_request(bench.model.entry(pointer));
        both.requests[1] = taken_request(fresh, 5, 2, 1, block_pc(at_pointer, 0));
        both.requests[2] = taken_request(fresh + 1, 3, 1, 1, block_pc(fresh, 0));
        break;
    }
    bench.run(both);
    bench.run(lookup_at(block_pc(fresh, 0)));
  }
}

void test_two_records(Bench &bench) {
  write_ab(bench);

  // Record 0 changes nothing, so record 1 writes
  Stimulus stimulus;
  stimulus.requests[0] = taken_request(kBlockA, 7, 2, 1, kBase + 0x124);
  stimulus.requests[1] = taken_request(kBlockB, 10, 2, 2, kBase + 0x4);
  bench.run(stimulus);

  // Record 0 writes, record 1 waits
  stimulus.requests[0] = taken_request(kBlockA, 8, 2, 1, kBase + 0x124);
  stimulus.requests[1] = taken_request(kBlockB, 11, 2, 2, kBase + 0x4);
  bench.run(stimulus);
  bench.run(stimulus);
  stimulus.requests[0] = stimulus.requests[1];
  stimulus.requests[1] = L0Request();
  bench.run(stimulus);
  bench.run(lookup_at(kBase + 0x120));

  // Neither changes
  stimulus.requests[1] = stimulus.requests[0];
  bench.run(stimulus);

  // Record 0 is a new block, record 1 a change
  stimulus.requests[0] = through_request(block_of(kBase + 0x400), 1);
  stimulus.requests[1] = taken_request(kBlockA, 2, 1, 1, kBase);
  bench.run(stimulus);
}

// Port 1 reads an entry by index, port 2 following its link
Stimulus read_entry(const Bench &bench, unsigned index) {
  Stimulus stimulus = lookup_at(block_pc(bench.model.entry(index).block, 0));
  stimulus.cam = false;
  stimulus.index = index;
  return stimulus;
}

// Writes that meet P1's reads or the entries of records in flight
void test_write_hazards(Bench &bench) {
  const uint64_t first = 0x7000;
  fill(bench, first);
  bench.run(Stimulus());
  auto settle = [&](unsigned index) {
    for (unsigned i = 0; i < 3; i++) bench.run(read_entry(bench, index));
  };

  // Override and training write to the entry that port 1 reads, same block and another block
  Stimulus stimulus = read_entry(bench, 5);
  const uint64_t block5 = bench.model.entry(5).block;
  stimulus.requests[0] = taken_request(block5, 9, 2, 1, block_pc(first + 6, 0));
  stimulus.requests[2] = taken_request(block5, 7, 1, 2, block_pc(first + 6, 0));
  bench.run(stimulus);
  settle(5);
  stimulus = read_entry(bench, 5);
  stimulus.requests[0] = taken_request(block5, 11, 1, 1, block_pc(first + 6, 0));
  stimulus.requests[2] = taken_request(0x7100, 3, 1, 2, block_pc(block5, 0));
  bench.run(stimulus);
  settle(5);

  // Write to the entry on port 1's link: rewritten above the target offset, then replaced as a victim
  stimulus = read_entry(bench, 9);
  const uint64_t block10 = bench.model.entry(10).block;
  stimulus.requests[0] = taken_request(block10, 0, 1, 1, block_pc(first + 11, 0));
  bench.run(stimulus);
  settle(9);
  const unsigned pointer = bench.model.pointer();
  const unsigned before = (pointer + kL0Entries - 1) % kL0Entries;
  stimulus = read_entry(bench, before);
  stimulus.requests[2] = taken_request(0x7200, 4, 2, 2, block_pc(first, 0));
  bench.run(stimulus);
  settle(before);

  // Training record whose entry P2 or an earlier record rewrites between its request and its write,
  // with the contents that the record carries and with other ones
  for (unsigned round = 0; round < 4; round++) {
    const unsigned index = 20 + round;
    const uint64_t block = bench.model.entry(index).block;
    const L0Request old_fields = held_request(bench.model.entry(index));
    const L0Request new_fields = taken_request(block, 8 + round, 2, 1 + round % 3, block_pc(first + index + 1, 2));
    stimulus = read_entry(bench, index);
    stimulus.requests[round < 2 ? 2 : 0] = new_fields;
    bench.run(stimulus);
    stimulus = read_entry(bench, index);
    stimulus.requests[0] = round % 2 ? old_fields : new_fields;
    bench.run(stimulus);
    settle(index);
  }

  // P2 beats a record on one block, and the next record carries P2's contents
  for (unsigned round = 0; round < 2; round++) {
    const unsigned index = 30 + round;
    const uint64_t block = bench.model.entry(index).block;
    const L0Request p2_fields = taken_request(block, 13, 2, 1, block_pc(first + index, 5));
    stimulus = read_entry(bench, index);
    stimulus.requests[0] = taken_request(block, 7, 1, 1, block_pc(first + index, 10));
    stimulus.requests[2] = p2_fields;
    bench.run(stimulus);
    stimulus = read_entry(bench, index);
    stimulus.requests[0] = p2_fields;
    stimulus.requests[2] = round ? taken_request(first + 40, 7, 1, 1, block_pc(block, 10)) : L0Request();
    bench.run(stimulus);
    settle(index);
  }

  // Training record whose entry P2 replaces between its request and its write
  for (unsigned round = 0; round < 4; round++) {
    const unsigned victim = bench.model.pointer();
    const uint64_t old_block = bench.model.entry(victim).block;
    stimulus = read_entry(bench, victim);
    stimulus.requests[2] = taken_request(0x7300 + round, 5, 1, 1, block_pc(old_block, 0));
    bench.run(stimulus);
    stimulus = read_entry(bench, victim);
    stimulus.requests[0] = taken_request(old_block, 2 + round, 1, 1, block_pc(0x7300 + round, 0));
    bench.run(stimulus);
    settle(victim);
  }

  // The same with an update record as the replacing write, and record 1 behind it
  for (unsigned round = 0; round < 4; round++) {
    const unsigned victim = bench.model.pointer();
    const uint64_t old_block = bench.model.entry(victim).block;
    stimulus = Stimulus();
    stimulus.requests[0] = taken_request(0x7400 + round, 5, 1, 1, block_pc(old_block, 0));
    bench.run(stimulus);
    stimulus = read_entry(bench, victim);
    stimulus.requests[0] = held_request(bench.model.entry((victim + 7) % kL0Entries));
    stimulus.requests[1] = taken_request(old_block, 2 + round, 1, 1, block_pc(0x7400 + round, 0));
    bench.run(stimulus);
    settle(victim);
  }
}

std::string hex_block(uint64_t block) {
  char text[24];
  snprintf(text, sizeof text, "%09llx", (unsigned long long)block);
  return text;
}

// Exits that reach the block end, whose next_off lies in the next block
void test_straddle(Bench &bench) {
  if (!bench.has_next_off()) {
    bench.fail("the L0 has no next_off on its write request or its read ports");
    return;
  }
  const uint64_t callee = kBase + 0x400;
  const uint64_t call_block = block_of(kBase + 0x100);
  L0Request call15 = taken_request(call_block, 15, 1, kKindCall, callee);
  call15.next_off = 1;
  L0Request fused = taken_request(call_block + 2, 15, 4, kKindCall, callee);
  fused.next_off = 0;
  L0Request jump14 = taken_request(call_block + 4, 15, 2, kKindJump, callee);
  jump14.next_off = 0;
  L0Request cond15 = taken_request(call_block + 7, 15, 1, kKindCond, callee);
  cond15.next_off = 1;
  const L0Request ret = taken_request(block_of(callee), 1, 1, kKindRet, block_pc(call_block + 1, 1));

  // Write the callee first, so that every exit links to it
  bench.run(write_one(ret));
  for (const L0Request &request : {call15, fused, jump14, cond15}) bench.run(write_one(request));
  bench.run(Stimulus());

  // Read each entry by compare at offsets 0 and 15, then by index with port 2 on the callee
  auto read_all = [&](uint64_t block) {
    bench.run(lookup_at(block_pc(block, 0)));
    bench.run(lookup_at(block_pc(block, 15)));
    const L0Lookup cam = bench.model.lookup(block, 0);
    if (!cam.hit) {
      bench.fail("model: block " + hex_block(block) + " not held");
      return;
    }
    Stimulus stimulus = lookup_at(block_pc(block, 0));
    stimulus.cam = false;
    stimulus.index = cam.index;
    bench.run(stimulus);
  };
  for (const L0Request &request : {call15, fused, jump14, cond15}) read_all(request.block);

  // Change next_off alone: the call at 15 becomes a 2-byte one, then P2 writes the 4-byte call back
  L0Request call15_short = call15;
  call15_short.next_off = 0;
  bench.run(write_one(call15_short));
  bench.run(Stimulus());
  read_all(call_block);
  Stimulus p2_write;
  p2_write.requests[2] = call15;
  bench.run(p2_write);
  bench.run(Stimulus());
  read_all(call_block);

  // Two records in one cycle, record 0 unchanged and record 1 changing next_off alone
  Stimulus both;
  both.requests[0] = call15;
  L0Request cond15_short = cond15;
  cond15_short.next_off = 0;
  both.requests[1] = cond15_short;
  bench.run(both);
  bench.run(Stimulus());
  read_all(cond15.block);
}

void test_reset_traffic(Bench &bench) {
  write_ab(bench);
  Stimulus stimulus = lookup_at(kBase);
  stimulus.requests[0] = taken_request(block_of(kBase + 0x500), 4, 2, 1, kBase);
  stimulus.requests[2] = taken_request(kBlockB, 4, 2, 1, kBase + 0x500);
  bench.run(stimulus);

  // Traffic held on the inputs through reset
  stimulus.reset = true;
  for (unsigned i = 0; i < 3; i++) bench.run(stimulus);

  // Lookup and a write in the first cycle after reset
  stimulus.reset = false;
  stimulus.requests[2] = L0Request();
  bench.run(stimulus);
  bench.run(lookup_at(kBase + 0x500));
  bench.run(lookup_at(kBase));
}

void test_first_cycle(Bench &bench) {
  Stimulus stimulus = lookup_at(kBase);
  bench.run(stimulus);
  stimulus.requests[0] = taken_request(kBlockA, 7, 2, 1, kBase);
  bench.run(stimulus);
  bench.run(lookup_at(kBase));
}

// Random traffic over a pool of blocks larger than the L0
void test_random(Bench &bench, unsigned cycles, bool with_resets) {
  std::mt19937_64 &rng = bench.rng();
  auto below = [&](unsigned n) { return unsigned(rng() % n); };
  const uint64_t pool_base = 0x3000 + below(1000) * 0x100;
  const unsigned pool = 72 + below(40);
  auto random_block = [&]() { return pool_base + below(pool); };
  auto random_request = [&]() {
    // Repeat a present entry sometimes, so that write-on-change is exercised
    const L0Entry &present = bench.model.entry(below(kL0Entries));
    if (present.valid && below(3) == 0) return held_request(present);
    const uint64_t block = random_block();
    if (below(4) == 0) return through_request(block, 1 + below(4));
    const unsigned hw_len = 1 + below(4);
    const unsigned end_off = below(16);
    L0Request request = taken_request(block, end_off, hw_len, 1 + below(5), block_pc(random_block(), below(16)));
    // Keep a straddling exit at four halfwords at most
    if (end_off == 15) request.next_off = below(5 - hw_len);
    return request;
  };

  unsigned reset_left = 0;
  for (unsigned i = 0; i < cycles && bench.error.empty(); i++) {
    Stimulus stimulus;
    if (with_resets && reset_left == 0 && below(400) == 0) reset_left = 1 + below(3);
    if (reset_left) {
      stimulus.reset = true;
      reset_left--;
    }
    if (below(4)) {
      const uint64_t pc = block_pc(below(3) ? random_block() : pool_base + below(8), below(16));
      const bool in_reset = stimulus.reset;
      stimulus = lookup_at(pc);
      stimulus.reset = in_reset;
      stimulus.port2 = below(5) != 0;
      if (below(3) == 0) {
        stimulus.cam = false;
        const L0Lookup cam = bench.model.lookup(stimulus.block, stimulus.offset);
        stimulus.index = cam.hit && below(4) ? cam.index : below(kL0Entries);
      }
    }
    const unsigned mix = below(8);
    if (mix < 5) stimulus.requests[0] = random_request();
    if (mix >= 2 && mix < 4) stimulus.requests[1] = random_request();
    if (below(6) == 0) stimulus.requests[2] = random_request();
    bench.run(stimulus);
  }
}

struct Test {
  const char *slug;
  const char *name;
  std::function<void(Bench &)> body;
};

}  // namespace

int main(int argc, char **argv) {
  // Take a failed assertion as a failed case, so that the other cases still run
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = 1;
  const char *arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = strtoull(arg + strlen("+seed="), nullptr, 10);

  // Known issues are reported but not counted as failures
  std::vector<std::string> known;
  for (int i = 1; i + 1 < argc; i++)
    if (!strcmp(argv[i], "--known")) known.push_back(argv[++i]);
  printf("L0 unit testbench, seed %llu, second port %s\n", (unsigned long long)seed,
         TB_DUAL_TAKEN_EN ? "built" : "not built");

  const std::vector<Test> tests = {
      {"first_cycle", "lookup in the first cycle after reset", test_first_cycle},
      {"cam", "CAM lookup", test_cam_lookup},
      {"link_follow", "link follow", test_link_follow},
      {"link_mismatch", "link tag mismatch", test_link_mismatch},
      {"alloc_existing", "allocation over an existing block", test_alloc_over_existing},
      {"replacement", "replacement with link clearing", test_replacement},
      {"two_records", "two-record take rule", test_two_records},
      {"two_writes", "update and P2 writes in one cycle", test_two_writes},
      {"two_allocs", "two allocations in one cycle", test_two_allocations},
      {"write_hazards", "writes meeting reads and records", test_write_hazards},
      {"straddle", "exits that reach the block end", test_straddle},
      {"reset_traffic", "reset under traffic", test_reset_traffic},
      {"random", "random", [](Bench &bench) { test_random(bench, 20000, false); }},
      {"random_resets", "random with resets", [](Bench &bench) { test_random(bench, 20000, true); }},
  };

  unsigned passed = 0, failed = 0, known_failed = 0, index = 0;
  for (const Test &test : tests) {
    Bench bench(context.get(), seed * 1000 + index++);
    bench.reset(2 + unsigned(bench.rng()() % 3));
    test.body(bench);
    const bool is_known = std::find(known.begin(), known.end(), test.slug) != known.end();
    if (bench.error.empty()) {
      passed++;
      printf("PASS %-14s %-36s %6llu cycles, %lu lookups, %lu port-1 hits, %lu port-2 hits, %lu writes, "
             "%lu allocations, %lu next-state checks (%lu after a compare)\n",
             test.slug, test.name, (unsigned long long)bench.cycle, bench.lookups, bench.hits1, bench.hits2,
             bench.writes, bench.allocs, bench.next_checks + bench.cam_next_checks, bench.cam_next_checks);
    } else if (is_known) {
      known_failed++;
      printf("KNOWN %-13s %s: %s\n", test.slug, test.name, bench.error.c_str());
    } else {
      failed++;
      printf("FAIL %-14s %s: %s\n", test.slug, test.name, bench.error.c_str());
    }
    fflush(stdout);
  }
  // Write line and branch coverage when built for it
#if VM_COVERAGE
  const char *coverage = context->commandArgsPlusMatch("coverage=");
  if (coverage && *coverage) context->coveragep()->write(coverage + strlen("+coverage="));
#endif
  printf("%u passed, %u failed", passed, failed);
  if (known_failed) printf(", %u known issues", known_failed);
  printf("\n");
  return failed ? 1 : 0;
}
