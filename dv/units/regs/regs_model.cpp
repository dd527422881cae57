#include "regs_model.h"

#include <set>

#include "htd_model.h"

namespace {

constexpr uint32_t ID_VALUE = 0x48544443u;
constexpr unsigned STICKY_SLOT_FULL = 1u << 0;
constexpr unsigned STICKY_COMP_EMPTY = 1u << 1;
constexpr unsigned STICKY_UNKNOWN_PACKET = 1u << 2;
constexpr unsigned STICKY_ABORT_NO_MATCH = 1u << 3;
constexpr unsigned COMP_AVAILABLE = 1u << 8;

enum class Kind { UNMAPPED, READ_ONLY, READ_WRITE, COMMAND };

Kind kind_of(uint32_t offset) {
  switch (offset) {
    case OFF_ID:
    case OFF_CONFIG:
    case OFF_LEVEL:
    case OFF_COMPLETION:
      return Kind::READ_ONLY;
    case OFF_STATUS:
    case OFF_IRQ_ENABLE:
    case OFF_DESC_K:
    case OFF_DESC_F:
    case OFF_DESC_CRC:
      return Kind::READ_WRITE;
    case OFF_DESC_PUSH:
    case OFF_ABORT:
    case OFF_STAT_CLEAR:
      return Kind::COMMAND;
    default:
      if (offset >= OFF_STAT_JOBS_OK && offset <= OFF_STAT_CYCLES) return Kind::READ_ONLY;
      return Kind::UNMAPPED;
  }
}

uint32_t merge_bytes(uint32_t old_value, uint32_t wdata, unsigned strb) {
  uint32_t value = old_value;
  for (unsigned b = 0; b < 4; ++b) {
    if (strb & (1u << b)) {
      uint32_t lane = 0xFFu << (8 * b);
      value = (value & ~lane) | (wdata & lane);
    }
  }
  return value;
}

std::set<unsigned> build_lte_set() {
  std::set<unsigned> sizes;
  for (unsigned k = 40; k <= 512; k += 8) sizes.insert(k);
  for (unsigned k = 528; k <= 1024; k += 16) sizes.insert(k);
  for (unsigned k = 1056; k <= 2048; k += 32) sizes.insert(k);
  for (unsigned k = 2112; k <= 6144; k += 64) sizes.insert(k);
  return sizes;
}

}  // namespace

RegsModel::RegsModel(const ModelConfig &cfg) : cfg_(cfg) { reset(); }

void RegsModel::reset() {
  ring_.clear();
  fifo_.clear();
  head_ = 0;
  reserved_.reset();
  sticky_ = 0;
  irq_enable_ = 0;
  desc_k_ = 0;
  desc_f_ = 0;
  desc_crc_ = 0;
  for (auto &s : stats_) s = 0;
}

bool RegsModel::k_in_lte_set(unsigned k) {
  static const std::set<unsigned> sizes = build_lte_set();
  return sizes.count(k) != 0;
}

// P from the decoder model's rule. The segment length and the step count keep the widths of their
// fields, so an illegal K stores what the ring would.
Geometry RegsModel::geometry(unsigned k) const {
  const unsigned rows_max = 6144 / cfg_.num_siso / 2;
  unsigned step_width = 0;
  while ((1u << step_width) < rows_max) ++step_width;
  const unsigned p = unsigned(htd_model::select_p(int(k), int(cfg_.num_siso)));
  Geometry g;
  while ((1u << g.log2p) < p) ++g.log2p;
  g.seg_len = (k / p) & 0x1FFFu;
  g.last_step = (g.seg_len / 2 - 1) & ((1u << step_width) - 1);
  return g;
}

uint16_t RegsModel::done_mask() const {
  uint16_t mask = 0;
  for (size_t j = 0; j < ring_.size(); ++j)
    if (ring_[j].done) mask |= uint16_t(1u << slot_of(j));
  return mask;
}

uint16_t RegsModel::abort_mask() const {
  uint16_t mask = 0;
  for (size_t j = 0; j < ring_.size(); ++j)
    if (ring_[j].abort) mask |= uint16_t(1u << slot_of(j));
  return mask;
}

int RegsModel::find_slot(unsigned slot) const {
  for (size_t j = 0; j < ring_.size(); ++j)
    if (slot_of(j) == slot) return int(j);
  return -1;
}

uint32_t RegsModel::status_value() const {
  return sticky_ | (fifo_.empty() ? 0u : COMP_AVAILABLE);
}

// Read data of a register in the current state. Returns false for an error.
bool RegsModel::read_register(uint32_t offset, uint32_t &data) const {
  data = 0;
  switch (offset) {
    case OFF_ID:
      data = ID_VALUE;
      return true;
    case OFF_CONFIG:
      data = cfg_.num_siso | (cfg_.window_len << 8) | (cfg_.llr_width << 16) | (16u << 24);
      return true;
    case OFF_STATUS:
      data = status_value();
      return true;
    case OFF_IRQ_ENABLE:
      data = irq_enable_;
      return true;
    case OFF_DESC_K:
      data = desc_k_;
      return true;
    case OFF_DESC_F:
      data = desc_f_;
      return true;
    case OFF_DESC_CRC:
      data = desc_crc_;
      return true;
    case OFF_LEVEL:
      data = uint32_t(ring_.size()) | (uint32_t(fifo_.size()) << 8);
      return true;
    case OFF_COMPLETION:
      if (fifo_.empty()) return false;
      data = fifo_.front();
      return true;
    case OFF_DESC_PUSH:
    case OFF_ABORT:
    case OFF_STAT_CLEAR:
      return true;
    default:
      if (offset >= OFF_STAT_JOBS_OK && offset <= OFF_STAT_CYCLES) {
        data = stats_[(offset - OFF_STAT_JOBS_OK) / 4];
        return true;
      }
      return false;
  }
}

CycleOut RegsModel::outputs(const CycleIn &in) const {
  CycleOut out;
  out.pready = true;
  out.irq = (status_value() & irq_enable_) != 0;
  const ApbIn &apb = in.apb;
  if (!(apb.psel && apb.penable)) return out;
  uint32_t offset = apb.paddr & 0xFFCu;
  Kind kind = kind_of(offset);
  if (apb.pwrite) {
    switch (kind) {
      case Kind::UNMAPPED:
      case Kind::READ_ONLY:
        out.pslverr = true;
        break;
      case Kind::COMMAND:
        out.pslverr = apb.pstrb != 0xF || (offset == OFF_DESC_PUSH && ring_.size() == NUM_SLOTS);
        break;
      case Kind::READ_WRITE:
        break;
    }
  } else {
    uint32_t data = 0;
    bool ok = read_register(offset, data);
    out.pslverr = !ok;
    out.prdata = ok ? data : 0;
  }
  return out;
}

void RegsModel::step(const CycleIn &in) {
  const ApbIn &apb = in.apb;
  bool access = apb.psel && apb.penable;
  uint32_t offset = apb.paddr & 0xFFCu;
  bool write = access && apb.pwrite;
  bool read = access && !apb.pwrite;
  bool full_strobes = apb.pstrb == 0xF;
  uint32_t sticky_set = 0;
  uint32_t sticky_clear = 0;

  // Decisions on the state at the start of the cycle
  bool retire = !ring_.empty() && ring_.front().done && fifo_.size() < FIFO_DEPTH;
  bool pop = read && offset == OFF_COMPLETION && !fifo_.empty();
  if (read && offset == OFF_COMPLETION && fifo_.empty()) sticky_set |= STICKY_COMP_EMPTY;

  // Tags reserved in this cycle, by the loader's event or by an input error of a queued job that
  // meets the job's abort. A push sees them at once.
  bool event_reserve = in.reserve_valid;
  unsigned event_reserve_tag = in.reserve_tag & 0xFF;
  bool abort_reserve = false;
  unsigned abort_reserve_tag = 0;
  if (in.finish[0].valid && in.finish[0].status == ST_INPUT_ERROR && in.loader_queued) {
    int j = find_slot(in.finish[0].slot);
    if (j >= 0 && ring_[size_t(j)].abort) {
      abort_reserve = true;
      abort_reserve_tag = ring_[size_t(j)].desc.tag;
    }
  }

  bool push = false;
  Job pushed;
  if (write && offset == OFF_DESC_PUSH && full_strobes) {
    if (ring_.size() == NUM_SLOTS) {
      sticky_set |= STICKY_SLOT_FULL;
    } else {
      push = true;
      Descriptor &d = pushed.desc;
      d.tag = apb.pwdata & 0xFF;
      d.iter_m1 = (apb.pwdata >> 8) & 7;
      d.stop_crc_en = (apb.pwdata >> 12) & 1;
      d.stop_agree_en = (apb.pwdata >> 13) & 1;
      d.scale_off = (apb.pwdata >> 14) & 1;
      d.k = desc_k_ & 0x1FFF;
      d.f1 = desc_f_ & 0x1FFF;
      d.f2 = (desc_f_ >> 16) & 0x1FFF;
      d.crc_poly = desc_crc_;
      bool reserved_now = reserved_[d.tag] || (event_reserve && event_reserve_tag == d.tag) ||
                          (abort_reserve && abort_reserve_tag == d.tag);
      bool legal = k_in_lte_set(d.k) && (d.f1 % 2 == 1) && (d.f2 % 2 == 0) && d.f1 < d.k &&
                   d.f2 < d.k && !reserved_now;
      if (!legal) {
        pushed.done = true;
        pushed.status = ST_REJECTED;
      }
    }
  }

  // Abort before the decision and finish flags of this cycle land, excluding the jobs decided or
  // finished now
  if (write && offset == OFF_ABORT && full_strobes) {
    unsigned tag = apb.pwdata & 0xFF;
    bool matched = false;
    for (size_t j = 0; j < ring_.size() && !matched; ++j) {
      Job &job = ring_[j];
      bool decided_now = in.decide_valid && in.decide_slot == slot_of(j);
      bool finished_now = false;
      for (const FinishIn &f : in.finish)
        finished_now = finished_now || (f.valid && f.slot == slot_of(j));
      if (job.desc.tag == tag && !job.done && !job.decided && !job.abort && !decided_now &&
          !finished_now) {
        job.abort = true;
        matched = true;
      }
    }
    if (!matched) sticky_set |= STICKY_ABORT_NO_MATCH;
  }

  // Finish events and decisions. An input error from the loader that meets an abort of its
  // decision cycle completes the job ABORTED.
  for (unsigned source = 0; source < 3; ++source) {
    const FinishIn &f = in.finish[source];
    if (!f.valid) continue;
    int j = find_slot(f.slot);
    if (j < 0) continue;
    Job &job = ring_[size_t(j)];
    unsigned status = f.status;
    if (source == 0 && status == ST_INPUT_ERROR && job.abort) status = ST_ABORTED;
    job.done = true;
    job.status = status;
    job.halves = f.halves;
    job.crc_pass = f.crc_pass;
    job.stop = f.stop;
  }
  if (in.decide_valid) {
    int j = find_slot(in.decide_slot);
    if (j >= 0) ring_[size_t(j)].decided = true;
  }

  // Retire into the completion FIFO
  if (pop) fifo_.pop_front();
  unsigned stat_increment[8] = {};
  if (retire) {
    const Job &job = ring_.front();
    uint32_t image = job.desc.tag | (job.status << 8) | (job.halves << 10) |
                     (uint32_t(job.crc_pass) << 15) | (job.stop << 16);
    fifo_.push_back(image);
    switch (job.status) {
      case ST_OK:
        stat_increment[STAT_OK] = 1;
        stat_increment[STAT_CRC] = job.crc_pass ? 1 : 0;
        break;
      case ST_REJECTED:
        stat_increment[STAT_REJ] = 1;
        break;
      case ST_ABORTED:
        stat_increment[STAT_ABT] = 1;
        break;
      default:
        stat_increment[STAT_INERR] = 1;
        break;
    }
    ring_.pop_front();
    head_ = (head_ + 1) & 31u;
  }
  if (push) {
    SlotEntry &slot = entries_[(head_ + ring_.size()) & 15u];
    slot.written = true;
    slot.desc = pushed.desc;
    slot.geom = geometry(pushed.desc.k);
    ring_.push_back(pushed);
  }

  // Reserved tags, each freed on its own. A reservation in the cycle of a
  // free of the same tag survives it.
  if (in.free_all) reserved_.reset();
  if (in.free_valid) reserved_.reset(in.free_tag & 0xFF);
  if (event_reserve) reserved_.set(event_reserve_tag);
  if (abort_reserve) reserved_.set(abort_reserve_tag);

  // Register writes
  if (write) {
    switch (offset) {
      case OFF_STATUS:
        if (apb.pstrb & 1) sticky_clear = apb.pwdata & 0xF;
        break;
      case OFF_IRQ_ENABLE:
        irq_enable_ = merge_bytes(irq_enable_, apb.pwdata, apb.pstrb) & 0x10Fu;
        break;
      case OFF_DESC_K:
        desc_k_ = merge_bytes(desc_k_, apb.pwdata, apb.pstrb) & 0x1FFFu;
        break;
      case OFF_DESC_F:
        desc_f_ = merge_bytes(desc_f_, apb.pwdata, apb.pstrb) & 0x1FFF1FFFu;
        break;
      case OFF_DESC_CRC:
        desc_crc_ = merge_bytes(desc_crc_, apb.pwdata, apb.pstrb) & 0xFFFFFFu;
        break;
      default:
        break;
    }
  }

  // Sticky bits, a new event wins over a clear in the same cycle
  if (in.unknown_packet) sticky_set |= STICKY_UNKNOWN_PACKET;
  sticky_ = (sticky_ & ~sticky_clear) | sticky_set;

  // Statistics
  stat_increment[STAT_HALF] = in.half_done ? 1 : 0;
  stat_increment[STAT_BUSY] = in.siso_busy ? 1 : 0;
  stat_increment[STAT_CYC] = 1;
  bool clear = write && offset == OFF_STAT_CLEAR && full_strobes && (apb.pwdata & 1);
  for (unsigned s = 0; s < 8; ++s) stats_[s] = clear ? 0 : stats_[s] + stat_increment[s];
}
