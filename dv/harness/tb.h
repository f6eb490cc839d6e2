// Top-level testbench models

#ifndef AF_TB_H
#define AF_TB_H

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "ref_decode.h"

class Vaf_ifu;

static const uint64_t PC_MASK = (1ull << 39) - 1;

// Sparse physical memory behind the L2
struct Memory {
  uint64_t ram_base = 0x80000000ull;
  uint64_t ram_size = 16ull << 20;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages;

  bool in_ram(uint64_t pa) const { return pa >= ram_base && pa < ram_base + ram_size; }
  uint8_t read8(uint64_t pa) const;
  void write8(uint64_t pa, uint8_t value);
  uint64_t read(uint64_t pa, unsigned bytes) const;
  void write(uint64_t pa, uint64_t value, unsigned bytes);
  void clear() { pages.clear(); }
};

struct Program {
  std::string name;
  uint64_t entry = 0;
  struct Segment {
    uint64_t addr;
    std::vector<uint8_t> bytes;
  };
  std::vector<Segment> segments;
  std::map<std::string, uint64_t> symbols;

  bool load_elf(const std::string &path, std::string &error);
  void load_into(Memory &memory) const;
};

enum FlushKind { FLUSH_NONE = -1, FLUSH_TRAP = 0, FLUSH_FENCEI = 1, FLUSH_XLATE = 2 };

struct Store {
  uint64_t addr;
  uint64_t data;
  unsigned bytes;
};

// One committed instruction or one trapping instruction of the oracle stream
struct OracleInst {
  uint64_t pc = 0;
  uint32_t raw = 0;
  unsigned len = 0;
  unsigned priv = 3;
  bool exception = false;
  std::string cause;
  uint64_t tval = 0;
  unsigned fetch_exc = 0;
  bool exc_hi = false;
  int flush = FLUSH_NONE;
  bool satp_write = false;
  uint64_t satp = 0;
  uint64_t next_pc = 0;
  unsigned next_priv = 3;
  std::vector<Store> stores;
};

bool parse_oracle(const std::string &path, const Program &program, std::vector<OracleInst> &stream,
                  std::string &error);

struct Rng {
  std::mt19937_64 engine;
  explicit Rng(uint64_t seed) : engine(seed) {}
  unsigned below(unsigned n) { return n ? unsigned(engine() % n) : 0; }
  unsigned range(unsigned lo, unsigned hi) { return lo + below(hi - lo + 1); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(engine) < p; }
};

struct RunConfig {
  std::string program;
  uint64_t seed = 1;
  bool rand_init = false;
  bool mid_reset = false;
  bool boot_flush = false;
  bool fast = false;
  bool refill_align = false;
  bool restart_log = false;
  bool measure = false;
  bool ctrl_toggle = false;
  bool walk = false;
  bool stall = false;
  unsigned hit_latency_add = 0;
  std::string mode_name() const;
};

// Refill history of one line as seen at the AXI port
struct LineState {
  bool filled = false;
  uint64_t filled_cycle = 0;
  unsigned outstanding = 0;
};

// AXI4 read slave
class L2Model {
 public:
  L2Model(Memory &memory, Rng &rng, const RunConfig &config) : memory_(memory), rng_(rng), config_(config) {}
  std::set<uint64_t> slverr_lines, decerr_lines;
  std::vector<uint64_t> accepted_lines;
  std::string error;
  uint64_t last_beat_cycle = 0;
  void reset();
  void drive(Vaf_ifu *top, uint64_t cycle);
  void observe(Vaf_ifu *top, uint64_t cycle);
  void fence(uint64_t cycle);
  bool line_present(uint64_t line, uint64_t cycle) const;
  std::string line_story(uint64_t line) const;
  bool burst_in_flight() const { return !bursts_.empty(); }
  bool last_beat_next() const;

 private:
  struct Burst {
    unsigned id;
    uint64_t addr;
    unsigned beat;
    uint64_t ready;
    uint64_t ar_cycle;
    bool failed;
    uint8_t data[64];
    unsigned resp[4];
  };
  Memory &memory_;
  Rng &rng_;
  const RunConfig &config_;
  std::vector<Burst> bursts_;
  std::unordered_map<uint64_t, LineState> lines_;
  bool fenced_ = false;
  uint64_t fence_cycle_ = 0;
  int presented_ = -1;
  bool arready_ = false;
  bool ar_waiting_ = false;
  uint64_t ar_waiting_line_ = 0;
};

// ITLB with Sv39 walks through the program's own page tables
class ItlbModel {
 public:
  ItlbModel(Memory &memory, Rng &rng, const RunConfig &config, int latency)
      : memory_(memory), rng_(rng), config_(config), latency_(latency) {}
  uint64_t satp = 0;
  struct Answer {
    uint64_t asked;
    uint64_t vpn;
    unsigned status;
  };
  std::vector<Answer> answers;
  void reset();
  void drive(Vaf_ifu *top, uint64_t cycle);
  void observe(Vaf_ifu *top, uint64_t cycle);
  unsigned walk(uint64_t vpn, unsigned priv, uint64_t &ppn) const { return walk_with(satp, vpn, priv, ppn); }
  unsigned walk_with(uint64_t root, uint64_t vpn, unsigned priv, uint64_t &ppn) const;

 private:
  struct Response {
    uint64_t due;
    unsigned status;
    uint64_t ppn;
    uint64_t vpn;
    uint64_t asked;
  };
  Memory &memory_;
  Rng &rng_;
  const RunConfig &config_;
  int latency_;
  std::deque<Response> pipe_;
  std::unordered_map<uint64_t, uint64_t> miss_until_;
};

// Restart latency limits of the instruction cache and micro-op cache hit classes
static const unsigned HIT_LATENCY_LIMIT = 8;
static const unsigned UC_LATENCY_LIMIT = 5;

// Instruction cache hit restarts by target: any halfword but 15, and halfword 15
enum HitTarget { TARGET_OTHER = 0, TARGET_HW15 = 1 };

struct LatencyStats {
  unsigned hit_worst = 0, hit_count = 0, all_worst = 0, all_count = 0;
  unsigned over_limit = 0, refetched = 0, ftq_full = 0, itlb_nonhit = 0, itlb_unasked = 0;
  std::string hit_where, all_where, first_over;

  // A known issue may raise the bound of one target class above the limit
  unsigned bound[2] = {HIT_LATENCY_LIMIT, HIT_LATENCY_LIMIT};
  unsigned target_worst[2] = {0, 0}, target_count[2] = {0, 0}, over_bound = 0;
  std::string target_where[2], first_over_bound;
  unsigned uc_worst = 0, uc_count = 0, uc_over = 0, uc_misses = 0;
  std::string uc_where, uc_first_over;
  bool uc_monitored = false;
};

// Wires of the performance monitor in the cycle just clocked. The seen flags
// tell which parts of the monitor are bound in this build.
struct PerfSample {
  bool bpu_seen = false, uc_seen = false, ovr_seen = false;
  unsigned wr_valid = 0, wr_taken = 0, wr_l0_hit = 0;
  unsigned ovr_valid = 0, ovr_idx = 0, restart = 0, restart_flush = 0, restart_idx = 0;
  unsigned uc_lookup = 0, uc_first = 0, uc_hit = 0, uc_offer = 0, uc_take = 0, uc_uops = 0, uc_spill = 0, ic_inv = 0;

  // Internal restarts of the entry boundary check, by the path of the failing
  // entry, and the offers of the cycle before
  bool bnd_seen = false;
  unsigned bnd_decode = 0, bnd_uc = 0, bnd_unmatched = 0;
  unsigned prev_dec_valid = 0, prev_dec_idx = 0, prev_uc_valid = 0, prev_uc_idx = 0;
  std::map<uint64_t, unsigned> bnd_targets;
  void clear_cycle() {
    ovr_valid = ovr_idx = restart = restart_flush = restart_idx = 0;
    wr_valid = wr_taken = wr_l0_hit = uc_lookup = uc_first = uc_hit = uc_offer = uc_take = uc_uops = 0;
    uc_spill = ic_inv = 0;
  }
};
PerfSample &perf_sample();

// Measurement run state. Loop heads are program symbols: af_perf_taken_head
// for the taken-prediction loop and af_perf_uops_NAME for each kernel.
static const unsigned KERNEL_WARM_ITERS = 64;
static const unsigned KERNEL_ITERS = 256;
static const unsigned TAKEN_WARM_ITERS = 300;
static const unsigned TAKEN_WINDOW_CYCLES = 10000;

struct Kernel {
  std::string name;
  uint64_t head = 0;
  unsigned seen = 0;
  uint64_t start_cycle = 0, start_uops = 0, end_cycle = 0, end_uops = 0;
  uint64_t start_uc_uops = 0, end_uc_uops = 0;
};

struct PerfRun {
  std::vector<Kernel> kernels;
  bool taken_loop = false;
  uint64_t taken_head = 0;
  unsigned taken_seen = 0;
  bool taken_started = false, taken_after = false;
  uint64_t taken_start = 0, taken_count = 0, taken_cycles = 0, taken_writes = 0, taken_l0_hits = 0;
  uint64_t taken_overrides = 0;
};

// One measured figure against its limit
struct Figure {
  std::string key, text;
  bool measured = false;
  bool above_zero = false;
  bool at_most = false;
  double value = 0, limit = 0;
  std::string note;
};

// A per-program prediction check: the events it judged and the faults among
// them, with the first fault described
struct FaultCheck {
  unsigned checked = 0, faults = 0;
  std::string first, note;
};

// Back end: rename, resolution, commit and the register port
class BackEnd {
 public:
  BackEnd(const std::vector<OracleInst> &stream, Memory &memory, ItlbModel &itlb, L2Model &l2, Rng &rng,
          const RunConfig &config, LatencyStats &latency)
      : stream_(stream), memory_(memory), itlb_(itlb), l2_(l2), rng_(rng), config_(config), latency_(latency) {}
  std::string error;
  uint64_t last_progress = 0;
  unsigned uops = 0, discarded = 0, redirects = 0, flushes = 0, commits = 0, reg_checks = 0, on_last_beat = 0;
  size_t pos = 0;
  PerfRun *perf = nullptr;
  unsigned uc_lookups = 0, uc_hits = 0, uc_entries = 0;
  uint64_t uc_uops = 0;

  // Cover points of the micro-op cache programs
  unsigned cover_spill_hits = 0, cover_inv_reads = 0, cover_fencei_hits = 0;

  // P2 overrides, and those of the first entry after a restart by the path
  // that its first lookup chose
  unsigned overrides = 0, first_overrides_uc = 0, first_overrides_decode = 0;

  // First-entry overrides after restarts to the addresses that a program names
  // through af_first_ovr_at_NAME symbols
  std::map<uint64_t, unsigned> first_override_targets;

  // Returns at af_ret_at_NAME symbols, which must resolve as predicted once
  // each has run RETURN_WARMUP times since the last reset
  struct ReturnCheck {
    std::string name;
    unsigned since_reset = 0;
    FaultCheck result;
  };
  static const unsigned RETURN_WARMUP = 4;
  std::map<uint64_t, ReturnCheck> return_checks;

  // Jumps at af_redirect_at_NAME symbols, redirected at every execution even
  // when predicted right, after 4, 16 and 32 cycles in turn, with the number
  // of executions redirected so far
  std::map<uint64_t, unsigned> redirect_marks;
  uint64_t last_uc_offer = 0;
  bool done() const { return pos >= stream_.size(); }
  void perf_cycle(const PerfSample &sample, uint64_t cycle);
  void reset(uint64_t cycle);
  void boot_flush(uint64_t target) { boot_target_ = target; }
  void drive(Vaf_ifu *top, uint64_t cycle);
  void observe(Vaf_ifu *top, uint64_t cycle);

  // Redirect, flush and commit inputs with random fields while rst_n is low,
  // which the block must ignore
  unsigned reset_noise_cycles = 0;
  void drive_reset_noise(Vaf_ifu *top, Rng &noise);

 private:
  enum Mode { ON_PATH, WAIT_REDIRECT, WAIT_FLUSH };
  struct Entry {
    unsigned idx;
    bool closed = false;
    bool complete = false;
    uint64_t ready = 0;
    unsigned off = 0, hw_len = 0, kind = 0;
    bool taken = false;
    uint64_t target = 0;
  };
  struct Restart {
    bool valid = false;
    bool flush = false;
    uint64_t ready = 0;
    unsigned kind = 0, idx = 0, off = 0, hw_len = 0, priv = 3;
    bool taken = false;
    uint64_t target = 0;
    bool satp_write = false;
    uint64_t satp = 0;
    bool align_decided = false;
    bool align = false;
    uint64_t align_deadline = 0;
  };
  struct RegOp {
    bool write;
    unsigned addr;
    uint32_t wdata;
  };

  const std::vector<OracleInst> &stream_;
  Memory &memory_;
  ItlbModel &itlb_;
  L2Model &l2_;
  Rng &rng_;
  const RunConfig &config_;
  LatencyStats &latency_;

  Mode mode_ = ON_PATH;
  unsigned sub_ = 0;
  std::deque<Entry> entries_;
  int expect_idx_ = -1;
  Restart pending_;
  bool presented_ = false;
  bool presented_flush_ = false;
  uint64_t boot_target_ = 0;
  uint64_t reset_cycle_ = 0;
  bool ready_ = false;
  uint64_t stall_until_ = 0;

  bool lat_active_ = false;
  bool lat_boot_ = false;
  uint64_t lat_start_ = 0;
  size_t lat_ar_mark_ = 0;
  size_t lat_itlb_mark_ = 0;
  bool lat_present_ = false;
  bool lat_ftq_full_ = false;
  uint64_t lat_lines_[2] = {0, 0};
  std::string lat_story_;
  uint64_t lat_vpns_[2] = {0, 0};
  unsigned lat_parts_ = 0;
  enum UcClass { UC_NONE, UC_LOOKUP, UC_HIT, UC_MISS };
  UcClass lat_uc_ = UC_NONE;
  uint64_t lat_uc_cycle_ = 0;

  // First entry of the latest restart, while its override may still come
  bool first_open_ = false;
  unsigned first_idx_ = 0;
  uint64_t first_cycle_ = 0;
  uint64_t first_target_ = 0;
  UcClass first_uc_ = UC_NONE;
  uint64_t first_uc_cycle_ = 0;

  // Restarts presented around the clear walk
  unsigned walk_flushes_ = 0;
  uint64_t walk_flush_at_[3] = {0, 0, 0};
  uint64_t walk_flush_target_[3] = {0, 0, 0};
  unsigned walk_flush_priv_[3] = {3, 3, 3};

  std::deque<RegOp> reg_queue_;
  bool reg_wait_ = false;
  RegOp reg_current_{};
  uint32_t ctrl_ = 0;
  uint64_t next_reg_ = 0;

  void check_uop(Vaf_ifu *top, unsigned lane, uint64_t cycle);
  void note_head(uint64_t pc, uint64_t cycle);
  void note_override(const PerfSample &sample, uint64_t cycle);
  unsigned commit_delay() { return config_.measure ? 1 : config_.fast ? 2 : rng_.range(1, 30); }
  void start_latency(uint64_t cycle);
  void end_latency(uint64_t cycle);
  void fail(uint64_t cycle, const std::string &what);
  static unsigned branch_kind(uint32_t inst);
  uint32_t reg_expect(const RegOp &op, bool &err) const;
};

// A reference-model check that follows the design through bound monitors.
// Each check registers itself once with tb_register_check, and the run loop
// calls it at the start of a run, at every reset, after every cycle and at
// the end of a passing run.
class TbCheck {
 public:
  virtual ~TbCheck() {}
  virtual void begin(const RunConfig &config, Memory &memory) = 0;
  // A check that translates fetch addresses also takes the ITLB model
  virtual void begin(const RunConfig &config, Memory &memory, const ItlbModel &itlb) {
    (void)itlb;
    begin(config, memory);
  }
  // Symbols of the program, for checks that a program asks for by name
  virtual void program(const Program &program) { (void)program; }
  virtual void reset() = 0;
  virtual bool failed(std::string &message) = 0;
  virtual std::string summary() = 0;
  // Results of the checks that the program asked for, by key
  virtual void fault_checks(std::map<std::string, FaultCheck> &checks) { (void)checks; }
};

std::vector<TbCheck *> &tb_checks();
bool tb_register_check(TbCheck *check);

// Cover counts that checks add to during a run, by cover point name
std::map<std::string, unsigned> &tb_covers();

#endif
