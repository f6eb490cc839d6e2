// Reference model of the prediction side

#include "ref_pred.h"

#include <cstdio>

namespace afref {

uint64_t history_shift(uint64_t history, uint64_t pc) {
  unsigned fold = 0;
  for (unsigned k = 0; k <= 18; k++) fold ^= unsigned(pc >> (2 * k + 1)) & 3;
  return (history << 2) | fold;
}

std::string L0Entry::str() const {
  char text[200];
  snprintf(text, sizeof text, "valid %d block %09llx end %u len %u kind %u taken %d target %010llx link %d/%u", valid,
           (unsigned long long)block, end_off, hw_len, kind, taken, (unsigned long long)target, link_valid, link);
  return text;
}

std::string L0Request::str() const {
  char text[160];
  snprintf(text, sizeof text, "block %09llx end %u len %u kind %u taken %d target %010llx",
           (unsigned long long)block, end_off, hw_len, kind, taken, (unsigned long long)target);
  return text;
}

void RefL0::reset() {
  for (L0Entry &entry : entries_) entry = L0Entry();
  pointer_ = 0;
}

int RefL0::lowest_invalid(int skip) const {
  for (unsigned i = 0; i < kL0Entries; i++)
    if (!entries_[i].valid && int(i) != skip) return int(i);
  return -1;
}

int RefL0::find(uint64_t block) const {
  for (unsigned i = 0; i < kL0Entries; i++)
    if (entries_[i].valid && entries_[i].block == block) return int(i);
  return -1;
}

L0Lookup RefL0::lookup(uint64_t block, unsigned offset) const {
  L0Lookup result;
  const int index = find(block);
  if (index >= 0 && offset <= entries_[index].end_off) {
    result.hit = true;
    result.index = unsigned(index);
  }
  return result;
}

L0Lookup RefL0::read(unsigned index, uint64_t block, unsigned offset) const {
  L0Lookup result;
  const L0Entry &entry = entries_[index % kL0Entries];
  if (entry.valid && entry.block == block && offset <= entry.end_off) {
    result.hit = true;
    result.index = index % kL0Entries;
  }
  return result;
}

L0Lookup RefL0::follow(const L0Lookup &first, bool enabled) const {
  L0Lookup result;
  if (!enabled || !first.hit) return result;
  const L0Entry &source = entries_[first.index];
  const bool exit_known = source.taken || source.end_off == 15;
  if (!exit_known || !source.link_valid) return result;
  return read(source.link, block_of(source.target), offset_of(source.target));
}

L0Entry RefL0::image(const L0Request &request) const {
  L0Entry entry;
  entry.valid = true;
  entry.block = request.block & kBlockMask;
  entry.end_off = request.end_off & 15;
  entry.hw_len = request.hw_len & 7;
  entry.kind = request.kind & 7;
  entry.taken = request.taken;
  entry.target = request.target & kPcMask;
  const int link = find(block_of(entry.target));
  entry.link_valid = link >= 0;
  entry.link = link >= 0 ? unsigned(link) : 0;
  return entry;
}

bool RefL0::same_fields(const L0Entry &a, const L0Entry &b) const {
  return a.end_off == b.end_off && a.hw_len == b.hw_len && a.kind == b.kind && a.taken == b.taken &&
         a.target == b.target && a.link_valid == b.link_valid && (!a.link_valid || a.link == b.link);
}

bool RefL0::would_change(const L0Request &request) const {
  if (!request.valid) return false;
  const int hit = find(request.block & kBlockMask);
  if (hit < 0) return true;
  return !same_fields(entries_[hit], image(request));
}

L0Cycle RefL0::evaluate(const L0Request requests[3]) const {
  L0Cycle result;
  for (int i = 0; i < 2; i++) result.change[i] = would_change(requests[i]);
  if (requests[0].valid && result.change[0])
    result.update_source = 0;
  else if (requests[1].valid && result.change[1])
    result.update_source = 1;
  const bool p2_writes = would_change(requests[2]);

  // Drop the update write that P2 beats on the same block
  if (result.update_source >= 0 && p2_writes &&
      (requests[result.update_source].block & kBlockMask) == (requests[2].block & kBlockMask)) {
    result.update_lost = true;
    result.update_source = -1;
  }

  // Place P2 first. Its victim from the pointer skips the entry that the update hits.
  const L0Request *update = result.update_source >= 0 ? &requests[result.update_source] : nullptr;
  const int update_hit = update ? find(update->block & kBlockMask) : -1;
  unsigned pointer = pointer_;
  bool p2_from_pointer = false;
  if (p2_writes) {
    L0Write &write = result.write[1];
    write.valid = true;
    const int hit = find(requests[2].block & kBlockMask);
    if (hit >= 0) {
      write.index = unsigned(hit);
    } else {
      write.alloc = true;
      const int invalid = lowest_invalid(-1);
      if (invalid >= 0) {
        write.index = unsigned(invalid);
      } else {
        write.index = pointer;
        if (update_hit == int(pointer)) write.index = (pointer + 1) % kL0Entries;
        p2_from_pointer = true;
        pointer = (write.index + 1) % kL0Entries;
      }
    }
  }

  // Then the update, whose victim skips P2's entry
  if (update) {
    L0Write &write = result.write[0];
    write.valid = true;
    const int p2_entry = p2_writes ? int(result.write[1].index) : -1;
    if (update_hit >= 0) {
      write.index = unsigned(update_hit);
    } else {
      write.alloc = true;
      const int invalid = lowest_invalid(p2_entry);
      if (invalid >= 0) {
        write.index = unsigned(invalid);
      } else {
        if (p2_from_pointer)
          write.index = (result.write[1].index + 1) % kL0Entries;
        else if (int(pointer) == p2_entry)
          write.index = (pointer + 1) % kL0Entries;
        else
          write.index = pointer;
        pointer = (write.index + 1) % kL0Entries;
      }
    }
  }
  result.pointer_next = pointer;
  if (result.write[0].valid && result.write[1].valid && result.write[0].index == result.write[1].index)
    result.conflict = true;
  return result;
}

L0Cycle RefL0::step(const L0Request requests[3]) {
  const L0Cycle result = evaluate(requests);
  const L0Request *sources[2] = {result.update_source >= 0 ? &requests[result.update_source] : nullptr,
                                 result.write[1].valid ? &requests[2] : nullptr};

  // Form both images from the entries before the write
  L0Entry images[2];
  for (int port = 0; port < 2; port++)
    if (result.write[port].valid) images[port] = image(*sources[port]);

  // Clear every link that names a victim of this cycle, new links included
  for (int port = 0; port < 2; port++) {
    if (!result.write[port].valid || !result.write[port].alloc) continue;
    const unsigned victim = result.write[port].index;
    for (L0Entry &entry : entries_)
      if (entry.link_valid && entry.link == victim) entry.link_valid = false;
    for (L0Entry &image : images)
      if (image.link_valid && image.link == victim) image.link_valid = false;
  }

  for (int port = 0; port < 2; port++) {
    if (!result.write[port].valid) continue;
    if (!images[port].link_valid) images[port].link = 0;
    entries_[result.write[port].index] = images[port];
  }

  pointer_ = result.pointer_next;
  return result;
}

bool RefL0::consistent(std::string &message) const {
  for (unsigned i = 0; i < kL0Entries; i++) {
    if (!entries_[i].valid) continue;
    for (unsigned j = i + 1; j < kL0Entries; j++) {
      if (entries_[j].valid && entries_[j].block == entries_[i].block) {
        char text[120];
        snprintf(text, sizeof text, "entries %u and %u hold block %09llx", i, j,
                 (unsigned long long)entries_[i].block);
        message = text;
        return false;
      }
    }
  }
  return true;
}

static uint64_t field(const uint32_t *words, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned position = low + bit;
    value |= uint64_t((words[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

UpdateRecord UpdateRecord::unpack(const uint32_t *words, unsigned first_bit) {
  UpdateRecord record;
  record.start_pc = field(words, first_bit + 0, 39);
  record.end_off = unsigned(field(words, first_bit + 39, 4));
  record.pred_taken = field(words, first_bit + 43, 1);
  record.pred_kind = unsigned(field(words, first_bit + 44, 3));
  record.pred_target = field(words, first_bit + 47, 39);
  record.meta = uint32_t(field(words, first_bit + 86, 32));
  record.hist = field(words, first_bit + 118, 64);
  record.ras = unsigned(field(words, first_bit + 182, 19));
  record.taken = field(words, first_bit + 201, 1);
  record.off = unsigned(field(words, first_bit + 202, 4));
  record.hw_len = unsigned(field(words, first_bit + 206, 3));
  record.kind = unsigned(field(words, first_bit + 209, 3));
  record.target = field(words, first_bit + 212, 39);
  return record;
}

std::string UpdateRecord::str() const {
  char text[160];
  snprintf(text, sizeof text, "start %010llx off %u len %u kind %u taken %d target %010llx",
           (unsigned long long)start_pc, off, hw_len, kind, taken, (unsigned long long)target);
  return text;
}

L0Request training_request(const UpdateRecord &record) {
  L0Request request;
  const uint64_t block = block_of(record.start_pc);
  if (record.taken) {
    // Keep end_off - hw_len + 1 on the exit's first halfword, also for a straddling exit
    const unsigned last = record.off + (record.hw_len ? record.hw_len : 1) - 1;
    request.valid = true;
    request.block = block;
    request.end_off = last < 15 ? last : 15;
    request.hw_len = request.end_off - record.off + 1;
    request.kind = record.kind;
    request.taken = true;
    request.target = record.target & kPcMask;
  } else if (record.off + record.hw_len >= 16) {
    request.valid = true;
    request.block = block;
    request.end_off = 15;
    request.hw_len = record.hw_len;
    request.kind = 0;
    request.taken = false;
    request.target = block_pc((block + 1) & kBlockMask, 0);
  }
  return request;
}

bool FtqWrite::operator==(const FtqWrite &other) const {
  return start_pc == other.start_pc && end_off == other.end_off && taken == other.taken && kind == other.kind &&
         target == other.target && meta == other.meta && hist == other.hist;
}

std::string FtqWrite::str() const {
  char text[200];
  snprintf(text, sizeof text, "start %010llx end %u taken %d kind %u target %010llx meta %08x hist %016llx",
           (unsigned long long)start_pc, end_off, taken, kind, (unsigned long long)target, meta,
           (unsigned long long)hist);
  return text;
}

uint64_t exit_pc(const L0Entry &entry) {
  const unsigned length = entry.hw_len ? entry.hw_len : 1;
  const unsigned first = entry.end_off + 1 >= length ? entry.end_off + 1 - length : 0;
  return block_pc(entry.block, first);
}

void RefPredictor::reset(uint64_t reset_pc) {
  l0.reset();
  pc_ = reset_pc & kPcMask;
  history_ = 0;
  written_ = false;
  for (uint64_t &checkpoint : checkpoints_) checkpoint = 0;
}

void RefPredictor::flush(uint64_t target, uint64_t checkpoint) {
  if (written_) history_ = checkpoint;
  pc_ = target & kPcMask;
}

void RefPredictor::redirect(uint64_t target, uint64_t checkpoint, uint64_t entry_start_pc, unsigned pc_off,
                            bool taken) {
  history_ = checkpoint;
  if (taken) history_ = history_shift(history_, block_pc(block_of(entry_start_pc), pc_off));
  pc_ = target & kPcMask;
}

FtqWrite RefPredictor::from_entry(uint64_t start_pc, const L0Lookup &lookup, uint64_t history) const {
  const L0Entry &entry = l0.entry(lookup.index);
  FtqWrite write;
  write.start_pc = start_pc & kPcMask;
  write.end_off = entry.end_off;
  write.taken = entry.taken;
  write.kind = entry.kind;
  write.target = entry.target;
  write.meta = 1u | (lookup.index << 1);
  write.hist = history;
  write.exit = entry.taken ? exit_pc(entry) : 0;
  return write;
}

unsigned RefPredictor::predict(bool dual_disabled, FtqWrite out[2]) const {
  const L0Lookup first = l0.lookup(block_of(pc_), offset_of(pc_));

  // Fall through to the next block on a miss
  if (!first.hit) {
    out[0] = FtqWrite();
    out[0].start_pc = pc_;
    out[0].end_off = 15;
    out[0].target = block_pc((block_of(pc_) + 1) & kBlockMask, 0);
    out[0].hist = history_;
    return 1;
  }
  out[0] = from_entry(pc_, first, history_);

  const L0Lookup second = l0.follow(first, dual_built_ && !dual_disabled);
  if (!second.hit) return 1;
  const uint64_t block1 = l0.entry(first.index).block;
  const uint64_t block2 = l0.entry(second.index).block;
  if (block1 != block2 && ((block1 ^ block2) & 1) == 0) return 1;

  const uint64_t history = out[0].taken ? history_shift(history_, out[0].exit) : history_;
  out[1] = from_entry(out[0].target, second, history);
  return 2;
}

void RefPredictor::advance(const FtqWrite *written, unsigned count, unsigned tail) {
  if (count == 0) return;
  for (unsigned i = 0; i < count; i++) checkpoints_[(tail + i) % kFtqSlots] = written[i].hist;
  const FtqWrite &last = written[count - 1];
  history_ = last.taken ? history_shift(last.hist, last.exit) : last.hist;
  pc_ = last.target & kPcMask;
  written_ = true;
  entries += count;
  pairs += count == 2;
  for (unsigned i = 0; i < count; i++) {
    if (!(written[i].meta & 1)) continue;
    if (i == 0)
      hits1++;
    else
      hits2++;
  }
}

}  // namespace afref
