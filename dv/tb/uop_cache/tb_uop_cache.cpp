// Micro-op cache unit testbench

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vaf_uop_cache.h"
#include "ref_uc.h"
#include "verilated.h"

using namespace afref;

#ifndef TB_COARSE_REPLACE_EN
#define TB_COARSE_REPLACE_EN 1
#endif
#ifndef TB_EPOCH_FILLS
#define TB_EPOCH_FILLS 256
#endif
#ifndef TB_HOLD_EPOCHS
#define TB_HOLD_EPOCHS 8
#endif

static const uint64_t CASE_CYCLE_LIMIT = 200000;

struct Rng {
  std::mt19937_64 engine;
  explicit Rng(uint64_t seed) : engine(seed) {}
  unsigned below(unsigned n) { return n ? unsigned(engine() % n) : 0; }
  unsigned range(unsigned low, unsigned high) { return low + below(high - low + 1); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(engine) < p; }
  uint32_t word() { return uint32_t(engine()); }
};

// Bit fields of the wide ports
static void put(uint32_t *words, unsigned low, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned position = low + bit;
    const uint32_t mask = 1u << (position % 32);
    if (value >> bit & 1) words[position / 32] |= mask;
    else words[position / 32] &= ~mask;
  }
}

static void put_uop(uint32_t *words, unsigned lane, const UcWord &word) {
  for (unsigned k = 0; k < 4; k++) put(words, lane * kUopBits + 32 * k, k == 3 ? 13 : 32, word.w[k]);
}

// An FTQ entry on its way to the queue: looked up, then on the decode path if
// it misses
struct FetchEntry {
  unsigned ftq_idx = 0;
  uint64_t block = 0;
  unsigned start = 0, end_off = 0, access_end = 0;
  bool first = false, allow_straddle = true, force_straddle = false, one_group = false;
};

struct GroupReq {
  unsigned ftq_idx = 0;
  uint64_t pc = 0;
  std::vector<UcWord> uops;
  bool done = false, entry_done = false, first = false;
  bool evicted = false;
  unsigned way = 0, end_off = 0;
};

struct Knobs {
  double take_uc = 0.8;
  double take_dec = 0.9;
  double dual = 0.5;
  double exc = 0.03;
  double fused = 0.15;
  double crack = 0.15;
  double group_gap = 0.2;
};

class Bench {
 public:
  Bench(uint64_t seed) : rng(seed), follower(config()) {
    context.reset(new VerilatedContext);
    context->randReset(2);
    context->randSeed(int(seed & 0x7fffffff));
    context->fatalOnError(false);
    dut.reset(new Vaf_uop_cache(context.get(), "dut"));
    UcMonitorLink &link = uc_monitor_link();
    link.sink = &Bench::sink;
    link.context = this;
    dut->clk = 0;
    dut->rst_n = 0;
    dut->eval();
  }

  static UcConfig config() {
    UcConfig config;
    config.coarse_built = TB_COARSE_REPLACE_EN != 0;
    config.epoch_fills = TB_EPOCH_FILLS;
    config.hold_epochs = TB_HOLD_EPOCHS;
    return config;
  }

  Rng rng;
  UcFollower follower;
  Knobs knobs;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vaf_uop_cache> dut;
  uint64_t cycle = 0;
  std::string error;

  std::deque<FetchEntry> fetches;
  FetchEntry in_flight[2];
  unsigned in_flight_count = 0;
  std::deque<GroupReq> groups;
  std::vector<FetchEntry> known;
  unsigned next_idx = 0, expected = 0;
  unsigned priv = 3;
  bool first_pending = true;
  bool uc_dis = false, coarse_dis = false;
  bool hold_take = false;
  bool group_held_ = false;
  bool trace_ = std::getenv("UC_TRACE") != nullptr;
  bool presented_evicted_ = false;
  uint64_t line_moves = 0;

  // One-cycle events for the next cycle
  struct Event {
    bool restart = false, flush = false;
    unsigned kind = 0, new_priv = 3;
    bool override = false;
    unsigned ovr_idx = 0;
    bool inval = false;
    unsigned inv_set = 0, inv_way = 0;
  } event;

  static void sink(const UcCycle &cycle, void *context) {
    Bench *bench = static_cast<Bench *>(context);
    if (bench->trace_)
      std::printf("  [%llu] rst_n %d rs %d lk %u/%u hit %u offer %u idx %u,%u take %d dec %d/%d idx %u done %d "
                  "fill %d drop %d expect %u st %u/%u/%u buf %zu inv %d\n",
                  (unsigned long long)bench->cycle, cycle.rst_n, cycle.rs_valid, cycle.fetch_valid, cycle.fetch_ready,
                  cycle.lk_hit & cycle.lk_valid, cycle.uq_valid, cycle.uq_idx[0], cycle.uq_idx[1], cycle.uq_take,
                  cycle.dec_valid, cycle.dec_take, cycle.dec_idx, cycle.dec_entry_done, cycle.fill_valid,
                  cycle.fill_drop, bench->expected, cycle.st_escape, cycle.st_train, cycle.st_epoch,
                  bench->follower.waiting(), cycle.inv_valid);
    // The follower takes the eviction mark that this testbench drove, also
    // from a design without the mark
    UcCycle marked = cycle;
    marked.dec_evicted = cycle.dec_evicted || bench->presented_evicted_;
    if (!bench->follower.step(marked) && bench->error.empty()) bench->error = bench->follower.message();
  }

  // Instruction cache way of a block's line, moved by an eviction notice
  std::map<uint64_t, unsigned> line_way;
  unsigned way_of(uint64_t block) {
    const uint64_t line = block >> 6;
    auto it = line_way.find(line);
    if (it == line_way.end()) it = line_way.emplace(line, rng.below(8)).first;
    return it->second;
  }

  // Keep a lookup pair legal: other parity, or the same block
  static bool pair_ok(uint64_t a, uint64_t b) {
    return UcKey::bank(a) != UcKey::bank(b) || UcKey::block(a) == UcKey::block(b);
  }

  void quiet_inputs() {
    dut->rs_valid = 0;
    dut->rs_flush = 0;
    dut->rs_flush_kind = 0;
    dut->bpu_ovr_valid = 0;
    dut->bpu_ovr_idx = 0;
    dut->fetch_uc_valid = 0;
    dut->fetch_uc_first = 0;
    dut->uq_uc_take = 0;
    dut->dec_uq_valid = 0;
    dut->dec_uq_evicted = 0;
    dut->dec_uq_uop_valid = 0;
    dut->uq_dec_take = 0;
    dut->ic_uc_inv_valid = 0;
  }

  static uint64_t key_of(const FetchEntry &entry) { return entry.block | (uint64_t(entry.start) << 1); }

  // One clock cycle: drive, settle, take decisions, clock edge
  void step(bool in_reset = false) {
    dut->clk = 0;
    dut->rst_n = !in_reset;
    quiet_inputs();
    dut->cur_priv = priv;
    dut->ctrl_uc_dis = uc_dis;
    dut->ctrl_coarse_dis = coarse_dis;
    unsigned lookup_count = 0;
    if (!in_reset) {
      if (event.restart) {
        dut->rs_valid = 1;
        dut->rs_flush = event.flush;
        dut->rs_flush_kind = event.kind;
      }
      if (event.override) {
        dut->bpu_ovr_valid = 1;
        dut->bpu_ovr_idx = event.ovr_idx;
      }
      if (event.inval) {
        dut->ic_uc_inv_valid = 1;
        dut->ic_uc_inv_set = event.inv_set;
        dut->ic_uc_inv_way = event.inv_way;
      } else {
        dut->ic_uc_inv_set = rng.below(64);
        dut->ic_uc_inv_way = rng.below(8);
      }

      // Lookups, one or two, in FTQ order
      if (!fetches.empty() && !uc_dis) {
        lookup_count = 1;
        if (fetches.size() > 1 && !fetches[1].first && pair_ok(key_of(fetches[0]), key_of(fetches[1])) &&
            rng.chance(knobs.dual))
          lookup_count = 2;
      }
      dut->fetch_uc_valid = lookup_count == 2 ? 3 : lookup_count;
      dut->fetch_uc_first = lookup_count && fetches[0].first;
      for (unsigned port = 0; port < 2; port++) {
        const bool real = port < lookup_count;
        const uint64_t pc = real ? key_of(fetches[port]) : (uint64_t(rng.word()) << 7 | rng.word()) & ~1ull;
        put(dut->fetch_uc_pc.data(), 39 * port, 39, pc & ((1ull << 39) - 1));
        const unsigned end_off = real ? fetches[port].end_off : rng.below(16);
        const unsigned idx = real ? fetches[port].ftq_idx : rng.below(64);
        dut->fetch_uc_end_off = (dut->fetch_uc_end_off & ~(15u << (4 * port))) | (end_off << (4 * port));
        dut->fetch_uc_ftq_idx = (dut->fetch_uc_ftq_idx & ~(63u << (6 * port))) | (idx << (6 * port));
      }

      // Decode-path group; a group once presented stays until the queue takes it
      const bool group_now = !groups.empty() && (group_held_ || !rng.chance(knobs.group_gap));
      for (unsigned lane = 0; lane < 8; lane++) {
        UcWord junk;
        for (unsigned k = 0; k < 4; k++) junk.w[k] = rng.word();
        put_uop(dut->dec_uq_uop.data(), lane, junk);
      }
      unsigned align = rng.below(4096);
      presented_evicted_ = group_now && groups.front().evicted;
      dut->dec_uq_evicted = presented_evicted_;
      if (group_now) {
        const GroupReq &group = groups.front();
        dut->dec_uq_valid = 1;
        dut->dec_uq_uop_valid = uint8_t((1u << group.uops.size()) - 1);
        for (unsigned lane = 0; lane < group.uops.size(); lane++) put_uop(dut->dec_uq_uop.data(), lane, group.uops[lane]);
        dut->dec_uq_ftq_idx = group.ftq_idx;
        dut->dec_uq_pc = group.pc;
        dut->dec_uq_done = group.done;
        dut->dec_uq_entry_done = group.entry_done;
        dut->dec_uq_way = group.way;
        dut->dec_uq_first = group.first;
        align = (align & ~15u) | group.end_off;
      }
      dut->ftq_align_end_off = align;
    }
    dut->eval();

    if (!in_reset) {
      // Result of last cycle's lookups: a miss goes to the decode path, whose
      // first entry after a spilling hit in the next block starts at offset 1
      bool spill0 = false;
      for (unsigned port = 0; port < in_flight_count; port++) {
        FetchEntry entry = in_flight[port];
        const bool hit = dut->uc_fetch_hit >> port & 1;
        if (port == 0) spill0 = hit && (dut->uc_fetch_spill & 1);
        if (port == 1 && entry.start == 0 && entry.block == in_flight[0].block + 32 && spill0) entry.start = 1;
        if (!hit) to_decode(entry);
      }
      in_flight_count = 0;

      // The queue takes only the entry that it expects next
      const bool offer_next = (dut->uc_uq_valid & 1) && (dut->uc_uq_ftq_idx & 63) == expected;
      dut->uq_uc_take = offer_next && !hold_take && rng.chance(knobs.take_uc);
      dut->uq_dec_take = !dut->uq_uc_take && dut->dec_uq_valid && dut->dec_uq_ftq_idx == expected &&
                         rng.chance(knobs.take_dec);
      dut->eval();
      if (lookup_count && dut->uc_fetch_ready) {
        for (unsigned k = 0; k < lookup_count; k++) {
          in_flight[k] = fetches.front();
          fetches.pop_front();
        }
        in_flight_count = lookup_count;
      }
      if (dut->uq_uc_take) expected = (expected + ((dut->uc_uq_valid & 2) ? 2 : 1)) & 63;
      group_held_ = dut->dec_uq_valid && !dut->uq_dec_take;
      if (dut->dec_uq_valid && dut->uq_dec_take) {
        if (groups.front().entry_done) expected = (expected + 1) & 63;
        groups.pop_front();
      }
    }

    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    cycle++;

    // A bound checker that fires fails the case; the run goes on with the next
    if (context->gotError()) {
      if (error.empty()) error = "bound checker fired in cycle " + std::to_string(cycle - 1) + " (message above)";
      context->gotError(false);
    }

    // A restart empties what fetch, decode and the queue hold; prediction goes on
    // with a new entry
    if (!in_reset && event.restart) {
      fetches.clear();
      groups.clear();
      in_flight_count = 0;
      group_held_ = false;
      first_pending = true;
      expected = next_idx;
      if (event.flush) priv = event.new_priv;
    }
    event = Event();
  }

  void reset(unsigned cycles) {
    for (unsigned k = 0; k < cycles; k++) step(true);
    fetches.clear();
    groups.clear();
    in_flight_count = 0;
    group_held_ = false;
    priv = 3;
    first_pending = true;
    expected = next_idx;
  }

  void idle(unsigned cycles) {
    for (unsigned k = 0; k < cycles && error.empty(); k++) step();
  }

  bool busy() const { return !fetches.empty() || in_flight_count || !groups.empty() || (dut->uc_uq_valid & 1); }

  // Run until every entry has reached the queue
  void drain(unsigned extra = 12) {
    const uint64_t start = cycle;
    while (error.empty() && busy()) {
      step();
      if (cycle - start > CASE_CYCLE_LIMIT) {
        error = "testbench watchdog: entries not taken after " + std::to_string(CASE_CYCLE_LIMIT) + " cycles";
        return;
      }
    }
    idle(extra);
  }

  // Micro-op payload with the fields that the cache reads set as given
  UcWord make_uop(unsigned pc_off, unsigned hw_len, bool fused, bool crack, bool last, unsigned exc) {
    Uop uop;
    uop.inst = rng.word();
    uop.imm = rng.word();
    uop.fu = rng.below(16);
    uop.rd_t = rng.below(3);
    uop.rd = rng.below(32);
    uop.rs1_t = rng.below(3);
    uop.rs1 = rng.below(32);
    uop.rs2_t = rng.below(3);
    uop.rs2 = rng.below(32);
    uop.rs3_t = rng.below(3);
    uop.rs3 = rng.below(32);
    uop.fused = fused;
    uop.crack = crack;
    uop.last = last;
    uop.hw_len = hw_len;
    uop.pc_off = pc_off;
    uop.exc = exc;
    uop.exc_hi = exc && rng.chance(0.2);
    UcWord word;
    uop.pack(word.w);
    return word;
  }

  // Groups of a missed entry: instructions from its start to its access end,
  // in groups of at most eight micro-ops that never split an instruction, and
  // a tail group for a straddler
  void to_decode(const FetchEntry &entry) {
    std::vector<std::vector<UcWord>> insts;
    bool straddle = false;
    unsigned offset = entry.start;
    while (offset <= entry.access_end) {
      std::vector<UcWord> inst;
      const unsigned exc = rng.chance(knobs.exc) && !entry.force_straddle ? rng.range(1, 3) : 0;
      if (entry.force_straddle && offset >= 12) {
        const unsigned length = offset == 15 ? 2 : 1;
        inst.push_back(make_uop(offset, length, false, false, true, 0));
        straddle = offset == 15;
        offset += length;
      } else if (!exc && rng.chance(knobs.fused) && offset + 2 <= (entry.force_straddle ? 12u : 16u)) {
        const unsigned length = rng.range(2, std::min(4u, 16 - offset));
        inst.push_back(make_uop(offset, length, true, false, true, 0));
        offset += length;
      } else {
        unsigned length = rng.chance(0.5) ? 1 : 2;
        if (offset == 15 && !entry.allow_straddle) length = 1;
        if (entry.force_straddle && offset + length > 12) length = 1;
        if (!exc && rng.chance(knobs.crack)) {
          inst.push_back(make_uop(offset, length, false, false, false, 0));
          inst.push_back(make_uop(offset, length, false, true, true, 0));
        } else {
          inst.push_back(make_uop(offset, length, false, false, true, exc));
        }
        straddle = offset + length > 16;
        offset += length;
      }
      insts.push_back(inst);
      if (straddle) break;
    }

    const unsigned way = way_of(entry.block);
    const size_t own = straddle ? insts.size() - 1 : insts.size();
    GroupReq group;
    group.ftq_idx = entry.ftq_idx;
    group.pc = entry.block | (uint64_t(entry.start) << 1);
    group.way = way;
    group.end_off = entry.end_off;
    group.first = entry.first;
    const unsigned limit = entry.one_group ? 8 : rng.range(1, 8);
    for (size_t k = 0; k < own; k++) {
      if (group.uops.size() + insts[k].size() > limit && !group.uops.empty()) {
        if (entry.one_group) break;
        groups.push_back(group);
        group.uops.clear();
      }
      group.uops.insert(group.uops.end(), insts[k].begin(), insts[k].end());
    }
    group.done = true;
    group.entry_done = !straddle || entry.one_group;
    groups.push_back(group);
    if (straddle && !entry.one_group) {
      GroupReq tail = group;
      tail.pc = entry.block + 32;
      tail.uops = insts.back();
      tail.entry_done = true;
      groups.push_back(tail);
    }
  }

  // Predict an entry: it is looked up, and decoded if it misses
  FetchEntry &fetch(uint64_t block, unsigned start, unsigned end_off, bool remember = true) {
    FetchEntry entry;
    entry.ftq_idx = next_idx;
    entry.block = block;
    entry.start = start;
    entry.end_off = end_off;
    entry.access_end = end_off;
    entry.first = first_pending;
    next_idx = (next_idx + 1) & 63;
    first_pending = false;
    fetches.push_back(entry);
    if (remember) known.push_back(entry);
    if (uc_dis) {
      // Every entry takes the decode path while CTRL bit 0 is set
      fetches.pop_back();
      to_decode(entry);
      scratch_ = entry;
      return scratch_;
    }
    return fetches.back();
  }
  FetchEntry scratch_;

  void refetch(const FetchEntry &entry, unsigned end_off) { fetch(entry.block, entry.start, end_off, false); }

  // Fetch a known entry again with a requested end around its own
  void refetch_known() {
    if (known.empty()) return;
    const FetchEntry &entry = known[rng.below(unsigned(known.size()))];
    unsigned end_off = entry.end_off;
    const unsigned pick = rng.below(6);
    if (pick == 0 && end_off < 15) end_off++;
    if (pick == 1) end_off = rng.range(entry.start, end_off);
    refetch(entry, end_off);
  }

  void restart(bool flush, unsigned kind, unsigned new_priv) {
    event.restart = true;
    event.flush = flush;
    event.kind = kind;
    event.new_priv = new_priv;
    step();
  }

  // Eviction notice for a block's line; the line comes back in another way
  void invalidate(uint64_t block) {
    event.inval = true;
    event.inv_set = unsigned(block >> 6) & 63;
    event.inv_way = way_of(block);
    line_way[block >> 6] = rng.below(8);
    line_moves++;
  }

  // Mark the groups still held of a line whose notice was just presented,
  // as the stages before the cache do
  unsigned mark_evicted(unsigned set, unsigned way) {
    unsigned marked = 0;
    for (GroupReq &group : groups)
      if ((unsigned(group.pc >> 6) & 63) == set && group.way == way) {
        group.evicted = true;
        marked++;
      }
    return marked;
  }

  uint64_t random_block(unsigned sets = 32, unsigned tags = 64) {
    const uint64_t tag = rng.below(tags) + 1;
    return (tag << 11) | (uint64_t(rng.below(sets)) << 6) | (uint64_t(rng.below(2)) << 5);
  }
};

// Cases

struct Case {
  const char *id;
  const char *name;
  std::function<void(Bench &)> body;
  std::function<std::string(const UcFollower::Counts &)> cover;
};

static std::string need(bool condition, const char *what) { return condition ? "" : std::string(what) + "; "; }

static void traffic(Bench &bench, unsigned entries, unsigned sets, unsigned tags) {
  for (unsigned k = 0; k < entries && bench.error.empty(); k++) {
    const uint64_t block = bench.random_block(sets, tags);
    const unsigned start = bench.rng.below(12);
    bench.fetch(block, start, bench.rng.range(start, 15));
    if (bench.rng.chance(0.7))
      for (unsigned n = bench.rng.range(1, 4); n; n--) bench.refetch_known();
    bench.drain(bench.rng.below(3));
  }
  bench.drain();
}

static void case_hits_misses(Bench &bench) {
  bench.knobs.exc = 0.02;
  bench.knobs.fused = 0.35;
  for (unsigned round = 0; round < 40 && bench.error.empty(); round++) {
    const uint64_t block = bench.random_block(32, 8);
    const unsigned start = bench.rng.below(8);
    const unsigned end_off = bench.rng.range(start + 2, 15);
    const FetchEntry entry = bench.fetch(block, start, end_off);
    bench.drain(10);

    // Every end offset from the start to one past the end, then the entry itself
    for (unsigned end = start; end <= std::min(15u, end_off + 1); end++) {
      bench.refetch(entry, end);
      bench.drain(2);
    }
    bench.refetch(entry, end_off);
    bench.fetch(block, (start + 1) & 15, end_off, false);
    bench.drain();

    // Same keys under another privilege level
    if (round % 8 == 7) {
      bench.restart(true, 0, bench.priv == 3 ? 1 : 3);
      for (unsigned k = 0; k < 4; k++) bench.refetch_known();
      bench.drain();
    }
  }
}

static void case_two_way(Bench &bench) {
  bench.knobs.crack = 0.5;
  bench.knobs.exc = 0;
  for (unsigned round = 0; round < 60 && bench.error.empty(); round++) {
    const FetchEntry entry = bench.fetch(bench.random_block(4, 16), bench.rng.below(3), 15);
    bench.drain(8);
    bench.refetch(entry, 15);
    bench.refetch_known();
    bench.drain();
  }
}

static void case_dual_lookup(Bench &bench) {
  bench.knobs.dual = 1.0;
  for (unsigned round = 0; round < 30 && bench.error.empty(); round++) {
    const uint64_t even = bench.random_block(8, 8) & ~uint64_t(32), odd = even | 32;
    const FetchEntry a = bench.fetch(even, 0, 15);
    const FetchEntry b = bench.fetch(odd, 0, 7);
    const FetchEntry c = bench.fetch(even, 8, 15);
    bench.drain(10);
    bench.refetch(a, 15);
    bench.refetch(b, 7);
    bench.refetch(a, 7);
    bench.refetch(c, 15);
    bench.refetch(c, 15);
    bench.refetch(a, 15);
    bench.drain();

    // A spilling hit makes lookup 1 of the next block use key start 1
    const uint64_t base = bench.random_block(8, 8) & ~uint64_t(32);
    FetchEntry &spill = bench.fetch(base, bench.rng.below(8), 15);
    spill.force_straddle = true;
    const FetchEntry spill_copy = spill;
    bench.fetch(base | 32, 0, 9);
    bench.drain(10);
    bench.refetch(spill_copy, 15);
    bench.fetch(base | 32, 0, 9, false);
    bench.refetch(spill_copy, 14);
    bench.fetch(base | 32, 0, 9, false);
    bench.drain();
  }
}

// A one-block loop looks up its bank every cycle while a fill of that bank
// waits (review case S5)
static void case_bank_conflict(Bench &bench) {
  bench.knobs.exc = 0;
  bench.knobs.dual = 1.0;
  bench.knobs.group_gap = 0;
  bench.knobs.take_uc = 1.0;
  bench.knobs.take_dec = 1.0;
  for (unsigned round = 0; round < 20 && bench.error.empty(); round++) {
    const uint64_t loop = bench.random_block(32, 4) & ~uint64_t(32);
    FetchEntry &body = bench.fetch(loop, 0, 5);
    body.allow_straddle = false;
    bench.drain(10);
    const uint64_t fresh = (loop + (uint64_t(round + 9) << 11)) & ~uint64_t(32);
    bench.fetch(fresh, 0, 9).allow_straddle = false;
    for (unsigned k = 0; k < 60; k++) bench.fetch(loop, 0, 5, false);
    bench.drain();
    if (round % 4 == 3) {
      bench.restart(false, 0, bench.priv);
      bench.fetch(loop, 0, 5, false);
      bench.drain();
    }
  }
}

// An eviction notice while a fill of that line waits (review case R11)
static void case_inval_race(Bench &bench) {
  bench.knobs.exc = 0;
  bench.knobs.dual = 1.0;
  bench.knobs.take_uc = 1.0;
  bench.knobs.take_dec = 1.0;
  bench.knobs.group_gap = 0;
  for (unsigned round = 0; round < 40 && bench.error.empty(); round++) {
    const uint64_t loop = bench.random_block(32, 4);
    bench.fetch(loop, 0, 3).allow_straddle = false;
    bench.drain(10);
    const uint64_t block = ((loop + (uint64_t(round + 3) << 11)) & ~uint64_t(32)) | (loop & 32);
    bench.fetch(block, 0, 9).allow_straddle = false;
    for (unsigned k = 0; k < 40; k++) bench.fetch(loop, 0, 3, false);
    const unsigned delay = bench.rng.below(12);
    for (unsigned k = 0; k < delay && bench.error.empty(); k++) bench.step();
    bench.invalidate(block);
    bench.drain();

    // Notices for lines that hold entries
    const FetchEntry victim = bench.known[bench.rng.below(unsigned(bench.known.size()))];
    bench.invalidate(victim.block);
    bench.step();
    bench.refetch(victim, victim.end_off);
    bench.drain();
  }
}

// Groups read from a line before its eviction reach the fill buffer one to
// six cycles after the notice, marked, so their entry must not be filled
static void case_evict_race(Bench &bench) {
  bench.knobs.exc = 0;
  bench.knobs.take_dec = 1.0;
  for (unsigned round = 0; round < 40 && bench.error.empty(); round++) {
    // Look a new block up and hold its groups in decode
    bench.knobs.group_gap = 1.0;
    const uint64_t block = bench.random_block(32, 8) | (uint64_t(round + 9) << 17);
    const unsigned start = bench.rng.below(8);
    const FetchEntry entry = bench.fetch(block, start, bench.rng.range(start, 14));
    for (unsigned k = 0; k < 3 && bench.error.empty(); k++) bench.step();

    // Evict its line, mark the held groups, then let them go
    const unsigned way = bench.way_of(block);
    bench.invalidate(block);
    bench.step();
    bench.mark_evicted(unsigned(block >> 6) & 63, way);
    const unsigned delay = bench.rng.range(1, 6);
    for (unsigned k = 1; k < delay && bench.error.empty(); k++) bench.step();
    bench.knobs.group_gap = 0;
    bench.drain();

    // The entry must miss
    bench.refetch(entry, entry.end_off);
    bench.drain();
  }
}

// FENCE.I or a translation change while fills wait
static void case_clear_race(Bench &bench) {
  bench.knobs.exc = 0;
  bench.knobs.dual = 1.0;
  bench.knobs.group_gap = 0;
  bench.knobs.take_dec = 1.0;
  for (unsigned round = 0; round < 30 && bench.error.empty(); round++) {
    traffic(bench, 3, 32, 8);
    const uint64_t loop = bench.random_block(32, 4);
    bench.fetch(loop, 0, 3).allow_straddle = false;
    bench.drain(10);
    bench.fetch(loop ^ (uint64_t(round + 5) << 11), 0, 9).allow_straddle = false;
    for (unsigned k = 0; k < 10; k++) bench.fetch(loop, 0, 3, false);
    const unsigned delay = bench.rng.below(10);
    for (unsigned k = 0; k < delay && bench.error.empty(); k++) bench.step();
    bench.restart(true, round % 2 ? 1 : 2, bench.priv);
    bench.fetch(loop, 0, 3, false);
    bench.drain();
  }
}

// Fills complete back to back while lookups that miss keep both banks busy
static void case_full_buffer(Bench &bench) {
  bench.knobs.exc = 0;
  bench.knobs.fused = 0;
  bench.knobs.dual = 1.0;
  bench.knobs.group_gap = 0;
  bench.knobs.take_dec = 1.0;
  bench.knobs.take_uc = 1.0;
  for (unsigned round = 0; round < 20 && bench.error.empty(); round++) {
    for (unsigned k = 0; k < 7; k++) {
      FetchEntry &entry = bench.fetch(bench.random_block(32, 512), 0, 1);
      entry.allow_straddle = false;
      entry.one_group = true;
    }
    for (unsigned k = 0; k < 40; k++) {
      FetchEntry &even = bench.fetch(bench.random_block(32, 512) & ~uint64_t(32), 0, 1, false);
      even.allow_straddle = false;
      even.one_group = true;
      FetchEntry &odd = bench.fetch(bench.random_block(32, 512) | 32, 0, 1, false);
      odd.allow_straddle = false;
      odd.one_group = true;
    }
    bench.drain();
  }
}

// Fills and hits concentrated on a few sets, so that every escape point is used
static void case_replacement(Bench &bench) {
  bench.knobs.exc = 0;
  bench.knobs.crack = 0.1;
  for (unsigned round = 0; round < 300 && bench.error.empty(); round++) {
    bench.fetch(bench.random_block(2, 24), 0, bench.rng.range(2, 15));
    for (unsigned n = bench.rng.range(0, 6); n; n--) bench.refetch_known();
    bench.drain(bench.rng.below(8));
    if (round % 50 == 49) {
      bench.drain(12);
      bench.coarse_dis = !bench.coarse_dis;
      bench.idle(2);
    }
  }
  bench.coarse_dis = false;
}

static void case_backpressure(Bench &bench) {
  bench.knobs.take_uc = 0.15;
  bench.knobs.dual = 0.9;
  for (unsigned round = 0; round < 20 && bench.error.empty(); round++) {
    traffic(bench, 4, 8, 8);
    for (unsigned k = 0; k < 12; k++) bench.refetch_known();
    bench.hold_take = true;
    bench.idle(bench.rng.range(5, 30));
    bench.hold_take = false;
    bench.drain();
  }
}

// Reset in mid-traffic, then a lookup and a group in the first cycle after it
static void case_reset_traffic(Bench &bench) {
  for (unsigned round = 0; round < 12 && bench.error.empty(); round++) {
    traffic(bench, 4, 8, 8);
    for (unsigned k = 0; k < 6; k++) bench.refetch_known();
    bench.fetch(bench.random_block(8, 8), 0, 15);
    bench.idle(bench.rng.range(1, 6));
    bench.reset(bench.rng.range(1, 4));
    bench.known.clear();
    bench.knobs.group_gap = 0;
    bench.knobs.take_dec = 1.0;

    // A decode-path entry and a lookup, both presented in the first cycle
    FetchEntry first;
    first.ftq_idx = bench.next_idx;
    first.block = bench.random_block(8, 8);
    first.end_off = first.access_end = 9;
    first.first = true;
    first.allow_straddle = false;
    bench.next_idx = (bench.next_idx + 1) & 63;
    bench.first_pending = false;
    bench.to_decode(first);
    bench.known.push_back(first);
    bench.fetch(bench.random_block(8, 8), 0, 9);
    bench.drain();
    bench.refetch(first, 9);
    bench.drain();
    bench.knobs = Knobs();
  }
}

// Override of the first entry after a restart while its groups are on the
// decode path, then the same entry again as an ordinary one
static void case_first_override(Bench &bench) {
  bench.knobs.exc = 0;
  bench.knobs.crack = 0.3;
  bench.knobs.group_gap = 0.5;
  bench.knobs.take_dec = 0.6;
  for (unsigned round = 0; round < 40 && bench.error.empty(); round++) {
    bench.restart(false, 0, bench.priv);
    FetchEntry first;
    first.ftq_idx = bench.next_idx;
    first.block = bench.random_block(8, 8);
    first.start = bench.rng.below(4);
    first.end_off = first.access_end = bench.rng.range(first.start + 6, 15);
    first.first = true;
    first.allow_straddle = false;
    bench.next_idx = (bench.next_idx + 1) & 63;
    bench.first_pending = false;
    bench.to_decode(first);

    // No override in cycles 1 and 2 of a restart
    bench.idle(bench.rng.range(2, 5));
    bench.event.override = true;
    bench.event.ovr_idx = first.ftq_idx;
    bench.step();
    bench.drain();

    bench.refetch(first, first.end_off);
    bench.drain();
    bench.refetch(first, first.end_off);
    bench.drain();
  }
}

// A complete fill waits in a bank that lookups keep busy, and an override of
// a younger entry or a restart comes before it is written. The fill must be
// written and its key must hit afterwards.
static void kept_over(Bench &bench, bool by_restart) {
  bench.knobs.exc = 0;
  bench.knobs.fused = 0;
  bench.knobs.crack = 0;
  bench.knobs.dual = 1.0;
  bench.knobs.group_gap = 0;
  bench.knobs.take_uc = 1.0;
  bench.knobs.take_dec = 1.0;
  for (unsigned round = 0; round < 20 && bench.error.empty(); round++) {
    const uint64_t loop = bench.random_block(32, 4) & ~uint64_t(32);
    bench.fetch(loop, 0, 5).allow_straddle = false;
    bench.drain(10);

    // Fill a new block of the loop's set while the loop looks it up
    const uint64_t block = (uint64_t(round + 1) << 20) | (loop & 0x7ff);
    FetchEntry &fresh = bench.fetch(block, 0, 9);
    fresh.allow_straddle = false;
    const FetchEntry entry = fresh;
    for (unsigned k = 0; k < 60; k++) bench.fetch(loop, 0, 5, false);

    // Wait until the fill is complete, then override or restart
    const uint64_t start = bench.cycle;
    while (bench.error.empty() && bench.follower.waiting() == 0) {
      bench.step();
      if (bench.cycle - start > 200) {
        bench.error = "fill of " + uc_hex(Bench::key_of(entry)) + " did not become complete within 200 cycles";
        return;
      }
    }
    if (by_restart) {
      bench.restart(false, 0, bench.priv);
      for (unsigned k = 0; k < 20; k++) bench.fetch(loop, 0, 5, false);
    } else {
      // Name the next entry to be looked up, so that every held entry is
      // older, and discard the younger ones as the FTQ does
      const unsigned named = bench.fetches.empty() ? (bench.next_idx - 1) & 63 : bench.fetches.front().ftq_idx;
      while (bench.fetches.size() > 1) bench.fetches.pop_back();
      bench.next_idx = (named + 1) & 63;
      bench.event.override = true;
      bench.event.ovr_idx = named;
      bench.step();
      for (unsigned k = 0; k < 20; k++) bench.fetch(loop, 0, 5, false);
    }
    bench.drain();

    // Look the key up again
    bench.refetch(entry, entry.end_off);
    bench.drain();
    if (bench.error.empty() && !bench.follower.arrays.lookup(Bench::key_of(entry), entry.end_off, bench.priv).hit)
      bench.error = "entry " + uc_hex(Bench::key_of(entry)) + " of the kept fill is not present";
  }
}

// The queue takes the last or only group of a missed entry in the cycle of
// an override of a younger entry. The entry's fill must complete and be
// written, and its key must hit afterwards.
static void case_older_override(Bench &bench) {
  bench.knobs.exc = 0;
  bench.knobs.fused = 0;
  bench.knobs.crack = 0;
  bench.knobs.group_gap = 0;
  bench.knobs.take_dec = 1.0;
  const uint64_t other = bench.random_block(32, 4);
  unsigned wrapped = 0;
  for (unsigned round = 0; round < 40 && bench.error.empty(); round++) {
    // Pad with lookups near the wrap so that one round's entry is 63
    if (bench.next_idx >= 56 && bench.next_idx < 63) {
      while (bench.next_idx != 63) bench.fetch(other, 0, 7, false);
      bench.drain();
    }

    // Fetch a new block, then one to three younger entries
    const uint64_t block = (uint64_t(round + 1) << 20) | (uint64_t(bench.rng.below(32)) << 6) |
                           (uint64_t(bench.rng.below(2)) << 5);
    FetchEntry &fresh = bench.fetch(block, 0, bench.rng.range(2, 7));
    fresh.allow_straddle = false;
    fresh.one_group = bench.rng.chance(0.5);
    const FetchEntry entry = fresh;
    for (unsigned n = bench.rng.range(1, 3); n; n--) bench.fetch(other, 0, 7, false);
    const unsigned younger = (bench.next_idx - 1) & 63;
    if (younger < entry.ftq_idx) wrapped++;

    // Step until the entry's last group is presented and taken next
    const uint64_t start = bench.cycle;
    while (bench.error.empty() && !(bench.expected == entry.ftq_idx && !bench.groups.empty() &&
                                    bench.groups.front().ftq_idx == entry.ftq_idx &&
                                    bench.groups.front().entry_done)) {
      bench.step();
      if (bench.cycle - start > 200) {
        bench.error = "last group of " + uc_hex(Bench::key_of(entry)) + " not presented within 200 cycles";
        return;
      }
    }

    // Override the youngest entry in that cycle
    const uint64_t kept_before = bench.follower.counts.kept_older_groups;
    bench.event.override = true;
    bench.event.ovr_idx = younger;
    bench.step();
    if (bench.error.empty() && bench.follower.counts.kept_older_groups == kept_before)
      bench.error = "last group of entry " + std::to_string(entry.ftq_idx) + " not taken in the cycle of the override of " +
                    std::to_string(younger);
    bench.drain();

    // Look the key up again
    const uint64_t hits_before = bench.follower.counts.hits;
    bench.refetch(entry, entry.end_off);
    bench.drain();
    if (bench.error.empty() && bench.follower.counts.hits == hits_before)
      bench.error = "entry " + uc_hex(Bench::key_of(entry)) + " filled at an override of a younger entry does not hit";
  }
  if (bench.error.empty() && !wrapped) bench.error = "case not exercised: no override across the pointer wrap";
}

static void case_kept_override(Bench &bench) { kept_over(bench, false); }
static void case_kept_restart(Bench &bench) { kept_over(bench, true); }

static void case_random(Bench &bench) {
  for (unsigned round = 0; round < 400 && bench.error.empty(); round++) {
    bench.knobs.take_uc = bench.rng.chance(0.3) ? 0.3 : 0.9;
    bench.knobs.dual = bench.rng.chance(0.5) ? 0.9 : 0.3;
    const unsigned start = bench.rng.below(12);
    bench.fetch(bench.random_block(6, 12), start, bench.rng.range(start, 15));
    for (unsigned n = bench.rng.range(0, 5); n; n--) bench.refetch_known();
    for (unsigned k = bench.rng.range(0, 6); k; k--) bench.step();
    const unsigned pick = bench.rng.below(40);
    if (pick == 0) bench.restart(false, 0, bench.priv);
    if (pick == 1) bench.restart(true, bench.rng.below(3), bench.rng.chance(0.5) ? 3 : bench.rng.below(2));
    if (pick == 2 && bench.next_idx != bench.expected) {
      // Override the youngest entry, so that no younger work exists
      bench.event.override = true;
      bench.event.ovr_idx = (bench.next_idx - 1) & 63;
      bench.step();
    }
    if (pick == 3 || pick == 4) bench.invalidate(bench.known[bench.rng.below(unsigned(bench.known.size()))].block);
    if (pick == 5) {
      bench.drain();
      bench.uc_dis = !bench.uc_dis;
    }
    bench.drain(bench.rng.below(3));
  }
  bench.uc_dis = false;
  bench.drain();
}

int main(int argc, char **argv) {
  uint64_t seed = 1;
  unsigned fill_wait = 0;
  std::string coverage_path;
  std::vector<std::string> known;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (!std::strncmp(argv[i], "+known=", 7)) known.push_back(argv[i] + 7);
    if (!std::strncmp(argv[i], "+fill_wait=", 11)) fill_wait = unsigned(std::strtoul(argv[i] + 11, nullptr, 10));
    if (!std::strncmp(argv[i], "+coverage=", 10)) coverage_path = argv[i] + 10;
  }
  auto listed = [&known](const std::string &id) {
    for (const std::string &item : known)
      if (item == id) return true;
    return false;
  };
  Verilated::commandArgs(argc, argv);

  const std::vector<Case> cases = {
      {"hits", "hits and misses", case_hits_misses,
       [](const UcFollower::Counts &n) {
         return need(n.hits, "no hit") + need(n.miss_key, "no key miss") + need(n.miss_range, "no range miss") +
                need(n.miss_fused, "no fused-pair miss") + need(n.miss_priv, "no privilege miss") +
                need(n.rejected, "no rejected fill");
       }},
      {"two_way", "two-way entries", case_two_way,
       [](const UcFollower::Counts &n) {
         return need(n.two_way_fills, "no two-way fill") + need(n.hits, "no hit");
       }},
      {"dual", "two lookups per cycle", case_dual_lookup,
       [](const UcFollower::Counts &n) {
         return need(n.dual_lookups > n.same_block_lookups, "no pair of lookups in two banks") +
                need(n.same_block_lookups, "no pair of lookups of one block") +
                need(n.spill_keys, "no lookup 1 moved to key start 1 by a spilling hit");
       }},
      {"conflict", "fill under bank conflict", case_bank_conflict,
       [](const UcFollower::Counts &n) {
         return need(n.fills >= 20, "fills not written under conflict") + need(n.first_lookups, "no first lookup");
       }},
      {"inval", "invalidation racing a waiting fill", case_inval_race,
       [](const UcFollower::Counts &n) {
         return need(n.dropped_inval, "no waiting fill dropped by a notice") +
                need(n.inval_ways, "no entry invalidated by a notice");
       }},
      {"evict_race", "marked groups of an evicted line after its notice", case_evict_race,
       [](const UcFollower::Counts &n) {
         return need(n.evicted_groups, "no group marked as read before its line's eviction") +
                need(n.rejected, "no fill rejected");
       }},
      {"clear", "clear racing a fill", case_clear_race,
       [](const UcFollower::Counts &n) {
         return need(n.clears, "no clear") + need(n.dropped_clear, "no fill dropped by a clear");
       }},
      {"full", "full fill buffer", case_full_buffer,
       [](const UcFollower::Counts &n) { return need(n.dropped_full, "no fill dropped on a full buffer"); }},
      {"replace", "replacement and escape points", case_replacement,
       [](const UcFollower::Counts &n) {
         std::string missing = need(n.evictions, "no eviction") + need(n.replaced_keys, "no refill of a present key");
#if TB_COARSE_REPLACE_EN
         for (unsigned position = 0; position < 8; position++)
           if (!n.escape_seen[position]) missing += "escape point " + std::to_string(position) + " never used; ";
#endif
         return missing;
       }},
      {"backpressure", "output backpressure", case_backpressure,
       [](const UcFollower::Counts &n) {
         return need(n.held_offers, "no offer held") + need(n.pair_offers, "no pair offered");
       }},
      {"reset", "reset under traffic", case_reset_traffic,
       [](const UcFollower::Counts &n) { return need(n.resets, "no reset"); }},
      {"first_ovr", "override of the first entry after a restart", case_first_override,
       [](const UcFollower::Counts &n) {
         return need(n.lost_first_override, "no first-entry fill lost to its override") +
                need(n.fills, "no fill written") + need(n.hits, "no hit");
       }},
      {"random", "random traffic", case_random,
       [](const UcFollower::Counts &n) {
         return need(n.restarts, "no restart") + need(n.overrides, "no override") + need(n.hits, "no hit");
       }},
      {"kept_ovr", "complete fill kept over an override", case_kept_override,
       [](const UcFollower::Counts &n) {
         return need(n.kept_override, "no complete fill waiting at an override") +
                need(n.kept_written, "no kept fill written") + need(n.hits, "no hit");
       }},
      {"older_ovr", "last group of an older entry at an override", case_older_override,
       [](const UcFollower::Counts &n) {
         return need(n.kept_older_groups, "no group of an older entry taken in an override's cycle") +
                need(n.fills, "no fill written") + need(n.hits, "no hit");
       }},
      {"kept_rs", "complete fill kept over a restart", case_kept_restart,
       [](const UcFollower::Counts &n) {
         return need(n.kept_restart, "no complete fill waiting at a restart") +
                need(n.kept_written, "no kept fill written") + need(n.hits, "no hit");
       }},
  };

  unsigned passed = 0, failed = 0, known_seen = 0;
  Bench bench(seed);
  if (fill_wait) bench.follower.fill_wait_limit = fill_wait;
  std::printf("micro-op cache unit test, seed %llu, COARSE_REPLACE_EN %d, EPOCH_FILLS %d, HOLD_EPOCHS %d\n",
              (unsigned long long)seed, TB_COARSE_REPLACE_EN, TB_EPOCH_FILLS, TB_HOLD_EPOCHS);
  if (!uc_monitor_link().configured) {
    std::printf("FAIL monitor not bound to af_uop_cache\n0 passed, 1 failed\n");
    return 1;
  }
  for (const Case &item : cases) {
    std::printf("case %s\n", item.name);
    std::fflush(stdout);
    bench.error.clear();
    bench.follower.counts = UcFollower::Counts();
    bench.knobs = Knobs();
    bench.known.clear();
    bench.uc_dis = bench.coarse_dis = bench.hold_take = false;
    bench.event = Bench::Event();
    bench.follower.reset();
    bench.reset(bench.rng.range(2, 5));
    item.body(bench);
    const std::string missing = bench.error.empty() ? item.cover(bench.follower.counts) : "";
    if (!bench.error.empty() || !missing.empty()) {
      if (!bench.error.empty())
        std::printf("FAIL %s: %s\n", item.name, bench.error.c_str());
      else
        std::printf("FAIL %s: case not exercised: %s\n", item.name, missing.c_str());
      if (listed(item.id)) {
        std::printf("KNOWN ISSUE %s (listed, not counted as a failure)\n", item.id);
        known_seen++;
      } else {
        failed++;
      }
    } else {
      std::printf("PASS %s: %s\n", item.name, bench.follower.summary().c_str());
      passed++;
    }
    std::fflush(stdout);
  }

  // The controller must have held a winner and trained again at least once
#if TB_COARSE_REPLACE_EN
  const uint64_t controller_holds = bench.follower.arrays.controller.holds_started;
  const uint64_t controller_trainings = bench.follower.arrays.controller.trainings_started;
  if (controller_holds && controller_trainings) {
    std::printf("PASS controller: %llu holds, %llu trainings started\n", (unsigned long long)controller_holds,
                (unsigned long long)controller_trainings);
    passed++;
  } else {
    std::printf("FAIL controller: %llu holds, %llu trainings started, each needs at least one\n",
                (unsigned long long)controller_holds, (unsigned long long)controller_trainings);
    if (listed("controller")) {
      std::printf("KNOWN ISSUE controller (listed, not counted as a failure)\n");
      known_seen++;
    } else {
      failed++;
    }
  }
#endif
#if VM_COVERAGE
  if (!coverage_path.empty()) bench.context->coveragep()->write(coverage_path.c_str());
#endif
  if (known_seen) std::printf("%u known issues seen\n", known_seen);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
