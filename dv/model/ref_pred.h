// Reference model of the prediction side

#ifndef AFREF_REF_PRED_H
#define AFREF_REF_PRED_H

#include <cstdint>
#include <string>

namespace afref {

constexpr unsigned kL0Entries = 64;
constexpr unsigned kFtqSlots = 32;
constexpr uint64_t kPcMask = (1ull << 39) - 1;
constexpr uint64_t kBlockMask = (1ull << 34) - 1;
constexpr unsigned kUpdateBits = 251;

inline uint64_t block_of(uint64_t pc) { return (pc >> 5) & kBlockMask; }
inline unsigned offset_of(uint64_t pc) { return unsigned(pc >> 1) & 15; }
inline uint64_t block_pc(uint64_t block, unsigned offset) { return ((block << 5) | (offset << 1)) & kPcMask; }

// Global history after a taken exit at pc
uint64_t history_shift(uint64_t history, uint64_t pc);

struct L0Entry {
  bool valid = false;
  uint64_t block = 0;
  unsigned end_off = 0, hw_len = 0, kind = 0;
  bool taken = false;
  uint64_t target = 0;
  bool link_valid = false;
  unsigned link = 0;
  std::string str() const;
};

struct L0Request {
  bool valid = false;
  uint64_t block = 0;
  unsigned end_off = 0, hw_len = 0, kind = 0;
  bool taken = false;
  uint64_t target = 0;
  std::string str() const;
};

struct L0Write {
  bool valid = false;
  unsigned index = 0;
  bool alloc = false;
};

// Outcome of one cycle's write requests: 0 and 1 are the update records, 2 is P2
struct L0Cycle {
  bool change[2] = {false, false};
  int update_source = -1;
  L0Write write[2];
  bool update_lost = false;
  // The two ports name one entry, which the placement rule never allows
  bool conflict = false;
  unsigned pointer_next = 0;
};

struct L0Lookup {
  bool hit = false;
  unsigned index = 0;
};

class RefL0 {
 public:
  void reset();
  const L0Entry &entry(unsigned index) const { return entries_[index]; }
  unsigned pointer() const { return pointer_; }

  // Port 1 by comparing every block, or by reading one entry
  L0Lookup lookup(uint64_t block, unsigned offset) const;
  L0Lookup read(unsigned index, uint64_t block, unsigned offset) const;
  // Port 2 from a port-1 result
  L0Lookup follow(const L0Lookup &first, bool enabled) const;

  bool would_change(const L0Request &request) const;
  L0Cycle evaluate(const L0Request requests[3]) const;
  L0Cycle step(const L0Request requests[3]);

  // Every block at most once, links consistent with the pointer range
  bool consistent(std::string &message) const;

 private:
  L0Entry entries_[kL0Entries];
  unsigned pointer_ = 0;

  int find(uint64_t block) const;
  int lowest_invalid(int skip) const;
  L0Entry image(const L0Request &request) const;
  bool same_fields(const L0Entry &a, const L0Entry &b) const;
};

// One record of the update queue (fields as in the shared definitions)
struct UpdateRecord {
  uint64_t start_pc = 0;
  unsigned end_off = 0;
  bool pred_taken = false;
  unsigned pred_kind = 0;
  uint64_t pred_target = 0;
  uint32_t meta = 0;
  uint64_t hist = 0;
  unsigned ras = 0;
  bool taken = false;
  unsigned off = 0, hw_len = 0, kind = 0;
  uint64_t target = 0;

  // From a packed vector, record 0 at bit 0
  static UpdateRecord unpack(const uint32_t *words, unsigned first_bit);
  std::string str() const;
};

// L0 write request of a committed record, or none
L0Request training_request(const UpdateRecord &record);

struct FtqWrite {
  uint64_t start_pc = 0;
  unsigned end_off = 0;
  bool taken = false;
  unsigned kind = 0;
  uint64_t target = 0;
  uint32_t meta = 0;
  uint64_t hist = 0;
  // Model only: first halfword of a taken exit, for the history
  uint64_t exit = 0;
  bool operator==(const FtqWrite &other) const;
  bool operator!=(const FtqWrite &other) const { return !(*this == other); }
  std::string str() const;
};

// P1 with its L0, speculative history and the FTQ checkpoints
class RefPredictor {
 public:
  explicit RefPredictor(bool dual_built = true) : dual_built_(dual_built) {}
  RefL0 l0;

  void reset(uint64_t reset_pc);
  void flush(uint64_t target, uint64_t checkpoint);
  void redirect(uint64_t target, uint64_t checkpoint, uint64_t entry_start_pc, unsigned pc_off, bool taken);

  // The pair P1 writes in this cycle, from the entries before this cycle's write
  unsigned predict(bool dual_disabled, FtqWrite out[2]) const;
  // Accept the written pair at FTQ slot tail and tail + 1
  void advance(const FtqWrite *written, unsigned count, unsigned tail);

  uint64_t pc() const { return pc_; }
  uint64_t history() const { return history_; }
  bool written() const { return written_; }
  uint64_t checkpoint(unsigned slot) const { return checkpoints_[slot % kFtqSlots]; }

  // Counters
  unsigned long entries = 0, pairs = 0, hits1 = 0, hits2 = 0;

 private:
  bool dual_built_;
  uint64_t pc_ = 0, history_ = 0;
  bool written_ = false;
  uint64_t checkpoints_[kFtqSlots] = {};

  FtqWrite from_entry(uint64_t start_pc, const L0Lookup &lookup, uint64_t history) const;
};

// Address of the first halfword of an entry's taken exit
uint64_t exit_pc(const L0Entry &entry);

}  // namespace afref

#endif
