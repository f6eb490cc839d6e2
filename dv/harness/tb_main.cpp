// Top-level testbench

#include <chrono>
#include <cstdio>
#include <cstring>
#include <map>
#include <memory>

#include "Vaf_ifu.h"
#include "tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

#ifndef TB_ITLB_LATENCY
#define TB_ITLB_LATENCY 1
#endif
#ifndef TB_UOP_CACHE_EN
#define TB_UOP_CACHE_EN 1
#endif
#ifndef TB_REFILL_ALIGN
#define TB_REFILL_ALIGN 1
#endif

static const uint64_t WATCHDOG_CYCLES = 20000;
static const uint64_t RUN_LIMIT_CYCLES = 2000000;

static std::string g_coverage_dir;
static int g_argc;
static char **g_argv;
static std::string g_trace_dir;
static uint64_t g_trace_from = 0, g_trace_to = ~0ull;
static bool g_restart_log = false;
static unsigned g_hit_latency_add = 0;

std::vector<TbCheck *> &tb_checks() {
  static std::vector<TbCheck *> checks;
  return checks;
}

bool tb_register_check(TbCheck *check) {
  tb_checks().push_back(check);
  return true;
}

std::map<std::string, unsigned> &tb_covers() {
  static std::map<std::string, unsigned> covers;
  return covers;
}

PerfSample &perf_sample() {
  static PerfSample sample;
  return sample;
}

// Called by the performance monitor at every clock edge out of reset
extern "C" void af_perf_bpu(int valid, int taken, int l0_hit) {
  PerfSample &sample = perf_sample();
  sample.bpu_seen = true;
  sample.wr_valid = unsigned(valid);
  sample.wr_taken = unsigned(taken);
  sample.wr_l0_hit = unsigned(l0_hit);
}

extern "C" void af_perf_ovr(int ovr_valid, int ovr_idx, int restart, int flush, int restart_idx) {
  PerfSample &sample = perf_sample();
  sample.ovr_seen = true;
  sample.ovr_valid = unsigned(ovr_valid);
  sample.ovr_idx = unsigned(ovr_idx);
  sample.restart = unsigned(restart);
  sample.restart_flush = unsigned(flush);
  sample.restart_idx = unsigned(restart_idx);
}

extern "C" void af_perf_uc(int lookup, int first, int hit, int offer, int take, int uops, int spill, int inv) {
  PerfSample &sample = perf_sample();
  sample.uc_seen = true;
  sample.uc_lookup = unsigned(lookup);
  sample.uc_first = unsigned(first);
  sample.uc_hit = unsigned(hit);
  sample.uc_offer = unsigned(offer);
  sample.uc_take = unsigned(take);
  sample.uc_uops = unsigned(uops);
  sample.uc_spill = unsigned(spill);
  sample.ic_inv = unsigned(inv);
}

// Called by the performance monitor at every clock edge out of reset. The
// internal restart is registered, so the failing entry was offered in the
// cycle before it.
extern "C" void af_perf_bnd(int bnd_valid, int bnd_idx, int dec_valid, int dec_idx, int uc_valid, int uc_idx,
                            long long bnd_target) {
  PerfSample &sample = perf_sample();
  sample.bnd_seen = true;
  if (bnd_valid) {
    sample.bnd_targets[uint64_t(bnd_target) & PC_MASK]++;
    const unsigned entry = unsigned(bnd_idx) & 31;
    if (sample.prev_dec_valid && (sample.prev_dec_idx & 31) == entry)
      sample.bnd_decode++;
    else if (((sample.prev_uc_valid & 1) && (sample.prev_uc_idx & 31) == entry) ||
             ((sample.prev_uc_valid & 2) && ((sample.prev_uc_idx >> 6) & 31) == entry))
      sample.bnd_uc++;
    else
      sample.bnd_unmatched++;
  }
  sample.prev_dec_valid = unsigned(dec_valid);
  sample.prev_dec_idx = unsigned(dec_idx);
  sample.prev_uc_valid = unsigned(uc_valid);
  sample.prev_uc_idx = unsigned(uc_idx);
}

struct RunResult {
  bool pass = false;
  std::string message;
  unsigned on_last_beat = 0;
  std::vector<Figure> figures;
  std::map<std::string, unsigned> covers;
  std::map<std::string, FaultCheck> faults;
};

// Turn the measurement state of a run into figures against their limits
static void measure_figures(const RunConfig &config, const PerfRun &perf, const PerfSample &sample,
                            std::vector<Figure> &figures) {
  char text[200];
  if (perf.taken_loop) {
    Figure figure;
    figure.key = "taken-rate";
    figure.limit = 1.8;
    if (!sample.bpu_seen) {
      figure.note = "the performance monitor is not bound";
    } else if (!perf.taken_started) {
      figure.note = "the loop ran " + std::to_string(perf.taken_seen) + " iterations, fewer than the warm-up";
    } else if (!perf.taken_after || perf.taken_cycles != TAKEN_WINDOW_CYCLES) {
      figure.note = "the loop ended inside the window";
    } else {
      figure.measured = true;
      figure.value = double(perf.taken_count) / double(perf.taken_cycles);
      snprintf(text, sizeof text, "%lu taken FTQ writes in %lu cycles, %lu of %lu writes from L0 hits",
               (unsigned long)perf.taken_count, (unsigned long)perf.taken_cycles, (unsigned long)perf.taken_l0_hits,
               (unsigned long)perf.taken_writes);
      figure.note = text;
    }
    figure.text = "taken predictions per cycle, " + config.program;
    figures.push_back(figure);

    // P2 must pass every entry of the L0-resident loop, with no override
    Figure overrides;
    overrides.key = "taken-overrides";
    overrides.at_most = true;
    overrides.limit = 0;
    overrides.text = "P2 overrides in the taken-prediction window, " + config.program;
    if (!sample.ovr_seen) {
      overrides.note = "the performance monitor sees no override wires";
    } else if (figure.measured) {
      overrides.measured = true;
      overrides.value = double(perf.taken_overrides);
      snprintf(text, sizeof text, "%lu overrides in %lu cycles", (unsigned long)perf.taken_overrides,
               (unsigned long)perf.taken_cycles);
      overrides.note = text;
    } else {
      overrides.note = figure.note;
    }
    figures.push_back(overrides);
  }
  for (const Kernel &kernel : perf.kernels) {
    Figure figure;
    figure.key = "uop-rate:" + kernel.name;
    figure.limit = 7.0;
    figure.text = "micro-ops per cycle, kernel " + kernel.name;
    if (kernel.seen < KERNEL_WARM_ITERS + KERNEL_ITERS + 1) {
      figure.note = "the kernel ran " + std::to_string(kernel.seen) + " iterations, fewer than " +
                    std::to_string(KERNEL_WARM_ITERS + KERNEL_ITERS + 1);
    } else {
      figure.measured = true;
      figure.value = double(kernel.end_uops - kernel.start_uops) / double(kernel.end_cycle - kernel.start_cycle);
      snprintf(text, sizeof text, "%lu micro-ops in %lu cycles", (unsigned long)(kernel.end_uops - kernel.start_uops),
               (unsigned long)(kernel.end_cycle - kernel.start_cycle));
      figure.note = text;
    }
    figures.push_back(figure);

    // The kernel must reach delivery from the micro-op cache to count as resident
    Figure resident;
    resident.key = "uc-resident:" + kernel.name;
    resident.text = "share of micro-ops from the micro-op cache, kernel " + kernel.name;
    resident.above_zero = true;
    if (!TB_UOP_CACHE_EN) continue;
    if (!sample.uc_seen) {
      resident.note = "the performance monitor sees no micro-op cache wires in this build";
    } else if (figure.measured) {
      resident.measured = true;
      const uint64_t total = kernel.end_uops - kernel.start_uops;
      resident.value = double(kernel.end_uc_uops - kernel.start_uc_uops) / double(total);
      snprintf(text, sizeof text, "%lu of %lu micro-ops taken from the micro-op cache path",
               (unsigned long)(kernel.end_uc_uops - kernel.start_uc_uops), (unsigned long)total);
      resident.note = text;
    } else {
      resident.note = figure.note;
    }
    figures.push_back(resident);
  }
}

static void set_reset_inputs(Vaf_ifu *top) {
  top->redir_valid = 0;
  top->flush_valid = 0;
  top->cmt_valid = 0;
  top->m_axi_arready = 0;
  top->m_axi_rvalid = 0;
  top->itlb_resp_valid = 0;
  top->s_reg_valid = 0;
  top->m_uop_ready = 0;
}

static RunResult run_one(const RunConfig &config, const std::string &dir, LatencyStats &latency) {
  RunResult result;
  Program program;
  std::string error;
  if (!program.load_elf(dir + "/" + config.program + ".elf", error)) {
    result.message = error;
    return result;
  }
  std::vector<OracleInst> stream;
  if (!parse_oracle(dir + "/" + config.program + ".log", program, stream, error)) {
    result.message = error;
    return result;
  }

  Memory memory;
  program.load_into(memory);
  Rng rng(config.seed);
  L2Model l2(memory, rng, config);
  ItlbModel itlb(memory, rng, config, TB_ITLB_LATENCY);
  BackEnd backend(stream, memory, itlb, l2, rng, config, latency);
  PerfRun perf;
  for (const auto &symbol : program.symbols) {
    if (symbol.first.compare(0, 13, "af_l2_slverr_") == 0) l2.slverr_lines.insert(symbol.second >> 6);
    if (symbol.first.compare(0, 13, "af_l2_decerr_") == 0) l2.decerr_lines.insert(symbol.second >> 6);
    if (symbol.first == "af_perf_taken_head") {
      perf.taken_loop = true;
      perf.taken_head = symbol.second & PC_MASK;
    }
    if (symbol.first.compare(0, 16, "af_first_ovr_at_") == 0)
      backend.first_override_targets[symbol.second & PC_MASK] = 0;
    if (symbol.first.compare(0, 10, "af_ret_at_") == 0)
      backend.return_checks[symbol.second & PC_MASK].name = symbol.first.substr(10);
    if (symbol.first.compare(0, 15, "af_redirect_at_") == 0) backend.redirect_marks[symbol.second & PC_MASK] = 0;
    if (symbol.first.compare(0, 13, "af_perf_uops_") == 0) {
      Kernel kernel;
      kernel.name = symbol.first.substr(13);
      kernel.head = symbol.second & PC_MASK;
      perf.kernels.push_back(kernel);
    }
  }
  if (config.measure) backend.perf = &perf;
  PerfSample &sample = perf_sample();
  sample = PerfSample();

  // Random initial state for this run, or as the command line asks
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(g_argc, g_argv);
  context->fatalOnError(false);
  if (config.rand_init) {
    context->randReset(2);
    context->randSeed(int(config.seed & 0x7fffffff));
  }
  auto top = std::make_unique<Vaf_ifu>(context.get(), "top");
#if VM_COVERAGE
  // Write this run's coverage before the model is deleted
  struct CoverageWrite {
    VerilatedContext *context;
    std::string path;
    ~CoverageWrite() {
      if (!path.empty()) context->coveragep()->write(path);
    }
  } coverage_write{context.get(), g_coverage_dir.empty() ? std::string()
                                                         : g_coverage_dir + "/" + config.program + "_" +
                                                               std::to_string(config.seed) + ".dat"};
#endif

  // Waveform of this run, when asked for
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace;
  if (!g_trace_dir.empty()) {
    context->traceEverOn(true);
    trace = std::make_unique<VerilatedVcdC>();
    top->trace(trace.get(), 99);
    const std::string path = g_trace_dir + "/" + config.program + "_" + std::to_string(config.seed) + ".vcd";
    trace->open(path.c_str());
    printf("  tracing cycles %lu to %lu into %s\n", (unsigned long)g_trace_from, (unsigned long)g_trace_to,
           path.c_str());
  }
#endif

  top->reset_pc = config.boot_flush ? 0 : (program.entry & PC_MASK);
  if (config.boot_flush) backend.boot_flush(program.entry);

  uint64_t cycle = 0;
  uint64_t reset_until = rng.range(3, 8);
  bool mid_reset_done = !config.mid_reset;
  bool in_mid_reset = false;
  Rng noise(config.seed ^ 0x9e3779b97f4a7c15ull);
  const size_t mid_reset_pos = stream.size() / 2;
  uint64_t next_report = 50000;
  tb_covers().clear();
  for (TbCheck *check : tb_checks()) {
    check->begin(config, memory, itlb);
    check->program(program);
  }

  while (true) {
    const bool in_reset = cycle < reset_until;
    top->clk = 0;
    top->rst_n = !in_reset;
    if (in_reset) {
      if (cycle + 1 == reset_until) {
        memory.clear();
        program.load_into(memory);
        l2.reset();
        itlb.reset();
        backend.reset(cycle + 1);
        for (TbCheck *check : tb_checks()) check->reset();
      }
      set_reset_inputs(top.get());
      if (in_mid_reset) backend.drive_reset_noise(top.get(), noise);
      top->eval();
    } else {
      l2.drive(top.get(), cycle);
      itlb.drive(top.get(), cycle);
      backend.drive(top.get(), cycle);
      top->eval();
      l2.observe(top.get(), cycle);
      itlb.observe(top.get(), cycle);
      backend.observe(top.get(), cycle);
    }
#if VM_TRACE
    if (trace && cycle >= g_trace_from && cycle <= g_trace_to) trace->dump(2 * cycle);
#endif
    sample.clear_cycle();
    top->clk = 1;
    top->eval();
#if VM_TRACE
    if (trace && cycle >= g_trace_from && cycle <= g_trace_to) trace->dump(2 * cycle + 1);
#endif
    if (!in_reset) backend.perf_cycle(sample, cycle);
    context->timeInc(1);
    cycle++;
    if (cycle >= reset_until) in_mid_reset = false;

    // Stop on the first failed check
    if (context->gotError()) {
      result.message = "assertion failed at cycle " + std::to_string(cycle - 1);
      return result;
    }
    if (!l2.error.empty()) {
      result.message = l2.error;
      return result;
    }
    if (!backend.error.empty()) {
      result.message = backend.error;
      return result;
    }
    for (TbCheck *check : tb_checks()) {
      std::string message;
      if (check->failed(message)) {
        result.message = message;
        return result;
      }
    }
    if (backend.done()) break;
    if (!in_reset && cycle - backend.last_progress > WATCHDOG_CYCLES) {
      result.message = "watchdog: no correct-path micro-op for " + std::to_string(WATCHDOG_CYCLES) +
                       " cycles at cycle " + std::to_string(cycle) + ", oracle item " + std::to_string(backend.pos) +
                       " of " + std::to_string(stream.size());
      return result;
    }
    if (cycle > RUN_LIMIT_CYCLES) {
      result.message = "run limit of " + std::to_string(RUN_LIMIT_CYCLES) + " cycles reached";
      return result;
    }
    if (cycle >= next_report) {
      printf("  ... cycle %lu, %zu of %zu instructions\n", (unsigned long)cycle, backend.pos, stream.size());
      fflush(stdout);
      next_report += 50000;
    }

    // Reset in mid-traffic once, with the back end driving its inputs throughout
    if (!mid_reset_done && backend.pos >= mid_reset_pos) {
      mid_reset_done = true;
      in_mid_reset = true;
      reset_until = cycle + rng.range(1, 6);
    }
  }

  char text[320];
  snprintf(text, sizeof text,
           "%lu cycles, %zu instructions, %u micro-ops, %u discarded, %u redirects, %u flushes, %u commits, %u "
           "register checks, %u restarts on a last beat",
           (unsigned long)cycle, stream.size(), backend.uops, backend.discarded, backend.redirects, backend.flushes,
           backend.commits, backend.reg_checks, backend.on_last_beat);
  result.on_last_beat = backend.on_last_beat;
  result.message = text;
  if (config.mid_reset)
    result.message += "; " + std::to_string(backend.reset_noise_cycles) +
                      " reset cycles with redirect, flush or commit inputs driven";
  if (sample.uc_seen)
    result.message += "; micro-op cache " + std::to_string(backend.uc_hits) + " hits of " +
                      std::to_string(backend.uc_lookups) + " lookups, " + std::to_string(backend.uc_entries) +
                      " entries delivered";
  if (sample.uc_seen) latency.uc_monitored = true;
  char overrides[160];
  snprintf(overrides, sizeof overrides, "; %u overrides, %u of a first entry (%u micro-op cache path, %u decode path)",
           backend.overrides, backend.first_overrides_uc + backend.first_overrides_decode, backend.first_overrides_uc,
           backend.first_overrides_decode);
  if (sample.ovr_seen) result.message += overrides;
  if (sample.bnd_decode + sample.bnd_uc + sample.bnd_unmatched)
    result.message += "; " + std::to_string(sample.bnd_decode + sample.bnd_uc + sample.bnd_unmatched) +
                      " entry boundary restarts (" + std::to_string(sample.bnd_decode) + " decode path, " +
                      std::to_string(sample.bnd_uc) + " micro-op cache path, " +
                      std::to_string(sample.bnd_unmatched) + " with no offer of the entry)";

  // A run with a reset in mid-traffic fails when that reset never came
  if (config.mid_reset && backend.reset_noise_cycles == 0) {
    result.message += "; the reset in mid-traffic never came";
    return result;
  }

  // A program that is meant to cause overrides fails a run without one
  if (program.symbols.count("af_expect_override") && (!sample.ovr_seen || backend.overrides == 0)) {
    result.message += sample.ovr_seen ? "; no P2 override in a program that expects them"
                                      : "; the performance monitor sees no override wires";
    return result;
  }

  // Cover points that the program asks for through af_cover_NAME symbols
  std::map<std::string, unsigned> counts = {{"spill_hit", backend.cover_spill_hits},
                                             {"evict_read", backend.cover_inv_reads},
                                             {"fencei_hits", backend.cover_fencei_hits},
                                             {"first_ovr_uc", backend.first_overrides_uc},
                                             {"first_ovr_dec", backend.first_overrides_decode},
                                             {"bnd_dec", sample.bnd_decode},
                                             {"bnd_uc", sample.bnd_uc}};
  for (const auto &cover : tb_covers()) counts[cover.first] += cover.second;
  for (const auto &symbol : program.symbols)
    if (symbol.first.compare(0, 9, "af_cover_") == 0) result.covers[symbol.first.substr(9)] = counts[symbol.first.substr(9)];
  for (const auto &symbol : program.symbols) {
    if (symbol.first.compare(0, 16, "af_first_ovr_at_") == 0)
      result.covers[symbol.first.substr(3)] = backend.first_override_targets[symbol.second & PC_MASK];
    if (symbol.first.compare(0, 10, "af_bnd_at_") == 0) {
      const auto found = sample.bnd_targets.find(symbol.second & PC_MASK);
      result.covers[symbol.first.substr(3)] = found == sample.bnd_targets.end() ? 0 : found->second;
    }
  }
  if (config.measure) measure_figures(config, perf, sample, result.figures);
  for (const auto &marked : backend.return_checks) result.faults["ret:" + marked.second.name] = marked.second.result;
  for (TbCheck *check : tb_checks()) {
    const std::string line = check->summary();
    if (!line.empty()) result.message += "; " + line;
    check->fault_checks(result.faults);
  }
  result.pass = true;
  return result;
}

int main(int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  std::string dir;
  std::vector<std::string> programs;
  std::vector<std::string> fast_programs;
  std::set<std::string> align_programs;
  std::vector<std::string> measure_programs;
  std::set<std::string> toggle_programs;
  std::set<std::string> walk_programs;
  std::set<std::string> stall_programs;
  std::set<std::string> known;
  std::string only;
  uint64_t only_seed = 0;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--dir") && i + 1 < argc) {
      dir = argv[++i];
    } else if (!strcmp(argv[i], "--fast") && i + 1 < argc) {
      fast_programs.push_back(argv[++i]);
    } else if (!strcmp(argv[i], "--align") && i + 1 < argc) {
      align_programs.insert(argv[++i]);
    } else if (!strcmp(argv[i], "--coverage-dir") && i + 1 < argc) {
      g_coverage_dir = argv[++i];
    } else if (!strcmp(argv[i], "--measure") && i + 1 < argc) {
      measure_programs.push_back(argv[++i]);
    } else if (!strcmp(argv[i], "--toggle") && i + 1 < argc) {
      toggle_programs.insert(argv[++i]);
    } else if (!strcmp(argv[i], "--walk") && i + 1 < argc) {
      walk_programs.insert(argv[++i]);
    } else if (!strcmp(argv[i], "--stall") && i + 1 < argc) {
      stall_programs.insert(argv[++i]);
    } else if (!strcmp(argv[i], "--known") && i + 1 < argc) {
      known.insert(argv[++i]);
    } else if (!strcmp(argv[i], "--only") && i + 1 < argc) {
      only = argv[++i];
    } else if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      only_seed = std::stoull(argv[++i]);
    } else if (!strcmp(argv[i], "--hit-latency-add") && i + 1 < argc) {
      g_hit_latency_add = unsigned(std::stoul(argv[++i]));
    } else if (!strcmp(argv[i], "--restart-log")) {
      g_restart_log = true;
    } else if (!strcmp(argv[i], "--trace") && i + 1 < argc) {
      g_trace_dir = argv[++i];
    } else if (!strcmp(argv[i], "--trace-window") && i + 2 < argc) {
      g_trace_from = std::stoull(argv[++i]);
      g_trace_to = std::stoull(argv[++i]);
    } else if (argv[i][0] != '+') {
      programs.push_back(argv[i]);
    }
  }

  // Known latency figures, by target class
  LatencyStats latency;
  bool bad_known = false;
  for (const std::string &item : known) {
    if (item != "latency" && item.compare(0, 8, "latency:") != 0) continue;
    const size_t colon = item.find(':', 8);
    const std::string target = colon == std::string::npos ? "" : item.substr(8, colon - 8);
    const unsigned cycles = colon == std::string::npos ? 0 : unsigned(strtoul(item.c_str() + colon + 1, nullptr, 10));
    if ((target != "hw15" && target != "other") || cycles <= HIT_LATENCY_LIMIT) {
      fprintf(stderr, "--known %s: give a known latency as latency:hw15:CYCLES or latency:other:CYCLES, above %u\n",
              item.c_str(), HIT_LATENCY_LIMIT);
      bad_known = true;
      continue;
    }
    latency.bound[target == "hw15" ? TARGET_HW15 : TARGET_OTHER] = cycles;
  }
  if (bad_known) return 2;
  if (dir.empty() || programs.empty()) {
    fprintf(stderr,
            "usage: %s --dir DIR [--fast PROGRAM]... [--align PROGRAM]... [--measure PROGRAM]... [--toggle PROGRAM]... "
            "[--walk PROGRAM]... [--stall PROGRAM]... [--known PROGRAM:SEED|latency:hw15:CYCLES|latency:other:CYCLES|"
            "uc-latency|taken-rate|taken-overrides|uop-rate[:KERNEL]|cover:NAME|check:NAME]... [--only PROGRAM] [--seed N] "
            "[--hit-latency-add CYCLES] [--restart-log] [--trace DIR [--trace-window FROM TO]] PROGRAM...\n",
            argv[0]);
    return 2;
  }
#if !VM_TRACE
  if (!g_trace_dir.empty()) {
    fprintf(stderr, "--trace needs a model built with tracing (TOP_TRACE=1)\n");
    return 2;
  }
#endif

  // Two random runs per program, one of them from a random state with resets and
  // with restarts held for a last beat, and fast runs
  std::vector<RunConfig> runs;
  uint64_t seed = 1000;
  auto add_random_runs = [&](const std::string &name) {
    RunConfig plain;
    plain.program = name;
    plain.seed = seed++;
    plain.refill_align = align_programs.count(name) != 0;
    plain.ctrl_toggle = toggle_programs.count(name) != 0;
    plain.walk = walk_programs.count(name) != 0;
    plain.stall = stall_programs.count(name) != 0;
    RunConfig harsh = plain;
    plain.boot_flush = plain.walk;
    harsh.seed = seed;
    harsh.rand_init = true;
    harsh.mid_reset = true;
    harsh.boot_flush = true;
    harsh.refill_align = TB_REFILL_ALIGN;
    seed++;
    if (!only.empty() && name != only) return;
    runs.push_back(plain);
    runs.push_back(harsh);
  };
  for (const std::string &name : programs)
    if (!stall_programs.count(name)) add_random_runs(name);
  for (const std::string &name : fast_programs) {
    RunConfig fast;
    fast.program = name;
    fast.seed = seed++;
    if (!only.empty() && name != only) continue;
    fast.fast = true;
    fast.ctrl_toggle = toggle_programs.count(name) != 0;
    fast.walk = walk_programs.count(name) != 0;
    fast.stall = stall_programs.count(name) != 0;
    runs.push_back(fast);
  }

  // Measurement runs: rename always ready, commit one cycle after delivery
  for (const std::string &name : measure_programs) {
    RunConfig measure;
    measure.program = name;
    measure.seed = seed++;
    if (!only.empty() && name != only) continue;
    measure.fast = true;
    measure.measure = true;
    runs.push_back(measure);
  }

  // Stall programs take the last seeds, so that adding one moves no other run's seed
  for (const std::string &name : programs)
    if (stall_programs.count(name)) add_random_runs(name);

  // Keep only the run asked for
  if (only_seed) {
    std::vector<RunConfig> kept;
    for (const RunConfig &config : runs)
      if (config.seed == only_seed) kept.push_back(config);
    runs = kept;
  }
  if (runs.empty()) {
    printf("FAIL no run matches the selection\n0 passed, 1 failed\n");
    return 1;
  }
  for (RunConfig &config : runs) {
    config.restart_log = g_restart_log;
    config.hit_latency_add = g_hit_latency_add;
  }
  printf("%zu runs\n", runs.size());
  if (g_hit_latency_add)
    printf("every instruction-cache hit restart latency is counted %u cycles longer than measured\n",
           g_hit_latency_add);
  fflush(stdout);

  std::vector<Figure> figures;
  std::map<std::string, unsigned> covers;
  std::map<std::string, FaultCheck> faults;
  unsigned passed = 0, failed = 0, on_last_beat = 0, known_seen = 0;
  bool aligned_runs = false;
  const auto start = std::chrono::steady_clock::now();
  for (const RunConfig &config : runs) {
    printf("run %s seed %lu %s\n", config.program.c_str(), (unsigned long)config.seed, config.mode_name().c_str());
    fflush(stdout);
    const RunResult result = run_one(config, dir, latency);
    printf("%s %s seed %lu: %s\n", result.pass ? "PASS" : "FAIL", config.program.c_str(),
           (unsigned long)config.seed, result.message.c_str());
    fflush(stdout);
    const std::string run_key = config.program + ":" + std::to_string(config.seed);
    if (!result.pass && known.count(run_key)) {
      printf("KNOWN ISSUE %s (listed, not counted as a failure)\n", run_key.c_str());
      known_seen++;
    } else {
      (result.pass ? passed : failed)++;
    }
    on_last_beat += result.on_last_beat;
    aligned_runs |= config.refill_align;
    if (config.measure && !result.pass) {
      Figure figure;
      figure.key = "measure";
      figure.text = "measurement run " + config.program;
      figure.note = "the run failed";
      figures.push_back(figure);
    }
    figures.insert(figures.end(), result.figures.begin(), result.figures.end());
    for (const auto &cover : result.covers) covers[cover.first] += cover.second;
    for (const auto &check : result.faults) {
      FaultCheck &sum = faults[check.first];
      sum.checked += check.second.checked;
      sum.faults += check.second.faults;
      if (sum.first.empty() && !check.second.first.empty())
        sum.first = config.program + " seed " + std::to_string(config.seed) + ", " + check.second.first;
      if (!check.second.note.empty())
        sum.note += (sum.note.empty() ? "" : "; ") + config.program + " seed " + std::to_string(config.seed) + ": " +
                    check.second.note;
    }
  }

  // Restart latency against the instruction-cache hit limit, and against the
  // bound of a known issue for each target class
  const unsigned limit = HIT_LATENCY_LIMIT;
  printf("restart latency, instruction-cache hit: worst %u cycles over %u restarts (limit %u)%s%s\n",
         latency.hit_worst, latency.hit_count, limit, latency.hit_count ? ", at " : "", latency.hit_where.c_str());
  static const char *const target_names[2] = {"targets at other halfwords", "targets at halfword 15"};
  for (unsigned target = 0; target < 2; target++)
    printf("restart latency, instruction-cache hit, %s: worst %u cycles over %u restarts (bound %u)%s%s\n",
           target_names[target], latency.target_worst[target], latency.target_count[target], latency.bound[target],
           latency.target_count[target] ? ", at " : "", latency.target_where[target].c_str());
  printf("restart latency, all restarts: worst %u cycles over %u restarts%s%s\n", latency.all_worst,
         latency.all_count, latency.all_count ? ", at " : "", latency.all_where.c_str());
  printf("restart latency, hit restarts over the limit: %u%s%s; over their bound: %u%s%s\n", latency.over_limit,
         latency.over_limit ? ", first at " : "", latency.first_over.c_str(), latency.over_bound,
         latency.over_bound ? ", first at " : "", latency.first_over_bound.c_str());
  printf("restarts not counted as hits with the target lines present: %u ITLB miss or fault, %u without an ITLB "
         "lookup, %u line fetched again, %u FTQ without two free entries\n",
         latency.itlb_nonhit, latency.itlb_unasked, latency.refetched, latency.ftq_full);
  if (latency.hit_count == 0) {
    printf("FAIL latency: no instruction-cache hit restart was measured\n");
    failed++;
  } else if (latency.over_bound) {
    printf("FAIL latency: %u instruction-cache hit restarts over their bound, first at %s\n", latency.over_bound,
           latency.first_over_bound.c_str());
    failed++;
  } else if (latency.over_limit) {
    printf("KNOWN ISSUE latency: instruction-cache hit restart took %u cycles, within the known bounds of %u (%s) "
           "and %u (%s) (listed, not counted as a failure)\n",
           latency.hit_worst, latency.bound[TARGET_OTHER], target_names[TARGET_OTHER], latency.bound[TARGET_HW15],
           target_names[TARGET_HW15]);
    known_seen++;
  } else {
    passed++;
  }

  // Restart latency against the micro-op cache hit limit
  const unsigned uc_limit = UC_LATENCY_LIMIT;
  const bool uc_built = TB_UOP_CACHE_EN;
  if (uc_built) {
    printf("restart latency, micro-op cache hit: worst %u cycles over %u restarts (limit %u)%s%s\n", latency.uc_worst,
           latency.uc_count, uc_limit, latency.uc_count ? ", at " : "", latency.uc_where.c_str());
    printf("restart latency, micro-op cache hit restarts over the limit: %u%s%s; first lookups that missed: %u\n",
           latency.uc_over, latency.uc_over ? ", first at " : "", latency.uc_first_over.c_str(), latency.uc_misses);
    std::string problem;
    if (!latency.uc_monitored)
      problem = "not measured, the performance monitor sees no micro-op cache wires in this build";
    else if (latency.uc_count == 0)
      problem = "no micro-op cache hit restart was measured";
    else if (latency.uc_worst > uc_limit)
      problem = "micro-op cache hit restart took " + std::to_string(latency.uc_worst) + " cycles";
    if (problem.empty()) {
      passed++;
    } else if (known.count("uc-latency")) {
      printf("KNOWN ISSUE uc-latency: %s (listed, not counted as a failure)\n", problem.c_str());
      known_seen++;
    } else {
      printf("FAIL uc-latency: %s\n", problem.c_str());
      failed++;
    }
  } else {
    printf("restart latency, micro-op cache hit: not applicable, the micro-op cache is not built\n");
  }

  // Measured targets, each with its limit
  for (const Figure &figure : figures) {
    const bool met = figure.measured && (figure.above_zero ? figure.value > 0
                                         : figure.at_most  ? figure.value <= figure.limit
                                                           : figure.value >= figure.limit);
    char value[64];
    snprintf(value, sizeof value, !figure.measured ? "not measured" : figure.at_most ? "%.0f" : "%.2f", figure.value);
    char limit[64];
    snprintf(limit, sizeof limit, figure.above_zero ? "above 0" : figure.at_most ? "at most %.0f" : "%.1f",
             figure.limit);
    if (figure.key == "measure") {
      printf("%s: %s, so its figures are not measured (counted above)\n", figure.text.c_str(), figure.note.c_str());
      continue;
    }
    printf("%s: %s (limit %s), %s\n", figure.text.c_str(), value, limit, figure.note.c_str());
    const std::string family = figure.key.substr(0, figure.key.find(':'));
    if (met) {
      printf("PASS %s\n", figure.key.c_str());
      passed++;
    } else if (known.count(figure.key) || known.count(family)) {
      printf("KNOWN ISSUE %s: %s, limit %s (listed, not counted as a failure)\n", figure.key.c_str(), value, limit);
      known_seen++;
    } else {
      printf("FAIL %s: %s, limit %s\n", figure.key.c_str(), value, limit);
      failed++;
    }
  }

  // Cover points, summed over the runs of the programs that ask for them. All
  // but first_ovr_dec, bnd_dec, first_ovr_at_NAME and bnd_at_NAME need the
  // micro-op cache.
  for (const auto &cover : covers) {
    printf("cover %s: %u\n", cover.first.c_str(), cover.second);
    if (!TB_UOP_CACHE_EN && cover.first != "first_ovr_dec" && cover.first != "bnd_dec" &&
        cover.first.compare(0, 13, "first_ovr_at_") != 0 && cover.first.compare(0, 7, "bnd_at_") != 0)
      continue;
    if (cover.second) {
      passed++;
    } else if (known.count("cover:" + cover.first)) {
      printf("KNOWN ISSUE cover:%s never seen (listed, not counted as a failure)\n", cover.first.c_str());
      known_seen++;
    } else {
      printf("FAIL cover: %s never seen\n", cover.first.c_str());
      failed++;
    }
  }

  // Prediction checks that programs ask for, summed over their passing runs.
  // A check that judged nothing fails, as it showed nothing.
  for (const auto &check : faults) {
    const FaultCheck &sum = check.second;
    printf("check %s: %u judged, %u faults%s%s\n", check.first.c_str(), sum.checked, sum.faults,
           sum.first.empty() ? "" : ", first at ", sum.first.c_str());
    if (!sum.note.empty()) printf("  %s\n", sum.note.c_str());
    std::string problem;
    if (sum.checked == 0)
      problem = "nothing was judged";
    else if (sum.faults)
      problem = std::to_string(sum.faults) + " faults";
    if (problem.empty()) {
      printf("PASS check:%s\n", check.first.c_str());
      passed++;
    } else if (known.count("check:" + check.first)) {
      printf("KNOWN ISSUE check:%s: %s (listed, not counted as a failure)\n", check.first.c_str(), problem.c_str());
      known_seen++;
    } else {
      printf("FAIL check:%s: %s\n", check.first.c_str(), problem.c_str());
      failed++;
    }
  }

  // Cover point: a restart in the cycle of a burst's last beat
  if (aligned_runs) {
    printf("restarts presented with a last beat: %u\n", on_last_beat);
    if (on_last_beat == 0) {
      printf("FAIL cover: no restart was presented in the cycle of a last beat\n");
      failed++;
    } else {
      passed++;
    }
  }

  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  if (known_seen) printf("%u known issues seen\n", known_seen);
  printf("%u passed, %u failed (%.1f s)\n", passed, failed, seconds);
  return failed ? 1 : 0;
}
