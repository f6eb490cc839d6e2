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
  snprintf(text, sizeof text, "valid %d block %09llx end %u len %u next %u kind %u taken %d target %010llx link %d/%u",
           valid, (unsigned long long)block, end_off, hw_len, next_off, kind, taken, (unsigned long long)target,
           link_valid, link);
  return text;
}

std::string L0Request::str() const {
  char text[160];
  snprintf(text, sizeof text, "block %09llx end %u len %u next %u kind %u taken %d target %010llx",
           (unsigned long long)block, end_off, hw_len, next_off, kind, taken, (unsigned long long)target);
  return text;
}

void RefL0::reset() {
  for (L0Entry &entry : entries_) entry = L0Entry();
  for (L0Request &request : pending_) request = L0Request();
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
  entry.next_off = request.next_off & 15;
  entry.kind = request.kind & 7;
  entry.taken = request.taken;
  entry.target = request.target & kPcMask;
  const int link = find(block_of(entry.target));
  entry.link_valid = link >= 0;
  entry.link = link >= 0 ? unsigned(link) : 0;
  return entry;
}

bool RefL0::same_fields(const L0Entry &a, const L0Entry &b) const {
  return a.end_off == b.end_off && a.hw_len == b.hw_len && a.next_off == b.next_off && a.kind == b.kind &&
         a.taken == b.taken &&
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

L0Cycle RefL0::outcome(const L0Request requests[3]) const {
  // Writes of last cycle's requests, judged on the entries as they are now
  L0Cycle result = evaluate(pending_);
  for (int i = 0; i < 2; i++) result.change[i] = would_change(requests[i]);
  return result;
}

L0Cycle RefL0::step(const L0Request requests[3]) {
  L0Request presented[3] = {requests[0], requests[1], requests[2]};

  // Record 1 is taken only when record 0 changes nothing as judged in the request cycle
  if (would_change(presented[0])) presented[1] = L0Request();
  L0Cycle result = apply(pending_);
  for (int i = 0; i < 3; i++) pending_[i] = presented[i];
  return result;
}

L0Cycle RefL0::apply(const L0Request requests[3]) {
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
    const unsigned length = record.hw_len ? record.hw_len : 1;
    const unsigned last = record.off + length - 1;
    request.valid = true;
    request.block = block;
    request.end_off = last < 15 ? last : 15;
    request.hw_len = request.end_off - record.off + 1;
    request.next_off = (record.off + length) & 15;
    request.kind = record.kind;
    request.taken = true;
    request.target = record.target & kPcMask;
  } else if (record.off + record.hw_len >= 16) {
    request.valid = true;
    request.block = block;
    request.end_off = 15;
    request.hw_len = record.hw_len;
    request.next_off = 0;
    request.kind = 0;
    request.taken = false;
    request.target = block_pc((block + 1) & kBlockMask, 0);
  }
  return request;
}

bool FtqWrite::operator==(const FtqWrite &other) const {
  return start_pc == other.start_pc && end_off == other.end_off && taken == other.taken && kind == other.kind &&
         target == other.target && meta == other.meta && hist == other.hist && ras == other.ras;
}

std::string FtqWrite::str() const {
  char text[220];
  snprintf(text, sizeof text, "start %010llx end %u taken %d kind %u target %010llx meta %08x hist %016llx ras %05x",
           (unsigned long long)start_pc, end_off, taken, kind, (unsigned long long)target, meta,
           (unsigned long long)hist, ras);
  return text;
}

uint64_t exit_pc(const L0Entry &entry) {
  const unsigned length = entry.hw_len ? entry.hw_len : 1;
  const unsigned first = entry.end_off + 1 >= length ? entry.end_off + 1 - length : 0;
  return block_pc(entry.block, first);
}

uint64_t after_exit(const L0Entry &entry) {
  const uint64_t block = entry.end_off == 15 ? (entry.block + 1) & kBlockMask : entry.block;
  return block_pc(block, entry.next_off);
}

// Main tables

unsigned fold(uint64_t history, unsigned length, unsigned n) {
  const uint64_t bits = length >= 64 ? history : history & ((1ull << length) - 1);
  unsigned result = 0;
  for (unsigned low = 0; low < length; low += n) result ^= unsigned(bits >> low) & ((1u << n) - 1);
  return result;
}

bool BtbWay::operator==(const BtbWay &other) const {
  return valid == other.valid && tag == other.tag && off == other.off && kind == other.kind && len == other.len &&
         target == other.target;
}

bool TagSlot::operator==(const TagSlot &other) const {
  return valid == other.valid && tag == other.tag && off == other.off && ctr == other.ctr;
}

bool IttRow::operator==(const IttRow &other) const {
  return valid == other.valid && tag == other.tag && target == other.target && conf == other.conf;
}

TableIndex table_index(uint64_t block, uint64_t history) {
  TableIndex index;
  const uint64_t b = (block & kBlockMask) >> 1;
  index.bank = unsigned(block & 1);
  index.set = unsigned(b & 511);
  index.btb_tag = uint32_t((b >> 9) & 0xffffff);
  index.bim_row = unsigned(b & 511);
  for (unsigned t = 0; t < kTaggedTables; t++) {
    const unsigned length = kHistoryLength[t];
    index.tag_row[t] = (unsigned(b) & 255) ^ (unsigned(b >> 8) & 255) ^ fold(history, length, 8);
    index.tag_tag[t] = ((unsigned(b >> 8) & 255) ^ (unsigned(b >> 16) & 255) ^ (fold(history, length, 7) << 1)) & 255;
  }
  index.itt_row = (unsigned(b) & 127) ^ fold(history, 32, 7);
  index.itt_tag = (unsigned(b >> 7) & 255) ^ fold(history, 32, 8);
  return index;
}

void pack_btb_row(const BtbWay ways[4], uint32_t words[9]) {
  for (unsigned i = 0; i < 9; i++) words[i] = 0;
  for (unsigned w = 0; w < 4; w++) {
    const BtbWay &way = ways[w];
    uint64_t low = uint64_t(way.valid) | uint64_t(way.tag & 0xffffff) << 1 | uint64_t(way.off & 15) << 25 |
                   uint64_t(way.kind & 7) << 29 | uint64_t((way.len - 1) & 3) << 32;
    const uint64_t target = (way.target >> 1) & ((1ull << 38) - 1);
    for (unsigned bit = 0; bit < 72; bit++) {
      const bool value = bit < 34 ? (low >> bit) & 1 : (target >> (bit - 34)) & 1;
      const unsigned position = 72 * w + bit;
      if (value) words[position / 32] |= 1u << (position % 32);
    }
  }
}

uint32_t pack_tag_row(const TagSlot slots[2]) {
  uint32_t row = 0;
  for (unsigned s = 0; s < 2; s++) {
    const TagSlot &slot = slots[s];
    const uint32_t bits = uint32_t(slot.valid) | (slot.tag & 255) << 1 | (slot.off & 15) << 9 | (slot.ctr & 7) << 13;
    row |= bits << (16 * s);
  }
  return row;
}

uint64_t pack_itt_row(const IttRow &row) {
  return uint64_t(row.valid) | uint64_t(row.tag & 255) << 1 | ((row.target >> 1) & ((1ull << 38) - 1)) << 9 |
         uint64_t(row.conf & 3) << 47;
}

bool TrainWrite::any() const {
  bool result = btb || bim || itt || useful_clear;
  for (unsigned t = 0; t < kTaggedTables; t++) result = result || tag[t] || useful[t];
  return result;
}

void RefTables::reset() {
  for (auto &bank : btb_)
    for (auto &set : bank)
      for (BtbWay &way : set) way = BtbWay();
  for (auto &bank : bim_)
    for (uint32_t &row : bank) row = 0;
  for (unsigned bank = 0; bank < 2; bank++)
    for (unsigned t = 0; t < kTaggedTables; t++)
      for (unsigned row = 0; row < 256; row++)
        for (unsigned s = 0; s < 2; s++) {
          tagged_[bank][t][row][s] = TagSlot();
          useful_[bank][t][row][s] = false;
        }
  for (auto &bank : itt_)
    for (IttRow &row : bank) row = IttRow();
  round_robin_[0] = round_robin_[1] = 0;
  conditional_ = 0;
}

void RefTables::set_slot(unsigned bank, unsigned table, unsigned row, unsigned slot, const TagSlot &value,
                         bool useful) {
  tagged_[bank][table][row][slot] = value;
  useful_[bank][table][row][slot] = useful;
}

TableRows RefTables::read(uint64_t block, uint64_t history) const {
  TableRows rows;
  rows.block = block & kBlockMask;
  rows.history = history;
  rows.index = table_index(block, history);
  const TableIndex &index = rows.index;
  for (unsigned w = 0; w < 4; w++) rows.ways[w] = btb_[index.bank][index.set][w];
  rows.bim = bim_[index.bank][index.bim_row];
  for (unsigned t = 0; t < kTaggedTables; t++)
    for (unsigned s = 0; s < 2; s++) {
      rows.slots[t][s] = tagged_[index.bank][t][index.tag_row[t]][s];
      rows.useful[t][s] = useful_[index.bank][t][index.tag_row[t]][s];
    }
  rows.itt = itt_[index.bank][index.itt_row];
  return rows;
}

static bool slot_hit(const TagSlot &slot, unsigned tag, unsigned off) {
  return slot.valid && slot.tag == tag && slot.off == off;
}

static unsigned bimodal_counter(uint32_t row, unsigned off) { return (row >> (2 * off)) & 3; }

void RefTables::take_useful(TableRows &rows) const {
  const TableIndex &index = rows.index;
  for (unsigned t = 0; t < kTaggedTables; t++)
    for (unsigned s = 0; s < 2; s++) rows.useful[t][s] = useful_[index.bank][t][index.tag_row[t]][s];
}

Direction RefTables::direction(const TableRows &rows, unsigned off) const {
  Direction result;
  int hits[kTaggedTables];
  for (unsigned t = 0; t < kTaggedTables; t++) {
    hits[t] = -1;
    for (int s = 1; s >= 0; s--)
      if (slot_hit(rows.slots[t][s], rows.index.tag_tag[t], off)) hits[t] = s;
  }
  const unsigned bimodal = bimodal_counter(rows.bim, off);
  int provider = -1;
  for (int t = kTaggedTables - 1; t >= 0 && provider < 0; t--)
    if (hits[t] >= 0) provider = t;
  if (provider < 0) {
    result.ctr = bimodal;
    result.taken = bimodal >= 2;
    result.alt_taken = result.taken;
    return result;
  }
  result.provider = provider;
  result.slot = hits[provider];
  result.ctr = rows.slots[provider][result.slot].ctr;
  result.taken = result.ctr >= 4;
  int alternate = -1;
  for (int t = provider - 1; t >= 0 && alternate < 0; t--)
    if (hits[t] >= 0) alternate = t;
  result.alt_taken = alternate >= 0 ? rows.slots[alternate][hits[alternate]].ctr >= 4 : bimodal >= 2;
  return result;
}

TrainWrite RefTables::train(const TableRows &rows, const Exit &exit) const {
  TrainWrite result;
  const TableIndex &index = rows.index;
  result.bank = index.bank;
  result.set = index.set;
  result.bim_row = index.bim_row;
  result.itt_row = index.itt_row;
  for (unsigned w = 0; w < 4; w++) result.ways[w] = rows.ways[w];
  result.bim_data = rows.bim;
  for (unsigned t = 0; t < kTaggedTables; t++) {
    result.tag_row[t] = index.tag_row[t];
    for (unsigned s = 0; s < 2; s++) {
      result.slots[t][s] = rows.slots[t][s];
      result.useful_bits[t][s] = rows.useful[t][s];
    }
  }
  result.itt_data = rows.itt;

  // Way of the exit
  int found = -1;
  for (unsigned w = 0; w < 4 && found < 0; w++)
    if (rows.ways[w].valid && rows.ways[w].tag == index.btb_tag && rows.ways[w].off == exit.off) found = int(w);

  // BTB
  if (exit.taken) {
    int victim = found;
    if (victim < 0) {
      for (unsigned w = 0; w < 4 && victim < 0; w++)
        if (!rows.ways[w].valid) victim = int(w);
      if (victim < 0) {
        victim = int(round_robin_[index.bank]);
        result.rr_advance = true;
      }
    }
    BtbWay &way = result.ways[victim];
    way.valid = true;
    way.tag = index.btb_tag;
    way.off = exit.off;
    way.kind = exit.kind;
    way.len = exit.len;
    if (exit.kind != kKindRet || found < 0) way.target = exit.target & kPcMask & ~1ull;
  } else if (exit.kind != kKindCond && found >= 0) {
    result.ways[found] = BtbWay();
  }
  for (unsigned w = 0; w < 4; w++) result.btb = result.btb || !(result.ways[w] == rows.ways[w]);

  // Direction tables
  if (exit.kind == kKindCond) {
    result.conditional = true;
    const Direction direction_at = direction(rows, exit.off);
    const unsigned bimodal = bimodal_counter(rows.bim, exit.off);
    if (found < 0) {
      if (exit.taken) result.bim_data = (rows.bim & ~(3u << (2 * exit.off))) | (2u << (2 * exit.off));
    } else if (direction_at.provider < 0) {
      unsigned counter = bimodal;
      if (exit.taken && counter < 3) counter++;
      if (!exit.taken && counter > 0) counter--;
      result.bim_data = (rows.bim & ~(3u << (2 * exit.off))) | (counter << (2 * exit.off));
    } else {
      TagSlot &slot = result.slots[direction_at.provider][direction_at.slot];
      if (exit.taken && slot.ctr < 7) slot.ctr++;
      if (!exit.taken && slot.ctr > 0) slot.ctr--;
      if (direction_at.alt_taken != direction_at.taken)
        result.useful_bits[direction_at.provider][direction_at.slot] = direction_at.taken == exit.taken;
    }

    // Allocate above a wrong provider
    if (found >= 0 && direction_at.taken != exit.taken) {
      int chosen_table = -1, chosen_slot = -1;
      for (unsigned t = unsigned(direction_at.provider + 1); t < kTaggedTables && chosen_table < 0; t++) {
        for (unsigned s = 0; s < 2 && chosen_slot < 0; s++)
          if (!rows.useful[t][s] && !rows.slots[t][s].valid) chosen_slot = int(s);
        for (unsigned s = 0; s < 2 && chosen_slot < 0; s++)
          if (!rows.useful[t][s]) chosen_slot = int(s);
        if (chosen_slot >= 0) chosen_table = int(t);
      }
      if (chosen_table >= 0) {
        TagSlot &slot = result.slots[chosen_table][chosen_slot];
        slot.valid = true;
        slot.tag = index.tag_tag[chosen_table];
        slot.off = exit.off;
        slot.ctr = exit.taken ? 4 : 3;
        result.useful_bits[chosen_table][chosen_slot] = false;
      } else {
        for (unsigned t = unsigned(direction_at.provider + 1); t < kTaggedTables; t++)
          result.useful_bits[t][0] = result.useful_bits[t][1] = false;
      }
    }
    const unsigned long period = 1ul << useful_reset_log_;
    result.useful_clear = (conditional_ + 1) % period == 0;
  }
  result.bim = result.bim_data != rows.bim;
  for (unsigned t = 0; t < kTaggedTables; t++) {
    result.tag[t] = !(result.slots[t][0] == rows.slots[t][0]) || !(result.slots[t][1] == rows.slots[t][1]);
    result.useful[t] = result.useful_bits[t][0] != rows.useful[t][0] || result.useful_bits[t][1] != rows.useful[t][1];
  }

  // Indirect table
  const bool indirect_kind = exit.kind == kKindJump || exit.kind == kKindCall || exit.kind == kKindInd;
  if (exit.taken && indirect_kind) {
    const uint64_t target = exit.target & kPcMask & ~1ull;
    const bool hit = rows.itt.valid && rows.itt.tag == index.itt_tag;
    if (hit) {
      if (rows.itt.target == target) {
        if (result.itt_data.conf < 3) result.itt_data.conf++;
      } else if (result.itt_data.conf > 0) {
        result.itt_data.conf--;
      } else {
        result.itt_data.target = target;
      }
    } else if (found >= 0 ? rows.ways[found].target != target : exit.kind == kKindInd) {
      // Allocate when the way holds another target, or an indirect jump has no way
      result.itt_data.valid = true;
      result.itt_data.tag = index.itt_tag;
      result.itt_data.target = target;
      result.itt_data.conf = 0;
    }
  }
  result.itt = !(result.itt_data == rows.itt);
  return result;
}

void RefTables::write(const TrainWrite &write) {
  const unsigned bank = write.bank;
  if (write.btb)
    for (unsigned w = 0; w < 4; w++) btb_[bank][write.set][w] = write.ways[w];
  if (write.rr_advance && write.btb) round_robin_[bank] = (round_robin_[bank] + 1) & 3;
  if (write.bim) bim_[bank][write.bim_row] = write.bim_data;
  for (unsigned t = 0; t < kTaggedTables; t++) {
    if (write.tag[t])
      for (unsigned s = 0; s < 2; s++) tagged_[bank][t][write.tag_row[t]][s] = write.slots[t][s];
    if (write.useful[t])
      for (unsigned s = 0; s < 2; s++) useful_[bank][t][write.tag_row[t]][s] = write.useful_bits[t][s];
  }
  if (write.useful_clear)
    for (auto &per_bank : useful_)
      for (auto &table : per_bank)
        for (auto &row : table) row[0] = row[1] = false;
  if (write.itt) itt_[bank][write.itt_row] = write.itt_data;
  if (write.conditional) conditional_++;
}

// Return stack

void RefRas::reset() {
  state = RasCheckpoint();
  bos = committed_sp = 0;
  for (uint64_t &address : committed) address = 0;
  for (unsigned i = 0; i < 64; i++) {
    slot_address[i] = 0;
    slot_link[i] = 0;
    slot_link_valid[i] = false;
  }
}

bool RefRas::live(unsigned slot_pointer) const {
  return ((slot_pointer - bos) & 127) < ((state.wptr - bos) & 127);
}

uint64_t RefRas::top_of(const RasCheckpoint &checkpoint) const {
  const bool is_live = ((checkpoint.top - bos) & 127) < ((checkpoint.wptr - bos) & 127);
  return is_live ? slot_address[checkpoint.top & 63] : committed[checkpoint.sp & 31];
}

uint64_t RefRas::second() const {
  if (live(state.top) && slot_link_valid[state.top & 63]) return slot_address[slot_link[state.top & 63] & 63];
  return committed[(state.sp - 1) & 31];
}

RasCheckpoint RefRas::apply(const RasCheckpoint &from, unsigned op, uint64_t address) {
  RasCheckpoint next = from;
  const bool is_live = ((from.top - bos) & 127) < ((from.wptr - bos) & 127);
  if (op == kRasPush) {
    const unsigned slot = from.wptr & 63;
    slot_address[slot] = address & kPcMask;
    slot_link[slot] = from.top & 127;
    slot_link_valid[slot] = is_live;
    next.top = from.wptr & 127;
    next.wptr = (from.wptr + 1) & 127;
    next.sp = (from.sp + 1) & 31;
  } else if (op == kRasPop) {
    next.sp = (from.sp - 1) & 31;
    next.top = is_live && slot_link_valid[from.top & 63] ? slot_link[from.top & 63] : from.wptr & 127;
  }
  return next;
}

void RefRas::commit(unsigned op, uint64_t address) {
  if (op == kRasPush) {
    committed_sp = (committed_sp + 1) & 31;
    committed[committed_sp] = address & kPcMask;

    // Free the oldest slot
    const unsigned freed = bos & 63;
    for (unsigned i = 0; i < 64; i++)
      if (slot_link_valid[i] && (slot_link[i] & 63) == freed) slot_link_valid[i] = false;
    if ((state.top & 63) == freed) state.top = state.wptr;
    bos = (bos + 1) & 127;
  } else if (op == kRasPop) {
    committed_sp = (committed_sp - 1) & 31;
  }
}

unsigned ras_op(unsigned kind, bool taken) {
  if (!taken) return kRasNone;
  if (kind == kKindCall) return kRasPush;
  if (kind == kKindRet) return kRasPop;
  return kRasNone;
}

// P2

std::string Decision::str() const {
  char text[160];
  snprintf(text, sizeof text, "end %u taken %d kind %u target %010llx quiet %d", end_off, taken, kind,
           (unsigned long long)target, quiet);
  return text;
}

Decision decide(const RefTables &tables, const TableRows &rows, unsigned start_off, uint64_t ras_top) {
  Decision result;
  result.target = block_pc((rows.block + 1) & kBlockMask, 0);
  result.quiet = true;
  int chosen = -1;
  Direction chosen_direction;
  for (unsigned w = 0; w < 4; w++) {
    const BtbWay &way = rows.ways[w];
    if (!way.valid || way.tag != rows.index.btb_tag || way.off < start_off) continue;
    const Direction direction = tables.direction(rows, way.off);
    const bool taken = way.kind != kKindCond || direction.taken;
    if (!taken) continue;
    if (chosen < 0 || way.off < rows.ways[chosen].off) {
      chosen = int(w);
      chosen_direction = direction;
    }
  }
  if (chosen < 0) return result;

  const BtbWay &way = rows.ways[chosen];
  const bool itt_hit = rows.itt.valid && rows.itt.tag == rows.index.itt_tag;
  const bool indirect_kind = way.kind == kKindJump || way.kind == kKindCall || way.kind == kKindInd;
  result.exit = true;
  result.off = way.off;
  result.len = way.len;
  result.end_off = way.off + way.len - 1 < 15 ? way.off + way.len - 1 : 15;
  result.taken = true;
  result.kind = way.kind;
  if (way.kind == kKindRet)
    result.target = ras_top & kPcMask;
  else if (indirect_kind && itt_hit)
    result.target = rows.itt.target;
  else
    result.target = way.target;

  // Training this decision as resolved changes nothing
  bool quiet = way.kind == kKindRet || way.target == result.target;
  if (way.kind == kKindCond) {
    const Direction &direction = chosen_direction;
    const bool saturated = direction.provider < 0 ? direction.ctr == 3 : direction.ctr == 7;
    const bool useful_kept = direction.provider < 0 || direction.alt_taken ||
                             rows.useful[direction.provider][direction.slot];
    quiet = quiet && saturated && useful_kept;
  } else if (indirect_kind) {
    quiet = quiet && (!itt_hit || (rows.itt.target == result.target && rows.itt.conf == 3));
  }
  result.quiet = quiet;
  return result;
}

Verdict compare(uint64_t start_pc, unsigned end_off, bool taken, unsigned kind, uint64_t target,
                const Decision &decision) {
  Verdict verdict;
  const uint64_t block = block_of(start_pc);
  if (!taken && !decision.taken)
    verdict.pass = end_off == decision.end_off;
  else
    verdict.pass = end_off == decision.end_off && taken == decision.taken && kind == decision.kind &&
                   (target & kPcMask) == decision.target;
  if (verdict.pass) return verdict;

  if (decision.end_off > end_off) {
    verdict.end_off = end_off;
    verdict.taken = false;
    verdict.kind = kKindNone;
    verdict.target = block_pc(block, end_off + 1);
  } else {
    verdict.end_off = decision.end_off;
    verdict.taken = decision.taken;
    verdict.kind = decision.kind;
    verdict.target = decision.target;
  }

  // L0 entry of the decision, its exit clipped at the block end as a trained one
  L0Request &request = verdict.l0;
  request.valid = true;
  request.block = block;
  request.end_off = decision.end_off;
  request.hw_len = decision.exit ? decision.end_off - decision.off + 1 : 1;
  request.next_off = decision.exit ? (decision.off + decision.len) & 15 : 0;
  request.kind = decision.kind;
  request.taken = decision.taken;
  request.target = decision.target;
  return verdict;
}

PairVerdict verify_pair(const RefTables &tables, const FtqWrite entries[2], const TableRows rows[2], unsigned count) {
  PairVerdict result;
  for (unsigned i = 0; i < count; i++) {
    const FtqWrite &entry = entries[i];
    const Decision decision = decide(tables, rows[i], offset_of(entry.start_pc), entry.ras_top);
    const Verdict verdict = compare(entry.start_pc, entry.end_off, entry.taken, entry.kind, entry.target, decision);
    if (verdict.pass) {
      result.verify_quiet |= unsigned(decision.quiet) << i;
      result.verify++;
      continue;
    }

    // Stop at the overridden entry
    result.override = true;
    result.entry = i;
    result.decision = decision;
    result.verdict = verdict;
    const bool removes_exit = decision.end_off > entry.end_off;
    result.meta = (entry.meta & ~kMetaQuiet) | (decision.quiet || removes_exit ? kMetaQuiet : 0);
    break;
  }
  return result;
}

bool training_skipped(const UpdateRecord &record) {
  if (!(record.meta & kMetaQuiet)) return false;
  if (!record.taken && !record.pred_taken) return true;
  if (!record.taken || !record.pred_taken) return false;
  const unsigned last = record.off + record.hw_len - 1;
  const unsigned end = last < 15 ? last : 15;
  return record.kind == record.pred_kind && (record.target & kPcMask) == (record.pred_target & kPcMask) &&
         end == record.end_off;
}

uint64_t lookup_history(const UpdateRecord &record) {
  if (!(record.meta & kMetaHistAdj)) return record.hist;
  return (record.hist >> 2) | uint64_t((record.meta >> kMetaHistTop) & 3) << 62;
}

Exit record_exit(const UpdateRecord &record) {
  Exit exit;
  exit.off = record.off;
  exit.len = record.hw_len ? record.hw_len : 1;
  exit.kind = record.kind;
  exit.taken = record.taken;
  exit.target = record.target & kPcMask;
  return exit;
}

// P1

void RefPredictor::reset(uint64_t reset_pc) {
  l0.reset();
  ras.reset();
  tables.reset();
  pc_ = reset_pc & kPcMask;
  history_ = 0;
  written_ = false;
  follow_valid_ = false;
  for (uint64_t &checkpoint : checkpoints_) checkpoint = 0;
  for (unsigned &checkpoint : ras_checkpoints_) checkpoint = 0;
}

void RefPredictor::flush(uint64_t target, uint64_t checkpoint, unsigned ras_checkpoint) {
  if (written_) {
    history_ = checkpoint;
    ras.state = RasCheckpoint::unpack(ras_checkpoint);
  }
  pc_ = target & kPcMask;
  follow_valid_ = false;
}

void RefPredictor::redirect(uint64_t target, uint64_t checkpoint, unsigned ras_checkpoint, uint64_t entry_start_pc,
                            unsigned pc_off, unsigned hw_len, unsigned kind, bool taken) {
  const uint64_t resolving = block_pc(block_of(entry_start_pc), pc_off);
  restore(target, checkpoint, ras_checkpoint, resolving, ras_op(kind, taken), resolving + 2 * hw_len, taken);
}

void RefPredictor::restore(uint64_t target, uint64_t checkpoint, unsigned ras_checkpoint, uint64_t exit_pc,
                           unsigned op, uint64_t push, bool taken) {
  history_ = taken ? history_shift(checkpoint, exit_pc) : checkpoint;
  ras.state = ras.apply(RasCheckpoint::unpack(ras_checkpoint), op, push);
  pc_ = target & kPcMask;
  follow_valid_ = false;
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
  write.op = ras_op(entry.kind, entry.taken);
  write.push = write.op == kRasPush ? after_exit(entry) : 0;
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
    out[0].ras = ras.state.pack();
    out[0].ras_top = ras.top();
    return 1;
  }
  out[0] = from_entry(pc_, first, history_);
  out[0].ras = ras.state.pack();
  out[0].ras_top = ras.top();
  const uint64_t stored_target = out[0].target;
  if (out[0].op == kRasPop) out[0].target = ras.top();

  // Use port 2 only after a port-1 read through the last entry's link, because
  // a cycle that compares all blocks writes one entry. A return's link was
  // made for its stored target.
  const bool link_usable = out[0].op != kRasPop || stored_target == out[0].target;
  const L0Lookup second = l0.follow(first, dual_built_ && !dual_disabled && link_usable && follow_valid_);
  if (!second.hit) return 1;
  const uint64_t block1 = l0.entry(first.index).block;
  const uint64_t block2 = l0.entry(second.index).block;
  if (block1 != block2 && ((block1 ^ block2) & 1) == 0) return 1;

  const uint64_t history = out[0].taken ? history_shift(history_, out[0].exit) : history_;
  out[1] = from_entry(out[0].target, second, history);
  if (out[0].taken) out[1].meta |= kMetaHistAdj | uint32_t(history_ >> 62) << kMetaHistTop;

  // State after entry 0's operation
  RasCheckpoint after = ras.state;
  if (out[0].op == kRasPush) {
    after.top = after.wptr;
    after.wptr = (after.wptr + 1) & 127;
    after.sp = (after.sp + 1) & 31;
  } else if (out[0].op == kRasPop) {
    const bool is_live = ras.live(after.top);
    after.sp = (after.sp - 1) & 31;
    after.top = is_live && ras.slot_link_valid[after.top & 63] ? ras.slot_link[after.top & 63] : after.wptr;
  }
  out[1].ras = after.pack();
  if (out[0].op == kRasPush)
    out[1].ras_top = out[0].push;
  else if (out[0].op == kRasPop)
    out[1].ras_top = ras.second();
  else
    out[1].ras_top = ras.top();
  if (out[1].op == kRasPop) out[1].target = out[1].ras_top;
  return 2;
}

void RefPredictor::advance(const FtqWrite *written, unsigned count, unsigned tail) {
  if (count == 0) return;
  for (unsigned i = 0; i < count; i++) {
    checkpoints_[(tail + i) % kFtqSlots] = written[i].hist;
    ras_checkpoints_[(tail + i) % kFtqSlots] = written[i].ras;
  }
  for (unsigned i = 0; i < count; i++) ras.state = ras.apply(ras.state, written[i].op, written[i].push);
  const FtqWrite &last = written[count - 1];
  history_ = last.taken ? history_shift(last.hist, last.exit) : last.hist;
  pc_ = last.target & kPcMask;
  written_ = true;

  // Follow the last entry's link next, unless it came from a miss, had no link
  // or is a return that left for another target than the one stored
  const L0Entry &source = l0.entry((last.meta >> 1) & 63);
  follow_valid_ = (last.meta & 1) && source.link_valid && (last.op != kRasPop || last.target == source.target);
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
