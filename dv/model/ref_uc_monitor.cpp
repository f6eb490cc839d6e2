// Micro-op cache monitor link

#include "ref_uc.h"
#include "svdpi.h"

namespace afref {

UcMonitorLink &uc_monitor_link() {
  static UcMonitorLink link;
  return link;
}

}  // namespace afref

using afref::UcCycle;
using afref::UcWord;
using afref::uc_monitor_link;

namespace {

uint64_t field(const svBitVecVal *vector, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned position = low + bit;
    value |= uint64_t(vector[position / 32] >> (position % 32) & 1) << bit;
  }
  return value;
}

UcWord uop_at(const svBitVecVal *vector, unsigned lane) {
  UcWord word;
  const unsigned low = lane * afref::kUopBits;
  for (unsigned k = 0; k < 4; k++) word.w[k] = uint32_t(field(vector, low + 32 * k, k == 3 ? 13 : 32));
  return word;
}

}  // namespace

extern "C" {

void af_uc_mon_config(int coarse_built, int epoch_fills, int hold_epochs) {
  afref::UcMonitorLink &link = uc_monitor_link();
  link.configured = true;
  link.config.coarse_built = coarse_built != 0;
  link.config.epoch_fills = unsigned(epoch_fills);
  link.config.hold_epochs = unsigned(hold_epochs);
}

void af_uc_mon_control(svBit rst_n, svBit rs_valid, svBit rs_flush, const svBitVecVal *rs_flush_kind,
                       svBit ovr_valid, const svBitVecVal *ovr_idx, const svBitVecVal *cur_priv, svBit uc_dis,
                       svBit coarse_dis, svBit inv_valid, const svBitVecVal *inv_set, const svBitVecVal *inv_way,
                       const svBitVecVal *st_escape, svBit st_train, const svBitVecVal *st_epoch) {
  UcCycle &c = uc_monitor_link().cycle;
  c = UcCycle();
  c.rst_n = rst_n;
  c.rs_valid = rs_valid;
  c.rs_flush = rs_flush;
  c.rs_flush_kind = unsigned(field(rs_flush_kind, 0, 2));
  c.ovr_valid = ovr_valid;
  c.ovr_idx = unsigned(field(ovr_idx, 0, 6));
  c.cur_priv = unsigned(field(cur_priv, 0, 2));
  c.ctrl_uc_dis = uc_dis;
  c.ctrl_coarse_dis = coarse_dis;
  c.inv_valid = inv_valid;
  c.inv_set = unsigned(field(inv_set, 0, 6));
  c.inv_way = unsigned(field(inv_way, 0, 3));
  c.st_escape = unsigned(field(st_escape, 0, 3));
  c.st_train = st_train;
  c.st_epoch = unsigned(field(st_epoch, 0, 8));
}

void af_uc_mon_fetch(const svBitVecVal *valid, svBit ready, const svBitVecVal *pc, const svBitVecVal *end_off,
                     const svBitVecVal *ftq_idx, svBit first, const svBitVecVal *hit, const svBitVecVal *spill) {
  UcCycle &c = uc_monitor_link().cycle;
  c.fetch_valid = unsigned(field(valid, 0, 2));
  c.fetch_ready = ready;
  for (unsigned port = 0; port < 2; port++) {
    c.fetch_pc[port] = field(pc, 39 * port, 39);
    c.fetch_end[port] = unsigned(field(end_off, 4 * port, 4));
    c.fetch_idx[port] = unsigned(field(ftq_idx, 6 * port, 6));
  }
  c.fetch_first = first;
  c.fetch_hit = unsigned(field(hit, 0, 2));
  c.fetch_spill = unsigned(field(spill, 0, 2));
}

void af_uc_mon_queue(const svBitVecVal *valid, svBit take, const svBitVecVal *ftq_idx, const svBitVecVal *pc,
                     const svBitVecVal *uop_valid, const svBitVecVal *uop_ent, const svBitVecVal *uop) {
  UcCycle &c = uc_monitor_link().cycle;
  c.uq_valid = unsigned(field(valid, 0, 2));
  c.uq_take = take;
  for (unsigned entry = 0; entry < 2; entry++) {
    c.uq_idx[entry] = unsigned(field(ftq_idx, 6 * entry, 6));
    c.uq_pc[entry] = field(pc, 39 * entry, 39);
  }
  c.uq_uop_valid = unsigned(field(uop_valid, 0, 16));
  c.uq_uop_ent = unsigned(field(uop_ent, 0, 16));
  for (unsigned lane = 0; lane < 16; lane++) c.uq_uop[lane] = uop_at(uop, lane);
}

void af_uc_mon_decode(svBit valid, svBit take, const svBitVecVal *uop_valid, const svBitVecVal *uop,
                      const svBitVecVal *ftq_idx, const svBitVecVal *pc, svBit done, svBit entry_done,
                      const svBitVecVal *way, svBit first, svBit evicted, const svBitVecVal *end_off) {
  UcCycle &c = uc_monitor_link().cycle;
  c.dec_valid = valid;
  c.dec_take = take;
  c.dec_uop_valid = unsigned(field(uop_valid, 0, 8));
  for (unsigned lane = 0; lane < 8; lane++) c.dec_uop[lane] = uop_at(uop, lane);
  c.dec_idx = unsigned(field(ftq_idx, 0, 6));
  c.dec_pc = field(pc, 0, 39);
  c.dec_done = done;
  c.dec_entry_done = entry_done;
  c.dec_way = unsigned(field(way, 0, 3));
  c.dec_first = first;
  c.dec_evicted = evicted;
  c.align_end = unsigned(field(end_off, 0, 4));
}

void af_uc_mon_trace(const svBitVecVal *lk_valid, const svBitVecVal *lk_pc, const svBitVecVal *lk_end_off,
                     const svBitVecVal *lk_priv, const svBitVecVal *lk_hit, const svBitVecVal *lk_way,
                     svBit fill_valid, const svBitVecVal *fill_pc, const svBitVecVal *fill_end_off,
                     const svBitVecVal *fill_count, const svBitVecVal *fill_priv, const svBitVecVal *fill_ic_way,
                     const svBitVecVal *fill_way, svBit fill_drop) {
  UcCycle &c = uc_monitor_link().cycle;
  c.lk_valid = unsigned(field(lk_valid, 0, 2));
  for (unsigned port = 0; port < 2; port++) {
    c.lk_pc[port] = field(lk_pc, 39 * port, 39);
    c.lk_end[port] = unsigned(field(lk_end_off, 4 * port, 4));
    c.lk_way[port] = unsigned(field(lk_way, 3 * port, 3));
    c.fill_way[port] = unsigned(field(fill_way, 3 * port, 3));
  }
  c.lk_priv = unsigned(field(lk_priv, 0, 2));
  c.lk_hit = unsigned(field(lk_hit, 0, 2));
  c.fill_valid = fill_valid;
  c.fill_pc = field(fill_pc, 0, 39);
  c.fill_end = unsigned(field(fill_end_off, 0, 4));
  c.fill_count = unsigned(field(fill_count, 0, 4));
  c.fill_priv = unsigned(field(fill_priv, 0, 2));
  c.fill_ic_way = unsigned(field(fill_ic_way, 0, 3));
  c.fill_drop = fill_drop;
}

void af_uc_mon_end() {
  afref::UcMonitorLink &link = uc_monitor_link();
  link.cycles++;
  if (link.sink) link.sink(link.cycle, link.context);
}

}  // extern "C"
