#ifndef REGS_MODEL_H
#define REGS_MODEL_H

#include <bitset>
#include <cstdint>
#include <deque>

// Register map
enum : uint32_t {
  OFF_ID = 0x000,
  OFF_CONFIG = 0x004,
  OFF_STATUS = 0x008,
  OFF_IRQ_ENABLE = 0x00C,
  OFF_DESC_K = 0x010,
  OFF_DESC_F = 0x014,
  OFF_DESC_CRC = 0x018,
  OFF_DESC_PUSH = 0x01C,
  OFF_LEVEL = 0x020,
  OFF_COMPLETION = 0x024,
  OFF_ABORT = 0x028,
  OFF_STAT_JOBS_OK = 0x040,
  OFF_STAT_JOBS_REJECTED = 0x044,
  OFF_STAT_JOBS_ABORTED = 0x048,
  OFF_STAT_JOBS_INPUT_ERROR = 0x04C,
  OFF_STAT_CRC_PASS = 0x050,
  OFF_STAT_HALVES = 0x054,
  OFF_STAT_SISO_BUSY = 0x058,
  OFF_STAT_CYCLES = 0x05C,
  OFF_STAT_CLEAR = 0x060,
};

enum JobStatus { ST_OK = 0, ST_REJECTED = 1, ST_INPUT_ERROR = 2, ST_ABORTED = 3 };

struct ModelConfig {
  unsigned num_siso = 16;
  unsigned window_len = 32;
  unsigned llr_width = 6;
};

struct ApbIn {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  unsigned pstrb = 0;
};

struct FinishIn {
  bool valid = false;
  unsigned slot = 0;
  unsigned status = 0;
  unsigned halves = 0;
  bool crc_pass = false;
  unsigned stop = 0;
};

struct CycleIn {
  ApbIn apb;
  FinishIn finish[3];     // loader, ctrl, output
  bool loader_queued = false;  // the loader's job had placed no beat
  bool decide_valid = false;
  unsigned decide_slot = 0;
  bool reserve_valid = false;
  unsigned reserve_tag = 0;
  bool free_valid = false;
  unsigned free_tag = 0;
  bool free_all = false;
  bool unknown_packet = false;
  bool siso_busy = false;
  bool half_done = false;
  unsigned read_slot = 0;  // loader's read address
  unsigned job_slot = 0;   // loader's job slot
};

struct CycleOut {
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  bool irq = false;
};

struct Descriptor {
  unsigned tag = 0;
  unsigned k = 0;
  unsigned f1 = 0;
  unsigned f2 = 0;
  uint32_t crc_poly = 0;
  unsigned iter_m1 = 0;
  bool stop_crc_en = false;
  bool stop_agree_en = false;
  bool scale_off = false;
  bool operator==(const Descriptor &o) const {
    return tag == o.tag && k == o.k && f1 == o.f1 && f2 == o.f2 && crc_poly == o.crc_poly &&
           iter_m1 == o.iter_m1 && stop_crc_en == o.stop_crc_en &&
           stop_agree_en == o.stop_agree_en && scale_off == o.scale_off;
  }
};

// Geometry of a job: P = 2^log2p lanes of seg_len positions, last_step radix-4 steps minus one.
struct Geometry {
  unsigned log2p = 0;
  unsigned seg_len = 0;
  unsigned last_step = 0;
  bool operator==(const Geometry &o) const {
    return log2p == o.log2p && seg_len == o.seg_len && last_step == o.last_step;
  }
};

// Contents of a ring slot, kept after the job leaves until the next push into the slot.
struct SlotEntry {
  bool written = false;
  Descriptor desc;
  Geometry geom;
};

struct Job {
  Descriptor desc;
  bool done = false;
  bool abort = false;
  bool decided = false;
  unsigned status = 0;
  unsigned halves = 0;
  bool crc_pass = false;
  unsigned stop = 0;
};

// Behavioural model of the register file and job ring, one call per clock.
class RegsModel {
 public:
  explicit RegsModel(const ModelConfig &cfg);

  void reset();
  CycleOut outputs(const CycleIn &in) const;
  void step(const CycleIn &in);

  static bool k_in_lte_set(unsigned k);
  Geometry geometry(unsigned k) const;

  // Ring view
  unsigned head() const { return head_; }
  unsigned tail() const { return (head_ + ring_.size()) & 31u; }
  unsigned slot_of(size_t index) const { return (head_ + index) & 15u; }
  const std::deque<Job> &ring() const { return ring_; }
  size_t fifo_level() const { return fifo_.size(); }
  bool reserved(unsigned tag) const { return reserved_[tag]; }
  uint16_t done_mask() const;
  uint16_t abort_mask() const;
  uint32_t stat(unsigned index) const { return stats_[index]; }
  const SlotEntry &entry(unsigned slot) const { return entries_[slot & 15u]; }

 private:
  enum { NUM_SLOTS = 16, FIFO_DEPTH = 16 };
  enum { STAT_OK, STAT_REJ, STAT_ABT, STAT_INERR, STAT_CRC, STAT_HALF, STAT_BUSY, STAT_CYC };

  bool read_register(uint32_t offset, uint32_t &data) const;
  uint32_t status_value() const;
  uint32_t irq_enable_value() const { return irq_enable_; }
  int find_slot(unsigned slot) const;

  ModelConfig cfg_;
  std::deque<Job> ring_;
  SlotEntry entries_[NUM_SLOTS];  // not cleared by a reset, as in the ring
  unsigned head_ = 0;
  std::deque<uint32_t> fifo_;  // COMPLETION register images
  std::bitset<256> reserved_;
  uint32_t sticky_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t desc_k_ = 0;
  uint32_t desc_f_ = 0;
  uint32_t desc_crc_ = 0;
  uint32_t stats_[8] = {};
};

#endif
