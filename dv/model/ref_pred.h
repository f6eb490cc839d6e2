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
  unsigned end_off = 0, hw_len = 0, next_off = 0, kind = 0;
  bool taken = false;
  uint64_t target = 0;
  bool link_valid = false;
  unsigned link = 0;
  std::string str() const;
};

struct L0Request {
  bool valid = false;
  uint64_t block = 0;
  unsigned end_off = 0, hw_len = 0, next_off = 0, kind = 0;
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

  // Requests are compared in their own cycle and written at the end of the
  // next, judged on the entries as they are then.
  // Change flags of the requests presented, and the writes made at the end of this cycle
  L0Cycle outcome(const L0Request requests[3]) const;
  // The requests whose writes take effect at the end of this cycle
  const L0Request *writing() const { return pending_; }
  // Make this cycle's writes and register the requests presented
  L0Cycle step(const L0Request requests[3]);

  // Every block at most once, links consistent with the pointer range
  bool consistent(std::string &message) const;

 private:
  L0Entry entries_[kL0Entries];
  unsigned pointer_ = 0;
  L0Request pending_[3];

  L0Cycle apply(const L0Request requests[3]);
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

// Exit kinds and metadata fields
constexpr unsigned kKindNone = 0, kKindCond = 1, kKindJump = 2, kKindCall = 3, kKindRet = 4, kKindInd = 5;
constexpr uint32_t kMetaHistAdj = 1u << 7;
constexpr unsigned kMetaHistTop = 8;
constexpr uint32_t kMetaQuiet = 1u << 10;

// Exclusive OR of the n-bit chunks of history bits length-1:0
unsigned fold(uint64_t history, unsigned length, unsigned n);

struct BtbWay {
  bool valid = false;
  uint32_t tag = 0;
  unsigned off = 0, kind = 0, len = 1;
  uint64_t target = 0;
  bool operator==(const BtbWay &other) const;
};

struct TagSlot {
  bool valid = false;
  unsigned tag = 0, off = 0, ctr = 0;
  bool operator==(const TagSlot &other) const;
};

struct IttRow {
  bool valid = false;
  unsigned tag = 0;
  uint64_t target = 0;
  unsigned conf = 0;
  bool operator==(const IttRow &other) const;
};

constexpr unsigned kTaggedTables = 4;
constexpr unsigned kHistoryLength[kTaggedTables] = {8, 16, 32, 64};

// Row addresses of one block and history
struct TableIndex {
  unsigned bank = 0, set = 0, bim_row = 0, itt_row = 0, itt_tag = 0;
  uint32_t btb_tag = 0;
  unsigned tag_row[kTaggedTables] = {}, tag_tag[kTaggedTables] = {};
};
TableIndex table_index(uint64_t block, uint64_t history);

// Everything one lookup reads in one bank
struct TableRows {
  uint64_t block = 0, history = 0;
  TableIndex index;
  BtbWay ways[4];
  uint32_t bim = 0;
  TagSlot slots[kTaggedTables][2];
  bool useful[kTaggedTables][2] = {};
  IttRow itt;
};

// Direction at one offset
struct Direction {
  bool taken = false;
  int provider = -1, slot = 0;  // table, or -1 for the bimodal counter
  unsigned ctr = 0;
  bool alt_taken = false;
};

// Row packing as the RAMs hold it
void pack_btb_row(const BtbWay ways[4], uint32_t words[9]);
uint32_t pack_tag_row(const TagSlot slots[2]);
uint64_t pack_itt_row(const IttRow &row);

// Rows a training writes, each with its change flag
struct TrainWrite {
  unsigned bank = 0;
  bool btb = false;
  unsigned set = 0;
  BtbWay ways[4];
  bool rr_advance = false;
  bool bim = false;
  unsigned bim_row = 0;
  uint32_t bim_data = 0;
  bool tag[kTaggedTables] = {};
  unsigned tag_row[kTaggedTables] = {};
  TagSlot slots[kTaggedTables][2];
  bool useful[kTaggedTables] = {};
  bool useful_bits[kTaggedTables][2] = {};
  bool useful_clear = false;
  bool itt = false;
  unsigned itt_row = 0;
  IttRow itt_data;
  bool conditional = false;
  bool any() const;
};

// Resolved exit of a record
struct Exit {
  unsigned off = 0, len = 1, kind = 0;
  bool taken = false;
  uint64_t target = 0;
};

// BTB, bimodal, tagged and indirect tables of both banks
class RefTables {
 public:
  explicit RefTables(unsigned useful_reset_log = 14) : useful_reset_log_(useful_reset_log) {}
  void reset();
  TableRows read(uint64_t block, uint64_t history) const;
  // Useful bits as they are one cycle after the read
  void take_useful(TableRows &rows) const;
  Direction direction(const TableRows &rows, unsigned off) const;
  TrainWrite train(const TableRows &rows, const Exit &exit) const;
  void write(const TrainWrite &write);

  const BtbWay &way(unsigned bank, unsigned set, unsigned w) const { return btb_[bank][set][w]; }
  unsigned round_robin(unsigned bank) const { return round_robin_[bank]; }
  unsigned long conditional_trainings() const { return conditional_; }
  void set_way(unsigned bank, unsigned set, unsigned w, const BtbWay &way) { btb_[bank][set][w] = way; }
  void set_bimodal(unsigned bank, unsigned row, uint32_t value) { bim_[bank][row] = value; }
  void set_slot(unsigned bank, unsigned table, unsigned row, unsigned slot, const TagSlot &value, bool useful);
  void set_itt(unsigned bank, unsigned row, const IttRow &value) { itt_[bank][row] = value; }

 private:
  unsigned useful_reset_log_;
  BtbWay btb_[2][512][4];
  uint32_t bim_[2][512] = {};
  TagSlot tagged_[2][kTaggedTables][256][2];
  bool useful_[2][kTaggedTables][256][2] = {};
  IttRow itt_[2][128];
  unsigned round_robin_[2] = {};
  unsigned long conditional_ = 0;
};

// Return stack checkpoint
struct RasCheckpoint {
  unsigned top = 0, wptr = 0, sp = 0;
  unsigned pack() const { return (top & 127) | (wptr & 127) << 7 | (sp & 31) << 14; }
  static RasCheckpoint unpack(unsigned bits) { return {bits & 127, (bits >> 7) & 127, (bits >> 14) & 31}; }
  bool operator==(const RasCheckpoint &other) const { return pack() == other.pack(); }
};

constexpr unsigned kRasNone = 0, kRasPush = 1, kRasPop = 2;

// Committed stack and speculative pool
class RefRas {
 public:
  void reset();
  uint64_t top() const { return top_of(state); }
  uint64_t second() const;
  uint64_t top_of(const RasCheckpoint &checkpoint) const;
  bool live(unsigned slot_pointer) const;
  // Speculative operation on a state
  RasCheckpoint apply(const RasCheckpoint &from, unsigned op, uint64_t address);
  void commit(unsigned op, uint64_t address);

  RasCheckpoint state;
  unsigned bos = 0, committed_sp = 0;
  uint64_t committed[32] = {};
  uint64_t slot_address[64] = {};
  unsigned slot_link[64] = {};
  bool slot_link_valid[64] = {};
};

// Operation of an exit
unsigned ras_op(unsigned kind, bool taken);

// What P2 decides for one entry
struct Decision {
  bool exit = false;
  unsigned off = 0, len = 1;  // exit position and full length
  unsigned end_off = 15, kind = 0;
  bool taken = false;
  uint64_t target = 0;
  bool quiet = false;
  std::string str() const;
};
Decision decide(const RefTables &tables, const TableRows &rows, unsigned start_off, uint64_t ras_top);

// Compare of a P1 entry with its decision
struct Verdict {
  bool pass = true;
  unsigned end_off = 0, kind = 0;
  bool taken = false;
  uint64_t target = 0;
  // L0 request 2 of the override
  L0Request l0;
};
Verdict compare(uint64_t start_pc, unsigned end_off, bool taken, unsigned kind, uint64_t target, const Decision &decision);

// Record skip and training inputs
bool training_skipped(const UpdateRecord &record);
uint64_t lookup_history(const UpdateRecord &record);
Exit record_exit(const UpdateRecord &record);

struct FtqWrite {
  uint64_t start_pc = 0;
  unsigned end_off = 0;
  bool taken = false;
  unsigned kind = 0;
  uint64_t target = 0;
  uint32_t meta = 0;
  uint64_t hist = 0;
  unsigned ras = 0;
  // Model only: first halfword of a taken exit, its return-stack operation and push address
  uint64_t exit = 0;
  unsigned op = 0;
  uint64_t push = 0, ras_top = 0;
  bool operator==(const FtqWrite &other) const;
  bool operator!=(const FtqWrite &other) const { return !(*this == other); }
  std::string str() const;
};

// P2 on the pair that P1 wrote in the cycle before
struct PairVerdict {
  unsigned verify = 0;
  // QUIET of passed entry i in bit i, as on bpu_verify_quiet
  unsigned verify_quiet = 0;
  bool override = false;
  unsigned entry = 0;
  Decision decision;
  Verdict verdict;
  uint32_t meta = 0;
};
PairVerdict verify_pair(const RefTables &tables, const FtqWrite entries[2], const TableRows rows[2], unsigned count);

// P1 with its L0, return stack, speculative history and the FTQ checkpoints
class RefPredictor {
 public:
  explicit RefPredictor(bool dual_built = true) : dual_built_(dual_built) {}
  RefL0 l0;
  RefRas ras;
  RefTables tables;

  // An L0 write at the end of this cycle, after which port 1 compares all blocks
  void note_l0_write() { follow_valid_ = false; }
  bool follows_link() const { return follow_valid_; }

  void reset(uint64_t reset_pc);
  void flush(uint64_t target, uint64_t checkpoint, unsigned ras_checkpoint);
  void redirect(uint64_t target, uint64_t checkpoint, unsigned ras_checkpoint, uint64_t entry_start_pc,
                unsigned pc_off, unsigned hw_len, unsigned kind, bool taken);
  // Restart of P1 after an override of an entry with these checkpoints
  void restore(uint64_t target, uint64_t checkpoint, unsigned ras_checkpoint, uint64_t exit_pc, unsigned op,
               uint64_t push, bool taken);

  // The pair P1 writes in this cycle, from the entries before this cycle's write
  unsigned predict(bool dual_disabled, FtqWrite out[2]) const;
  // Accept the written pair at FTQ slot tail and tail + 1
  void advance(const FtqWrite *written, unsigned count, unsigned tail);

  uint64_t pc() const { return pc_; }
  uint64_t history() const { return history_; }
  bool written() const { return written_; }
  uint64_t checkpoint(unsigned slot) const { return checkpoints_[slot % kFtqSlots]; }
  unsigned ras_checkpoint(unsigned slot) const { return ras_checkpoints_[slot % kFtqSlots]; }

  // Counters
  unsigned long entries = 0, pairs = 0, hits1 = 0, hits2 = 0;

 private:
  bool dual_built_;
  uint64_t pc_ = 0, history_ = 0;
  bool written_ = false;
  bool follow_valid_ = false;
  uint64_t checkpoints_[kFtqSlots] = {};
  unsigned ras_checkpoints_[kFtqSlots] = {};

  FtqWrite from_entry(uint64_t start_pc, const L0Lookup &lookup, uint64_t history) const;
};

// Address of the first halfword of an entry's taken exit
uint64_t exit_pc(const L0Entry &entry);
// Address after the exit instruction, which a call pushes
uint64_t after_exit(const L0Entry &entry);

}  // namespace afref

#endif
