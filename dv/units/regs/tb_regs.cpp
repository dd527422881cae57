#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhtd_regs.h"
#include "htd_regs.h"
#include "regs_model.h"
#include "verilated.h"

#ifndef HTD_NUM_SISO
#define HTD_NUM_SISO 16
#endif
#ifndef HTD_WINDOW_LEN
#define HTD_WINDOW_LEN 32
#endif
#ifndef HTD_LLR_WIDTH
#define HTD_LLR_WIDTH 6
#endif

namespace {

// The firmware header must agree with the register map used here.
static_assert(HTD_REG_ID == OFF_ID && HTD_REG_CONFIG == OFF_CONFIG && HTD_REG_STATUS == OFF_STATUS &&
                  HTD_REG_IRQ_ENABLE == OFF_IRQ_ENABLE && HTD_REG_DESC_K == OFF_DESC_K &&
                  HTD_REG_DESC_F == OFF_DESC_F && HTD_REG_DESC_CRC == OFF_DESC_CRC &&
                  HTD_REG_DESC_PUSH == OFF_DESC_PUSH && HTD_REG_LEVEL == OFF_LEVEL &&
                  HTD_REG_COMPLETION == OFF_COMPLETION && HTD_REG_ABORT == OFF_ABORT &&
                  HTD_REG_STAT_JOBS_OK == OFF_STAT_JOBS_OK &&
                  HTD_REG_STAT_JOBS_REJECTED == OFF_STAT_JOBS_REJECTED &&
                  HTD_REG_STAT_JOBS_ABORTED == OFF_STAT_JOBS_ABORTED &&
                  HTD_REG_STAT_JOBS_INPUT_ERROR == OFF_STAT_JOBS_INPUT_ERROR &&
                  HTD_REG_STAT_CRC_PASS == OFF_STAT_CRC_PASS &&
                  HTD_REG_STAT_HALVES == OFF_STAT_HALVES &&
                  HTD_REG_STAT_SISO_BUSY == OFF_STAT_SISO_BUSY &&
                  HTD_REG_STAT_CYCLES == OFF_STAT_CYCLES && HTD_REG_STAT_CLEAR == OFF_STAT_CLEAR,
              "register offsets");
static_assert(HTD_JOB_OK == ST_OK && HTD_JOB_REJECTED == ST_REJECTED &&
                  HTD_JOB_INPUT_ERROR == ST_INPUT_ERROR && HTD_JOB_ABORTED == ST_ABORTED,
              "status codes");

constexpr uint32_t field(uint32_t word, uint32_t mask, uint32_t shift) { return (word & mask) >> shift; }

constexpr unsigned TAG_BITS = 8;
constexpr unsigned SRC_LOADER = 0;
constexpr unsigned SRC_CTRL = 1;
constexpr unsigned SRC_OUTPUT = 2;

uint64_t wide_bits(const uint32_t *words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

uint16_t pack_finish(const FinishIn &f) {
  return uint16_t((f.slot & 0xF) << 10 | (f.status & 3) << 8 | (f.halves & 0x1F) << 3 |
                  (f.crc_pass ? 1u : 0u) << 2 | (f.stop & 3));
}

// Loader event {finish_valid, finish, finish_queued, reserve_valid, reserve_tag, free_valid,
// free_tag, free_all, unknown_packet}
uint64_t pack_loader_event(const CycleIn &in) {
  const FinishIn &f = in.finish[SRC_LOADER];
  uint64_t word = uint64_t(f.valid ? 1 : 0);
  word = (word << 14) | pack_finish(f);
  word = (word << 1) | uint64_t(in.loader_queued ? 1 : 0);
  word = (word << 1) | uint64_t(in.reserve_valid ? 1 : 0);
  word = (word << 8) | (in.reserve_tag & 0xFFu);
  word = (word << 1) | uint64_t(in.free_valid ? 1 : 0);
  word = (word << 8) | (in.free_tag & 0xFFu);
  word = (word << 1) | uint64_t(in.free_all ? 1 : 0);
  word = (word << 1) | uint64_t(in.unknown_packet ? 1 : 0);
  return word;
}

// Field widths of the build, from the specification's limits
unsigned step_width() {
  unsigned width = 0;
  while ((1u << width) < 6144u / HTD_NUM_SISO / 2) ++width;
  return width;
}

Descriptor unpack_descriptor(const uint32_t *words, unsigned base) {
  Descriptor d;
  d.scale_off = wide_bits(words, base + 0, 1);
  d.stop_agree_en = wide_bits(words, base + 1, 1);
  d.stop_crc_en = wide_bits(words, base + 2, 1);
  d.iter_m1 = unsigned(wide_bits(words, base + 3, 3));
  d.crc_poly = uint32_t(wide_bits(words, base + 6, 24));
  d.f2 = unsigned(wide_bits(words, base + 30, 13));
  d.f1 = unsigned(wide_bits(words, base + 43, 13));
  d.k = unsigned(wide_bits(words, base + 56, 13));
  d.tag = unsigned(wide_bits(words, base + 69, 8));
  return d;
}

// Loader read entry {tag, log2p, seg_len}
struct LoadEntry {
  unsigned tag = 0;
  unsigned log2p = 0;
  unsigned seg_len = 0;
};

LoadEntry unpack_load_entry(uint32_t word) {
  LoadEntry e;
  e.seg_len = word & 0x1FFFu;
  e.log2p = (word >> 13) & 7u;
  e.tag = (word >> 16) & 0xFFu;
  return e;
}

// Controller read entry {desc, geom}
SlotEntry unpack_slot_entry(const uint32_t *words) {
  const unsigned sw = step_width();
  SlotEntry e;
  e.written = true;
  e.geom.last_step = unsigned(wide_bits(words, 0, sw));
  e.geom.seg_len = unsigned(wide_bits(words, sw, 13));
  e.geom.log2p = unsigned(wide_bits(words, sw + 13, 3));
  e.desc = unpack_descriptor(words, sw + 16);
  return e;
}

struct Completion {
  unsigned tag, status, halves, stop;
  bool crc_pass;
};

Completion unpack_completion(uint32_t word) {
  return Completion{field(word, HTD_COMPLETION_TAG_MASK, HTD_COMPLETION_TAG_SHIFT),
                    field(word, HTD_COMPLETION_STATUS_MASK, HTD_COMPLETION_STATUS_SHIFT),
                    field(word, HTD_COMPLETION_HALVES_MASK, HTD_COMPLETION_HALVES_SHIFT),
                    field(word, HTD_COMPLETION_STOP_MASK, HTD_COMPLETION_STOP_SHIFT),
                    field(word, HTD_COMPLETION_CRC_PASS_MASK, HTD_COMPLETION_CRC_PASS_SHIFT) != 0};
}

struct EnvRates {
  double finish = 0.0;
  double decide = 0.0;
  double clear = 0.0;
  double free = 0.0;
  double unknown = 0.0;
  double busy = 0.0;
  double half = 0.0;
};

class Bench {
 public:
  Bench(int argc, char **argv) : ctx_(new VerilatedContext), model_(model_config()) {
    ctx_->commandArgs(argc, argv);
    ctx_->errorLimit(1000000);
    dut_.reset(new Vhtd_regs(ctx_.get()));
    idle_inputs();

    // rst_n starts high, so that hold_reset gives it a falling edge at time zero
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->reset_regs_in_service = 0;
    dut_->eval();
  }
  ~Bench() { dut_->final(); }

  static ModelConfig model_config() {
    ModelConfig cfg;
    cfg.num_siso = HTD_NUM_SISO;
    cfg.window_len = HTD_WINDOW_LEN;
    cfg.llr_width = HTD_LLR_WIDTH;
    return cfg;
  }

  // TEST BOOKKEEPING
  void begin(const std::string &name, unsigned seed) {
    name_ = name;
    errors_ = 0;
    rng_.seed(seed);
    env_ = EnvRates();
    pending_ = CycleIn();
    hold_reset(3);
  }
  unsigned errors() const { return errors_; }
  const std::string &name() const { return name_; }

  void fail(const char *fmt, ...) {
    ++errors_;
    if (errors_ > 10) return;
    char text[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    std::printf("  [%s] cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_, text);
  }
  void expect(bool condition, const char *what) {
    if (!condition) fail("expectation failed: %s", what);
  }
  void expect_eq(uint64_t got, uint64_t want, const char *what) {
    if (got != want)
      fail("%s: got 0x%llx, want 0x%llx", what, (unsigned long long)got,
           (unsigned long long)want);
  }

  // RESET
  // The APB inputs of the last reset cycle can hold a setup phase, so that
  // the access phase falls in the first cycle after the release. The
  // in-service flag follows the internal reset, as the synchronizer sets it.
  void hold_reset(unsigned cycles, const ApbIn &last = ApbIn()) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->reset_regs_in_service = 0;
    idle_inputs();
    dut_->eval();
    model_.reset();
    pending_ = CycleIn();
    for (unsigned i = 0; i < cycles; ++i) {
      dut_->clk = 0;
      CycleIn in;
      if (i + 1 == cycles) in.apb = last;
      drive(in);
      dut_->eval();
      if (dut_->apb_pready) fail("apb_pready high in reset");
      if (dut_->irq) fail("irq high in reset");
      tick();
      expect_ports(in, model_.entry(in.job_slot));
    }
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->reset_regs_in_service = 1;
    dut_->eval();
  }

  // ONE CLOCK
  CycleOut cycle(const ApbIn &apb) {
    CycleIn in = pending_;
    pending_ = CycleIn();
    in.apb = apb;
    random_environment(in);
    dut_->clk = 0;
    drive(in);
    dut_->eval();

    CycleOut want = model_.outputs(in);
    CycleOut got;
    got.pready = dut_->apb_pready;
    got.prdata = dut_->apb_prdata;
    got.pslverr = dut_->apb_pslverr;
    got.irq = dut_->irq;
    if (got.pready != want.pready) fail("apb_pready %d, model %d", got.pready, want.pready);
    if (got.irq != want.irq) fail("irq %d, model %d", got.irq, want.irq);
    if (apb.psel && apb.penable) {
      if (got.pslverr != want.pslverr)
        fail("apb_pslverr %d, model %d at 0x%03x (%s)", got.pslverr, want.pslverr, apb.paddr,
             apb.pwrite ? "write" : "read");
      if (!apb.pwrite && got.prdata != want.prdata)
        fail("apb_prdata 0x%08x, model 0x%08x at 0x%03x", got.prdata, want.prdata, apb.paddr);
    }
    compare_ring();

    unsigned assertion_errors_before = ctx_->errorCount();
    const SlotEntry ctrl_before = model_.entry(in.job_slot);
    tick();
    model_.step(in);
    expect_ports(in, ctrl_before);
    if (ctx_->errorCount() != assertion_errors_before) fail("checker assertion failed");
    return got;
  }

  // APB MASTER
  CycleOut transfer(bool write, uint32_t addr, uint32_t data, unsigned strb) {
    ApbIn apb;
    apb.psel = true;
    apb.pwrite = write;
    apb.paddr = addr & 0xFFF;
    apb.pwdata = data;
    apb.pstrb = write ? strb : 0;
    cycle(apb);
    apb.penable = true;
    return cycle(apb);
  }
  bool write(uint32_t addr, uint32_t data, unsigned strb = 0xF) {
    return transfer(true, addr, data, strb).pslverr;
  }
  uint32_t read(uint32_t addr, bool *error = nullptr) {
    CycleOut out = transfer(false, addr, 0, 0);
    if (error) *error = out.pslverr;
    return out.prdata;
  }
  void idle(unsigned cycles) {
    for (unsigned i = 0; i < cycles; ++i) cycle(ApbIn());
  }

  // Firmware-level push of a descriptor through the staging registers.
  bool push(unsigned k, unsigned f1, unsigned f2, unsigned tag, uint32_t crc = 0x864CFB,
            unsigned iter_m1 = 7, unsigned flags = 0) {
    write(OFF_DESC_K, k);
    write(OFF_DESC_F, (f2 << 16) | f1);
    write(OFF_DESC_CRC, crc);
    return write(OFF_DESC_PUSH, (flags << 12) | (iter_m1 << 8) | tag);
  }
  bool push_tag(unsigned tag) { return write(OFF_DESC_PUSH, tag); }

  // SIDE INPUTS FOR THE NEXT CYCLE
  CycleIn &next() { return pending_; }
  void finish_next(unsigned source, unsigned slot, unsigned status, unsigned halves = 0,
                   bool crc_pass = false, unsigned stop = 0) {
    FinishIn &f = pending_.finish[source];
    f.valid = true;
    f.slot = slot;
    f.status = status;
    f.halves = halves;
    f.crc_pass = crc_pass;
    f.stop = stop;
  }
  EnvRates &env() { return env_; }
  bool irq() const { return dut_->irq; }
  RegsModel &model() { return model_; }
  std::mt19937 &rng() { return rng_; }
  unsigned random(unsigned bound) { return unsigned(rng_() % bound); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  // Drains every completion through COMPLETION reads and returns them.
  std::vector<Completion> drain() {
    std::vector<Completion> out;
    for (unsigned guard = 0; guard < 64; ++guard) {
      bool error = false;
      uint32_t word = read(OFF_COMPLETION, &error);
      if (error) break;
      out.push_back(unpack_completion(word));
    }
    return out;
  }

  // Slot of the n-th oldest job in the ring, and the tag pushed into a slot.
  unsigned slot_at(unsigned index) const { return model_.slot_of(index); }
  unsigned tag_of(unsigned slot) const { return model_.entry(slot).desc.tag; }

  // A loader finish in the next cycle, with the job's tag as the loader sends it.
  void loader_finish_next(unsigned slot, unsigned status, bool queued) {
    finish_next(SRC_LOADER, slot, status);
    pending_.loader_queued = queued;
    pending_.reserve_valid = status == ST_ABORTED && queued;
    pending_.reserve_tag = tag_of(slot);
  }

  // READ PORTS
  // The slots the loader names from the next cycle on, random when negative.
  void name_slots(int read_slot, int job_slot) {
    forced_read_slot_ = read_slot;
    forced_job_slot_ = job_slot;
  }
  LoadEntry loader_cur() const { return unpack_load_entry(dut_->ring_loader_cur); }
  LoadEntry loader_next() const { return unpack_load_entry(dut_->ring_loader_next); }
  SlotEntry ctrl_next() const { return unpack_slot_entry(dut_->ring_ctrl_next.data()); }
  bool port_reserved(unsigned tag) const {
    return ((dut_->ring_loader_reserved.data()[tag / 32] >> (tag % 32)) & 1u) != 0;
  }

 private:
  void idle_inputs() { drive(CycleIn()); }

  void drive(const CycleIn &in) {
    dut_->apb_psel = in.apb.psel;
    dut_->apb_penable = in.apb.penable;
    dut_->apb_pwrite = in.apb.pwrite;
    dut_->apb_paddr = in.apb.paddr;
    dut_->apb_pwdata = in.apb.pwdata;
    dut_->apb_pstrb = in.apb.pstrb;
    dut_->apb_pprot = in.apb.psel ? 2 : 0;
    dut_->loader_ring_event = pack_loader_event(in);
    dut_->ctrl_ring_finish_valid = in.finish[SRC_CTRL].valid;
    dut_->ctrl_ring_finish = pack_finish(in.finish[SRC_CTRL]);
    dut_->output_ring_finish_valid = in.finish[SRC_OUTPUT].valid;
    dut_->output_ring_finish = pack_finish(in.finish[SRC_OUTPUT]);
    dut_->ctrl_ring_decide_valid = in.decide_valid;
    dut_->ctrl_ring_decide_slot = in.decide_slot;
    dut_->siso_regs_busy = in.siso_busy;
    dut_->ctrl_regs_half_done = in.half_done;
    dut_->loader_ring_read_slot = in.read_slot & 15u;
    dut_->loader_ring_job_slot = in.job_slot & 15u;
  }

  // The loader ports show the named slot as it is after the cycle's push, and the controller
  // port shows it as it was before.
  void expect_ports(const CycleIn &in, const SlotEntry &ctrl_before) {
    port_cur_ = model_.entry(in.read_slot);
    port_next_ = model_.entry((in.read_slot + 1) & 15u);
    port_ctrl_ = ctrl_before;
    port_slot_ = in.read_slot & 15u;
    port_job_slot_ = in.job_slot & 15u;
  }

  void compare_load_port(const char *port, const LoadEntry &got, const SlotEntry &want,
                         unsigned slot) {
    if (!want.written) return;
    if (got.tag != want.desc.tag || got.log2p != want.geom.log2p ||
        got.seg_len != want.geom.seg_len)
      fail("%s of slot %u: tag 0x%02x log2p %u seg_len %u, model 0x%02x %u %u", port, slot,
           got.tag, got.log2p, got.seg_len, want.desc.tag, want.geom.log2p, want.geom.seg_len);
  }

  void compare_ports() {
    compare_load_port("ring_loader_cur", loader_cur(), port_cur_, port_slot_);
    compare_load_port("ring_loader_next", loader_next(), port_next_, (port_slot_ + 1) & 15u);
    if (!port_ctrl_.written) return;
    SlotEntry got = ctrl_next();
    if (!(got.desc == port_ctrl_.desc))
      fail("ring_ctrl_next descriptor of slot %u differs from the model", port_job_slot_);
    if (!(got.geom == port_ctrl_.geom))
      fail("ring_ctrl_next geometry of slot %u: log2p %u seg_len %u last_step %u, model %u %u %u",
           port_job_slot_, got.geom.log2p, got.geom.seg_len, got.geom.last_step,
           port_ctrl_.geom.log2p, port_ctrl_.geom.seg_len, port_ctrl_.geom.last_step);
  }

  void tick() {
    dut_->clk = 1;
    ctx_->timeInc(1);
    dut_->eval();
    ctx_->timeInc(1);
    ++cycle_;
  }

  void compare_ring() {
    if (dut_->ring_loader_tail != model_.tail()) fail("ring_loader_tail %u, model %u", dut_->ring_loader_tail, model_.tail());
    if (dut_->ring_loader_slot_done != model_.done_mask())
      fail("ring_loader_slot_done 0x%04x, model 0x%04x", dut_->ring_loader_slot_done, model_.done_mask());
    if (dut_->ring_slot_abort != model_.abort_mask())
      fail("ring_slot_abort 0x%04x, model 0x%04x", dut_->ring_slot_abort, model_.abort_mask());
    const uint32_t *words = dut_->ring_loader_slot_tag.data();
    for (size_t j = 0; j < model_.ring().size(); ++j) {
      unsigned slot = model_.slot_of(j);
      unsigned got = unsigned(wide_bits(words, slot * TAG_BITS, TAG_BITS));
      if (got != model_.ring()[j].desc.tag)
        fail("ring_loader_slot_tag[%u] 0x%02x, model 0x%02x", slot, got, model_.ring()[j].desc.tag);
    }
    for (unsigned tag = 0; tag < 256; ++tag) {
      if (port_reserved(tag) != model_.reserved(tag)) {
        fail("ring_loader_reserved[0x%02x] %d, model %d", tag, port_reserved(tag),
             model_.reserved(tag));
        break;
      }
    }
    compare_ports();
  }

  // Random finish, decision and loader events, only at legal targets. As in the engine, a job
  // marked aborted is never decided and finishes ABORTED, except that the loader may still
  // report an input error that the ring turns into ABORTED. The loader reserves a tag only with
  // a job it finishes ABORTED before the job placed a beat, and not always then, because a job
  // whose stale packet went first reserves nothing. It ends one reservation only with an
  // unknown packet.
  void random_environment(CycleIn &in) {
    const auto &ring = model_.ring();
    const uint16_t aborted = model_.abort_mask();
    std::vector<unsigned> open_slots;
    std::vector<unsigned> undecided;
    for (size_t j = 0; j < ring.size(); ++j) {
      if (ring[j].done) continue;
      unsigned slot = model_.slot_of(j);
      bool taken = false;
      for (const FinishIn &f : in.finish) taken = taken || (f.valid && f.slot == slot);
      if (!taken) open_slots.push_back(slot);
      if (!ring[j].decided && !ring[j].abort) undecided.push_back(slot);
    }
    for (unsigned source = 0; source < 3; ++source) {
      FinishIn &f = in.finish[source];
      if (f.valid || open_slots.empty() || !chance(env_.finish)) continue;
      unsigned pick = random(unsigned(open_slots.size()));
      f.valid = true;
      f.slot = open_slots[pick];
      bool slot_aborted = ((aborted >> f.slot) & 1) != 0;
      if (source == SRC_LOADER) {
        f.status = (slot_aborted && chance(0.5)) ? unsigned(ST_ABORTED) : unsigned(ST_INPUT_ERROR);
        f.halves = 0;
        f.crc_pass = false;
        f.stop = 0;
        in.loader_queued = chance(0.5);
        in.reserve_valid = f.status == ST_ABORTED && in.loader_queued && chance(0.8);
        in.reserve_tag = tag_of(f.slot);
      } else {
        f.status = slot_aborted ? unsigned(ST_ABORTED) : random(4);
        f.halves = random(17);
        f.crc_pass = chance(0.5);
        f.stop = random(4);
      }
      open_slots.erase(open_slots.begin() + pick);
    }
    if (!in.decide_valid && !undecided.empty() && chance(env_.decide)) {
      in.decide_valid = true;
      in.decide_slot = undecided[random(unsigned(undecided.size()))];
    }
    if (!in.free_valid && chance(env_.free)) {
      in.free_valid = true;
      in.free_tag = random(16);
      in.unknown_packet = true;
    }
    bool queued_finish = in.finish[SRC_LOADER].valid && in.loader_queued;
    in.free_all = in.free_all || (!queued_finish && chance(env_.clear));
    in.unknown_packet = in.unknown_packet || chance(env_.unknown);
    in.siso_busy = in.siso_busy || chance(env_.busy);
    in.half_done = in.half_done || chance(env_.half);

    // The loader reads at the tail or just below it often, so that pushes meet both ports.
    const unsigned tail_slot = model_.tail() & 15u;
    switch (random(4)) {
      case 0:
        in.read_slot = tail_slot;
        break;
      case 1:
        in.read_slot = (tail_slot + 15) & 15u;
        break;
      default:
        in.read_slot = random(16);
        break;
    }
    in.job_slot = (ring.empty() || chance(0.3)) ? random(16)
                                                : model_.slot_of(random(unsigned(ring.size())));
    if (forced_read_slot_ >= 0) in.read_slot = unsigned(forced_read_slot_);
    if (forced_job_slot_ >= 0) in.job_slot = unsigned(forced_job_slot_);
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vhtd_regs> dut_;
  RegsModel model_;
  CycleIn pending_;
  EnvRates env_;
  std::mt19937 rng_;
  std::string name_;
  unsigned errors_ = 0;
  uint64_t cycle_ = 0;
  int forced_read_slot_ = -1;
  int forced_job_slot_ = -1;
  SlotEntry port_cur_;
  SlotEntry port_next_;
  SlotEntry port_ctrl_;
  unsigned port_slot_ = 0;
  unsigned port_job_slot_ = 0;
};

// Legal QPP-like parameters for a block size (validity only, not a permutation check).
void legal_params(unsigned k, unsigned &f1, unsigned &f2) {
  f1 = (k / 2) | 1;
  f2 = (k / 4) & ~1u;
}

// Slots of the jobs in the ring that are not finished, oldest first.
std::vector<unsigned> open_slots(Bench &b) {
  std::vector<unsigned> slots;
  for (size_t j = 0; j < b.model().ring().size(); ++j)
    if (!b.model().ring()[j].done) slots.push_back(b.slot_at(unsigned(j)));
  return slots;
}

// Finishes every open job, one per cycle, from the given source.
void finish_all(Bench &b, unsigned source, unsigned status, unsigned halves = 0) {
  for (unsigned slot : open_slots(b)) {
    b.finish_next(source, slot, status, halves, status == ST_OK, status == ST_OK ? 1 : 0);
    b.idle(1);
  }
  b.idle(3);
}

// Completion statuses in order, REJECTED or not, against the expected list.
void expect_rejections(Bench &b, const std::vector<bool> &rejected) {
  finish_all(b, SRC_OUTPUT, ST_OK, 4);
  std::vector<Completion> got = b.drain();
  b.expect_eq(got.size(), rejected.size(), "completion count");
  for (size_t i = 0; i < got.size() && i < rejected.size(); ++i) {
    if ((got[i].status == ST_REJECTED) != rejected[i])
      b.fail("completion %zu (tag 0x%02x) status %u", i, got[i].tag, got[i].status);
    if (got[i].status == ST_REJECTED && (got[i].halves != 0 || got[i].crc_pass || got[i].stop != 0))
      b.fail("rejected completion %zu carries decoding results", i);
  }
}

// TESTS

void test_reset_values(Bench &b) {
  b.expect_eq(b.read(OFF_ID), 0x48544443u, "ID");
  b.expect_eq(HTD_ID_VALUE, 0x48544443u, "ID in the header");
  uint32_t config = b.read(OFF_CONFIG);
  b.expect_eq(field(config, HTD_CONFIG_NUM_SISO_MASK, HTD_CONFIG_NUM_SISO_SHIFT), HTD_NUM_SISO, "CONFIG.NUM_SISO");
  b.expect_eq(field(config, HTD_CONFIG_WINDOW_LEN_MASK, HTD_CONFIG_WINDOW_LEN_SHIFT), HTD_WINDOW_LEN,
              "CONFIG.WINDOW_LEN");
  b.expect_eq(field(config, HTD_CONFIG_LLR_WIDTH_MASK, HTD_CONFIG_LLR_WIDTH_SHIFT), HTD_LLR_WIDTH,
              "CONFIG.LLR_WIDTH");
  b.expect_eq(field(config, HTD_CONFIG_SLOTS_MASK, HTD_CONFIG_SLOTS_SHIFT), HTD_NUM_SLOTS, "CONFIG slots");
  const uint32_t zero_regs[] = {OFF_STATUS, OFF_IRQ_ENABLE, OFF_DESC_K, OFF_DESC_F, OFF_DESC_CRC,
                                OFF_LEVEL, OFF_DESC_PUSH, OFF_ABORT, OFF_STAT_CLEAR};
  for (uint32_t offset : zero_regs) {
    bool error = true;
    b.expect_eq(b.read(offset, &error), 0, "register after reset");
    b.expect(!error, "read of a mapped register returns no error");
  }
  for (uint32_t offset = OFF_STAT_JOBS_OK; offset < OFF_STAT_CYCLES; offset += 4)
    b.expect_eq(b.read(offset), 0, "job statistics after reset");
  b.expect(b.read(OFF_STAT_CYCLES) > 0, "STAT_CYCLES counts");

  // Access phase in the first cycle after the release
  ApbIn setup;
  setup.psel = true;
  setup.paddr = OFF_ID;
  b.hold_reset(2, setup);
  ApbIn access = setup;
  access.penable = true;
  CycleOut first = b.cycle(access);
  b.expect(first.pready, "pready in the first cycle after reset");
  b.expect_eq(first.prdata, 0x48544443u, "ID read in the first cycle after reset");

  // Setup phase in the first cycle after the release, a push right after it
  b.hold_reset(4);
  b.expect(!b.write(OFF_DESC_K, 40), "write right after reset");
  b.expect_eq(b.read(OFF_DESC_K), 40, "DESC_K right after reset");
}

void test_staging_strobes(Bench &b) {
  const uint32_t rw_regs[] = {OFF_DESC_K, OFF_DESC_F, OFF_DESC_CRC, OFF_IRQ_ENABLE};
  for (unsigned i = 0; i < 400; ++i) {
    uint32_t offset = rw_regs[b.random(4)];
    uint32_t data = b.rng()();
    unsigned strb = b.random(16);
    b.expect(!b.write(offset | b.random(4), data, strb), "staging write accepted");
    if (b.chance(0.5)) b.read(offset);
  }
  // Bytes written one at a time
  b.write(OFF_DESC_CRC, 0, 0xF);
  b.write(OFF_DESC_CRC, 0xAABBCCDD, 0x1);
  b.write(OFF_DESC_CRC, 0xAABBCCDD, 0x4);
  b.expect_eq(b.read(OFF_DESC_CRC), 0xBB00DD, "DESC_CRC byte strobes");
  b.write(OFF_DESC_F, 0);
  b.write(OFF_DESC_F, 0xFFFFFFFF, 0xC);
  b.expect_eq(b.read(OFF_DESC_F), 0x1FFF0000, "DESC_F upper strobes");
}

void test_pslverr(Bench &b) {
  bool error = false;
  const uint32_t unmapped[] = {0x02C, 0x030, 0x034, 0x038, 0x03C, 0x064, 0x100, 0x800, 0xFFC};
  for (uint32_t offset : unmapped) {
    b.expect_eq(b.read(offset, &error), 0, "unmapped read data");
    b.expect(error, "unmapped read errors");
    b.expect(b.write(offset, 0xFFFFFFFF), "unmapped write errors");
  }
  const uint32_t read_only[] = {OFF_ID,
                                OFF_CONFIG,
                                OFF_LEVEL,
                                OFF_COMPLETION,
                                OFF_STAT_JOBS_OK,
                                OFF_STAT_JOBS_REJECTED,
                                OFF_STAT_JOBS_ABORTED,
                                OFF_STAT_JOBS_INPUT_ERROR,
                                OFF_STAT_CRC_PASS,
                                OFF_STAT_HALVES,
                                OFF_STAT_SISO_BUSY,
                                OFF_STAT_CYCLES};
  for (uint32_t offset : read_only) b.expect(b.write(offset, 0xFFFFFFFF), "read-only write errors");
  b.expect_eq(b.read(OFF_ID), 0x48544443u, "ID unchanged");

  // Command writes with partial strobes have no effect
  unsigned f1, f2;
  legal_params(1024, f1, f2);
  b.write(OFF_DESC_K, 1024);
  b.write(OFF_DESC_F, (f2 << 16) | f1);
  for (unsigned strb = 0; strb < 15; ++strb) {
    b.expect(b.write(OFF_DESC_PUSH, 0x11, strb), "partial push errors");
    b.expect(b.write(OFF_ABORT, 0x11, strb), "partial abort errors");
    b.expect(b.write(OFF_STAT_CLEAR, 1, strb), "partial clear errors");
  }
  b.expect_eq(b.read(OFF_LEVEL), 0, "nothing pushed");
  b.expect_eq(b.read(OFF_STATUS), 0, "no sticky bit from partial commands");
  b.expect(b.read(OFF_STAT_CYCLES) > 100, "statistics not cleared");

  // Empty completion read
  b.expect_eq(b.read(OFF_COMPLETION, &error), 0, "empty completion data");
  b.expect(error, "empty completion errors");
  b.expect_eq(b.read(OFF_STATUS), 0x2, "COMP_EMPTY set");

  // Byte offsets are ignored
  b.expect_eq(b.read(OFF_ID | 3), 0x48544443u, "ID at byte offset 3");
  b.expect(b.write(OFF_CONFIG | 1, 0), "CONFIG write at byte offset 1 errors");
}

void test_status_irq(Bench &b) {
  // Raise every sticky bit
  b.write(OFF_IRQ_ENABLE, 0xFFFFFFFF);
  b.expect_eq(b.read(OFF_IRQ_ENABLE), 0x10F, "implemented enable bits");
  b.write(OFF_IRQ_ENABLE, 0);
  b.read(OFF_COMPLETION);
  b.write(OFF_ABORT, 0x77);
  b.next().unknown_packet = true;
  b.idle(1);
  b.expect_eq(b.read(OFF_STATUS), 0xE, "COMP_EMPTY, UNKNOWN_PACKET, ABORT_NO_MATCH");

  // Interrupt per enable bit
  for (unsigned bit = 1; bit < 4; ++bit) {
    b.write(OFF_IRQ_ENABLE, 1u << bit);
    b.idle(1);
  }
  b.write(OFF_IRQ_ENABLE, 0x1, 0x1);
  b.idle(1);

  // W1C honours the strobes and leaves the others set
  b.write(OFF_IRQ_ENABLE, 0xF);
  b.write(OFF_STATUS, 0x4, 0xE);
  b.expect_eq(b.read(OFF_STATUS), 0xE, "W1C without byte 0 strobe");
  b.write(OFF_STATUS, 0x4, 0x1);
  b.expect_eq(b.read(OFF_STATUS), 0xA, "W1C of UNKNOWN_PACKET");
  b.write(OFF_STATUS, 0x10A);
  b.expect_eq(b.read(OFF_STATUS), 0x0, "W1C of the rest");

  // A new event wins over a clear in the same cycle
  ApbIn apb;
  apb.psel = true;
  apb.pwrite = true;
  apb.paddr = OFF_STATUS;
  apb.pwdata = 0xF;
  apb.pstrb = 0xF;
  b.cycle(apb);
  apb.penable = true;
  b.next().unknown_packet = true;
  b.cycle(apb);
  b.expect_eq(b.read(OFF_STATUS), 0x4, "UNKNOWN_PACKET set while cleared");

  // COMP_AVAILABLE level and its interrupt
  b.write(OFF_STATUS, 0xF);
  b.write(OFF_IRQ_ENABLE, 0x100, 0x2);
  unsigned f1, f2;
  legal_params(40, f1, f2);
  b.push(40, f1, f2, 0x21);
  b.finish_next(SRC_OUTPUT, b.slot_at(0), ST_OK, 2, true, 2);
  b.idle(4);
  b.expect_eq(b.read(OFF_STATUS), 0x100, "COMP_AVAILABLE");
  b.read(OFF_COMPLETION);
  b.expect_eq(b.read(OFF_STATUS), 0x0, "COMP_AVAILABLE after the pop");
}

void test_validation(Bench &b) {
  struct Case {
    unsigned k, f1, f2;
    bool legal;
  };
  std::vector<Case> cases;
  const unsigned legal_k[] = {40,   48,   504,  512,  528,  544,  1008, 1024,
                              1056, 1088, 2016, 2048, 2112, 2176, 6080, 6144};
  const unsigned illegal_k[] = {0,    8,    32,   39,   41,   44,   513,  520,  536,
                                1032, 1040, 1072, 2064, 2080, 2144, 6136, 6152, 6208, 8191};
  for (unsigned k : legal_k) {
    unsigned f1, f2;
    legal_params(k, f1, f2);
    cases.push_back({k, f1, f2, true});
    cases.push_back({k, k - 1, k - 2, true});
    cases.push_back({k, 1, 0, true});
  }
  for (unsigned k : illegal_k) cases.push_back({k, 1, 0, false});
  cases.push_back({40, 2, 0, false});       // f1 even
  cases.push_back({40, 3, 1, false});       // f2 odd
  cases.push_back({40, 41, 2, false});      // f1 above K
  cases.push_back({40, 39, 40, false});     // f2 equal to K
  cases.push_back({6144, 6145, 0, false});  // f1 above K
  cases.push_back({6144, 1, 6144, false});  // f2 equal to K
  cases.push_back({512, 512 | 1, 2, false});
  cases.push_back({512, 0x1FFF, 2, false});

  unsigned tag = 0;
  unsigned rejected_count = 0;
  for (const Case &c : cases) {
    b.push(c.k, c.f1, c.f2, tag++ & 0xFF);
    if (!c.legal) ++rejected_count;
    b.idle(b.random(3));
    bool error = false;
    if (c.legal) {
      b.finish_next(SRC_OUTPUT, b.slot_at(0), ST_OK, 4, true, 2);
      b.idle(3);
    }
    uint32_t word = b.read(OFF_COMPLETION, &error);
    Completion got = unpack_completion(word);
    if (error || (got.status == ST_REJECTED) == c.legal)
      b.fail("K=%u f1=%u f2=%u validated as %s", c.k, c.f1, c.f2, c.legal ? "illegal" : "legal");
    if (!c.legal && (got.halves != 0 || got.crc_pass || got.stop != 0))
      b.fail("rejected completion carries decoding results");
  }
  b.expect_eq(b.read(OFF_STAT_JOBS_REJECTED), rejected_count, "rejections counted");
}

void test_out_of_order(Bench &b) {
  for (unsigned round = 0; round < 6; ++round) {
    std::vector<unsigned> tags;
    unsigned count = 1 + b.random(16);
    for (unsigned i = 0; i < count; ++i) {
      unsigned k = 40 + 8 * b.random(60);
      unsigned f1, f2;
      legal_params(k, f1, f2);
      unsigned tag = b.random(256);
      tags.push_back(tag);
      b.push(k, f1, f2, tag, b.rng()() & 0xFFFFFF, b.random(8), b.random(8));
    }
    // Finish in a random order, up to three per cycle
    std::vector<unsigned> order;
    for (unsigned i = 0; i < count; ++i) order.push_back(b.slot_at(i));
    std::shuffle(order.begin(), order.end(), b.rng());
    size_t next = 0;
    while (next < order.size()) {
      unsigned burst = 1 + b.random(3);
      for (unsigned s = 0; s < burst && next < order.size(); ++s)
        b.finish_next(s, order[next++], b.random(4), b.random(17), b.chance(0.5), b.random(4));
      b.idle(1 + b.random(2));
    }
    b.idle(2);
    std::vector<Completion> got = b.drain();
    b.expect_eq(got.size(), count, "completion count");
    for (size_t i = 0; i < got.size() && i < tags.size(); ++i)
      b.expect_eq(got[i].tag, tags[i], "completion order by tag");
  }
}

void test_full_ring(Bench &b) {
  unsigned f1, f2;
  legal_params(2048, f1, f2);
  b.write(OFF_DESC_K, 2048);
  b.write(OFF_DESC_F, (f2 << 16) | f1);
  for (unsigned i = 0; i < 16; ++i) b.expect(!b.push_tag(i), "push into a free slot");
  b.expect_eq(b.read(OFF_LEVEL), 16, "sixteen slots in use");
  b.expect(b.push_tag(0x40), "push into a full ring errors");
  b.expect_eq(b.read(OFF_STATUS), 0x1, "SLOT_FULL");
  b.expect_eq(b.read(OFF_LEVEL), 16, "nothing pushed");

  // Push in the cycle in which the head retires sees the full ring
  b.finish_next(SRC_OUTPUT, b.slot_at(0), ST_OK, 6, true, 2);
  ApbIn apb;
  apb.psel = true;
  apb.pwrite = true;
  apb.paddr = OFF_DESC_PUSH;
  apb.pwdata = 0x41;
  apb.pstrb = 0xF;
  b.cycle(apb);
  apb.penable = true;
  CycleOut out = b.cycle(apb);  // the head retires at this edge
  b.expect(out.pslverr, "push in the retire cycle sees the full ring");
  b.expect(!b.push_tag(0x42), "push after the retire");
  b.expect_eq(b.read(OFF_LEVEL), 16 | (1 << 8), "ring and FIFO levels");

  // Wrap the pointers several times
  for (unsigned i = 0; i < 60; ++i) {
    b.finish_next(SRC_LOADER, b.slot_at(0), ST_INPUT_ERROR);
    b.idle(2);
    b.read(OFF_COMPLETION);
    b.push_tag(0x50 + i);
  }
  b.expect(b.model().head() != 0, "head moved");
}

void test_full_fifo(Bench &b) {
  unsigned f1, f2;
  legal_params(6144, f1, f2);
  b.write(OFF_DESC_K, 6144);
  b.write(OFF_DESC_F, (f2 << 16) | f1);
  for (unsigned i = 0; i < 16; ++i) b.push_tag(i);
  std::vector<unsigned> slots = open_slots(b);
  for (unsigned i = 0; i < 16; ++i) {
    b.finish_next(i % 3, slots[i], ST_OK, 1 + i, i & 1, 1);
    b.idle(1);
  }
  b.idle(3);
  b.expect_eq(b.read(OFF_LEVEL), 16 << 8, "FIFO full, ring empty");

  // Further jobs finish and wait in their slots
  for (unsigned i = 16; i < 32; ++i) b.push_tag(i);
  finish_all(b, SRC_CTRL, ST_ABORTED, 7);
  b.idle(3);
  b.expect_eq(b.read(OFF_LEVEL), 16 | (16 << 8), "FIFO and ring full");
  b.expect(b.push_tag(0x99), "push with the ring full of finished jobs");

  // Each pop lets one completion in, in the same cycle as the pop at the earliest
  std::vector<Completion> got;
  for (unsigned i = 0; i < 32; ++i) {
    bool error = false;
    uint32_t word = b.read(OFF_COMPLETION, &error);
    b.expect(!error, "completion available");
    got.push_back(unpack_completion(word));
  }
  for (unsigned i = 0; i < got.size(); ++i) b.expect_eq(got[i].tag, i, "completion order");
  b.expect_eq(b.read(OFF_LEVEL), 0, "everything drained");
  b.expect_eq(b.read(OFF_STAT_JOBS_OK), 16, "OK jobs");
  b.expect_eq(b.read(OFF_STAT_JOBS_ABORTED), 16, "aborted jobs");
  b.expect_eq(b.read(OFF_STAT_CRC_PASS), 8, "CRC passes");

  // Back-to-back pops while completions stream in
  for (unsigned i = 0; i < 16; ++i) b.push_tag(0x30 + i);
  slots = open_slots(b);
  ApbIn apb;
  apb.psel = true;
  apb.paddr = OFF_COMPLETION;
  for (unsigned i = 0; i < 40; ++i) {
    if (i < slots.size()) b.finish_next(SRC_OUTPUT, slots[i], ST_OK, 2, true, 3);
    apb.penable = (i & 1) != 0;
    b.cycle(apb);
  }
  b.expect_eq(b.read(OFF_LEVEL), 0, "streamed completions drained");
}

void test_abort(Bench &b) {
  unsigned f1, f2;
  legal_params(256, f1, f2);
  b.write(OFF_DESC_K, 256);
  b.write(OFF_DESC_F, (f2 << 16) | f1);

  // Move the head to the middle of the ring so that the oldest match wraps
  for (unsigned i = 0; i < 10; ++i) b.push_tag(0xF0);
  finish_all(b, SRC_LOADER, ST_INPUT_ERROR);
  b.drain();
  b.write(OFF_STATUS, 0xF);

  const unsigned tags[] = {0x10, 0x20, 0x10, 0x30, 0x10, 0x20, 0x10, 0x40, 0x10, 0x10};
  for (unsigned tag : tags) b.push_tag(tag);

  // Oldest match first
  b.write(OFF_ABORT, 0x10);
  b.expect_eq(b.model().abort_mask(), 1u << b.slot_at(0), "oldest 0x10 aborted");
  b.write(OFF_ABORT, 0x10);
  b.expect(b.model().ring()[2].abort, "next 0x10 aborted");

  // Decided slots are skipped
  b.next().decide_valid = true;
  b.next().decide_slot = b.slot_at(4);
  b.idle(1);
  b.write(OFF_ABORT, 0x10);
  b.expect(b.model().ring()[6].abort && !b.model().ring()[4].abort, "decided job skipped");

  // A decision in the abort cycle wins
  ApbIn apb;
  apb.psel = true;
  apb.pwrite = true;
  apb.paddr = OFF_ABORT;
  apb.pwdata = 0x10;
  apb.pstrb = 0xF;
  b.cycle(apb);
  apb.penable = true;
  b.next().decide_valid = true;
  b.next().decide_slot = b.slot_at(8);
  b.cycle(apb);
  b.expect(b.model().ring()[9].abort && !b.model().ring()[8].abort, "same-cycle decision wins");

  // Every 0x10 job taken, then no match
  b.write(OFF_ABORT, 0x10);
  b.expect_eq(b.read(OFF_STATUS) & 0x8, 0x8, "ABORT_NO_MATCH");
  b.write(OFF_STATUS, 0x8);

  // The only candidate decided in the abort cycle gives no match
  b.cycle(ApbIn());
  apb.penable = false;
  apb.pwdata = 0x30;
  b.cycle(apb);
  apb.penable = true;
  b.next().decide_valid = true;
  b.next().decide_slot = b.slot_at(3);
  b.cycle(apb);
  b.expect_eq(b.read(OFF_STATUS) & 0x8, 0x8, "decided-only candidate gives no match");
  b.write(OFF_STATUS, 0x8);

  // Done jobs never match, rejected ones included
  b.finish_next(SRC_LOADER, b.slot_at(7), ST_INPUT_ERROR);
  b.idle(1);
  b.write(OFF_ABORT, 0x40);
  b.expect_eq(b.read(OFF_STATUS) & 0x8, 0x8, "finished job does not match");
  b.write(OFF_STATUS, 0x8);
  b.write(OFF_DESC_K, 41);
  b.push_tag(0x55);
  b.write(OFF_ABORT, 0x55);
  b.expect_eq(b.read(OFF_STATUS) & 0x8, 0x8, "rejected job does not match");
  b.write(OFF_STATUS, 0x8);

  // A finish in the abort cycle wins, and the abort takes the next job with the tag
  apb.penable = false;
  apb.pwdata = 0x20;
  b.cycle(apb);
  apb.penable = true;
  b.finish_next(SRC_LOADER, b.slot_at(1), ST_INPUT_ERROR);
  b.cycle(apb);
  b.expect(!b.model().ring()[1].abort && b.model().ring()[5].abort,
           "finish in the abort cycle wins");
  b.idle(1);
  b.expect_eq(b.read(OFF_STATUS) & 0x8, 0, "abort matched the later job");

  // The only candidate finished in the abort cycle gives no match
  b.write(OFF_DESC_K, 256);
  b.push_tag(0x66);
  b.cycle(ApbIn());
  apb.penable = false;
  apb.pwdata = 0x66;
  b.cycle(apb);
  apb.penable = true;
  b.finish_next(SRC_OUTPUT, b.slot_at(11), ST_OK, 3, true, 2);
  b.cycle(apb);
  b.expect(!b.model().ring()[11].abort, "finished job not marked");
  b.expect_eq(b.read(OFF_STATUS) & 0x8, 0x8, "finished-only candidate gives no match");
  b.write(OFF_STATUS, 0x8);

  // Finish everything, abort flags leave with the jobs
  finish_all(b, SRC_CTRL, ST_ABORTED, 5);
  b.drain();
  b.expect_eq(b.model().abort_mask(), 0, "abort flags cleared");
  b.write(OFF_DESC_K, 256);
  b.push_tag(0x10);
  b.write(OFF_ABORT, 0x10);
  b.expect_eq(b.model().abort_mask(), 1u << b.slot_at(0), "reused slot can be aborted");
}

// Pushes a job with the tag and aborts it while it is queued. Returns its slot, or -1 when the
// push is rejected because the tag is reserved already.
int push_aborted(Bench &b, unsigned tag) {
  b.push_tag(tag);
  const unsigned index = unsigned(b.model().ring().size() - 1);
  if (b.model().ring()[index].done) return -1;
  const unsigned slot = b.slot_at(index);
  b.write(OFF_ABORT, tag);
  return int(slot);
}

// Reserves a tag as the loader does: a queued job with the tag is aborted, and the loader
// finishes it ABORTED before it placed a beat. The completions are read at once.
void reserve(Bench &b, unsigned tag) {
  int slot = push_aborted(b, tag);
  if (slot >= 0) b.loader_finish_next(unsigned(slot), ST_ABORTED, true);
  b.idle(3);
  b.drain();
}

// The loader drops the stale packet of a reserved tag, which ends that tag's reservation.
void drop_unknown_next(Bench &b, unsigned tag) {
  b.next().free_valid = true;
  b.next().free_tag = tag;
  b.next().unknown_packet = true;
}

// Writes DESC_PUSH and sets the side inputs of its access cycle.
void push_in_access(Bench &b, unsigned tag, const std::function<void()> &in_access) {
  ApbIn apb;
  apb.psel = true;
  apb.pwrite = true;
  apb.paddr = OFF_DESC_PUSH;
  apb.pwdata = tag;
  apb.pstrb = 0xF;
  b.cycle(apb);
  apb.penable = true;
  in_access();
  b.cycle(apb);
}

void test_reserved_tags(Bench &b) {
  unsigned f1, f2;
  legal_params(1024, f1, f2);
  b.write(OFF_DESC_K, 1024);
  b.write(OFF_DESC_F, (f2 << 16) | f1);
  reserve(b, 0x5A);
  reserve(b, 0xFF);
  b.push_tag(0x5A);
  b.push_tag(0x5B);
  b.push_tag(0xFF);
  expect_rejections(b, {true, false, true});

  // The first beat placed into a later job ends every reservation
  b.next().free_all = true;
  b.idle(1);
  reserve(b, 0x01);
  b.push_tag(0x5A);
  b.push_tag(0x01);
  b.push_tag(0xFF);
  expect_rejections(b, {false, true, false});

  // A reservation in the push cycle is seen by that push
  b.next().free_all = true;
  b.idle(1);
  const int slot = push_aborted(b, 0x77);
  b.expect(slot >= 0, "job with a free tag accepted");
  push_in_access(b, 0x77, [&] { b.loader_finish_next(unsigned(slot), ST_ABORTED, true); });
  b.push_tag(0x77);
  expect_rejections(b, {false, true, true});

  // Reserved tags survive until they are freed
  for (unsigned tag = 0; tag < 256; tag += 17) reserve(b, tag);
  std::vector<bool> rejected;
  for (unsigned i = 0; i < 16; ++i) {
    unsigned tag = b.random(256);
    b.push_tag(tag);
    rejected.push_back(tag % 17 == 0 || tag == 0x77);
  }
  expect_rejections(b, rejected);
}

// Reservations of two aborted jobs end one by one, and a free meets a
// reservation of another tag or of the same tag in one cycle.
void test_reserved_tags_apart(Bench &b) {
  unsigned f1, f2;
  legal_params(512, f1, f2);
  b.write(OFF_DESC_K, 512);
  b.write(OFF_DESC_F, (f2 << 16) | f1);
  const unsigned first = 0xE1;
  const unsigned second = 0xE2;
  reserve(b, first);
  reserve(b, second);
  b.push_tag(first);
  b.push_tag(second);
  expect_rejections(b, {true, true});

  // The stale packet of the first job is dropped, the second tag stays reserved
  drop_unknown_next(b, first);
  b.idle(1);
  b.push_tag(second);
  b.push_tag(first);
  b.push_tag(second);
  expect_rejections(b, {true, false, true});

  // A free of a tag that is not reserved changes nothing
  drop_unknown_next(b, 0x33);
  b.idle(1);
  b.push_tag(second);
  expect_rejections(b, {true});

  // The second stale packet is dropped
  drop_unknown_next(b, second);
  b.idle(1);
  b.push_tag(second);
  b.push_tag(first);
  expect_rejections(b, {false, false});

  // A free and a reservation of different tags in one cycle both take effect
  reserve(b, first);
  int slot = push_aborted(b, second);
  b.loader_finish_next(unsigned(slot), ST_ABORTED, true);
  drop_unknown_next(b, first);
  b.idle(3);
  b.drain();
  b.push_tag(first);
  b.push_tag(second);
  expect_rejections(b, {false, true});

  // A free and a reservation of the same tag in one cycle leave it reserved
  drop_unknown_next(b, second);
  b.idle(1);
  slot = push_aborted(b, second);
  b.loader_finish_next(unsigned(slot), ST_ABORTED, true);
  drop_unknown_next(b, second);
  b.idle(3);
  b.drain();
  b.push_tag(second);
  expect_rejections(b, {true});

  // A push in the cycle of the free still sees the tag reserved
  push_in_access(b, second, [&] { drop_unknown_next(b, second); });
  b.push_tag(second);
  expect_rejections(b, {true, false});

  // A later job's packet frees every tag
  for (unsigned tag : {first, second, 0x00u, 0xFFu}) reserve(b, tag);
  drop_unknown_next(b, 0x00);
  b.idle(1);
  b.push_tag(0x00);
  b.push_tag(first);
  expect_rejections(b, {false, true});
  b.next().free_all = true;
  b.idle(1);
  for (unsigned tag : {first, second, 0x00u, 0xFFu}) b.push_tag(tag);
  expect_rejections(b, {false, false, false, false});
}

// An input error that the loader decided in the access cycle of an abort of the same job
// arrives in the cycle after it, and the job completes ABORTED. A job that had placed no beat
// also reserves its tag. An abort in the cycle in which the input error arrives finds the job
// finished and looks for another one.
void test_abort_meets_input_error(Bench &b) {
  unsigned f1, f2;
  legal_params(2048, f1, f2);
  b.write(OFF_DESC_K, 2048);
  b.write(OFF_DESC_F, (f2 << 16) | f1);
  b.write(OFF_IRQ_ENABLE, 0x100);
  for (bool queued : {true, false}) {
    b.push_tag(0x21);
    b.push_tag(0x22);
    const unsigned slot = b.slot_at(0);
    b.write(OFF_ABORT, 0x21);
    b.loader_finish_next(slot, ST_INPUT_ERROR, queued);
    b.idle(1);
    b.expect(!b.irq(), "completion not seen in the cycle after the abort");
    b.idle(1);
    b.expect(b.irq(), "completion seen two cycles after the input error");
    b.expect_eq(b.read(OFF_STATUS) & 0x8, 0, "abort matched the failed job");
    b.push_tag(0x21);
    finish_all(b, SRC_OUTPUT, ST_OK, 2);
    std::vector<Completion> got = b.drain();
    b.expect_eq(got.size(), 3, "completion count");
    if (got.size() == 3) {
      b.expect_eq(got[0].status, ST_ABORTED, "input error met by the abort completes ABORTED");
      b.expect_eq(got[0].halves, 0, "aborted job reports no halves");
      b.expect_eq(got[1].status, ST_OK, "next job unaffected");
      b.expect_eq(got[2].status, queued ? ST_REJECTED : ST_OK,
                  "tag reserved only when the job had placed no beat");
    }
    b.next().free_all = true;
    b.idle(1);
  }
  b.expect_eq(b.read(OFF_STAT_JOBS_ABORTED), 2, "aborted jobs counted");
  b.expect_eq(b.read(OFF_STAT_JOBS_INPUT_ERROR), 0, "no input error counted");

  // The abort in the cycle in which the input error arrives takes the next job with the tag
  b.push_tag(0x31);
  b.push_tag(0x31);
  ApbIn apb;
  apb.psel = true;
  apb.pwrite = true;
  apb.paddr = OFF_ABORT;
  apb.pwdata = 0x31;
  apb.pstrb = 0xF;
  b.cycle(apb);
  apb.penable = true;
  b.loader_finish_next(b.slot_at(0), ST_INPUT_ERROR, true);
  b.cycle(apb);
  b.expect(!b.model().ring()[0].abort && b.model().ring()[1].abort,
           "input error in the abort cycle wins");
  b.push_tag(0x31);
  finish_all(b, SRC_CTRL, ST_ABORTED, 3);
  std::vector<Completion> got = b.drain();
  b.expect_eq(got.size(), 3, "completion count");
  if (got.size() == 3) {
    b.expect_eq(got[0].status, ST_INPUT_ERROR, "input error wins");
    b.expect_eq(got[2].status, ST_ABORTED, "tag not reserved by an input error");
  }
}

// A loader event that reserves a tag and a push of that tag in one cycle. The
// push is rejected, although the loader port shows the reservation only from
// the next cycle.
void test_reserve_in_push_cycle(Bench &b) {
  unsigned f1, f2;
  legal_params(1024, f1, f2);
  b.write(OFF_DESC_K, 1024);
  b.write(OFF_DESC_F, (f2 << 16) | f1);

  int slot = push_aborted(b, 0x44);
  b.expect(slot >= 0, "job with a free tag accepted");
  push_in_access(b, 0x44, [&] {
    b.expect(!b.port_reserved(0x44), "tag reserved before the event");
    b.loader_finish_next(unsigned(slot), ST_ABORTED, true);
  });
  b.expect(b.port_reserved(0x44), "reservation not on the loader port after the event");

  // A reservation of another tag in the push cycle
  slot = push_aborted(b, 0x45);
  push_in_access(b, 0x46, [&] { b.loader_finish_next(unsigned(slot), ST_ABORTED, true); });

  // A step that reserves nothing, as for a job whose stale packet went first
  slot = push_aborted(b, 0x47);
  push_in_access(b, 0x47, [&] {
    b.loader_finish_next(unsigned(slot), ST_ABORTED, true);
    b.next().reserve_valid = false;
  });
  b.expect(!b.port_reserved(0x47), "tag reserved by a step without a reservation");

  // A reservation and a free of the same tag in the push cycle
  slot = push_aborted(b, 0x48);
  push_in_access(b, 0x48, [&] {
    b.loader_finish_next(unsigned(slot), ST_ABORTED, true);
    b.next().free_valid = true;
    b.next().free_tag = 0x48;
    b.next().unknown_packet = true;
  });
  expect_rejections(b, {false, true, false, false, false, false, false, true});
}

// An input error of a queued job that meets the job's abort reserves the tag in
// the cycle in which it arrives, and a push of the tag in that cycle is
// rejected. Neither an input error of a job that placed a beat nor one of a job
// that no abort marked reserves anything.
void test_meets_error_in_push_cycle(Bench &b) {
  unsigned f1, f2;
  legal_params(2048, f1, f2);
  b.write(OFF_DESC_K, 2048);
  b.write(OFF_DESC_F, (f2 << 16) | f1);

  int slot = push_aborted(b, 0x51);
  b.expect(slot >= 0, "job with a free tag accepted");
  push_in_access(b, 0x51, [&] { b.loader_finish_next(unsigned(slot), ST_INPUT_ERROR, true); });
  b.expect(b.port_reserved(0x51), "meets-error reservation not on the loader port");
  b.push_tag(0x51);

  // The job had placed a beat
  slot = push_aborted(b, 0x52);
  push_in_access(b, 0x52, [&] { b.loader_finish_next(unsigned(slot), ST_INPUT_ERROR, false); });

  // No abort
  b.push_tag(0x53);
  slot = int(b.slot_at(unsigned(b.model().ring().size() - 1)));
  push_in_access(b, 0x53, [&] { b.loader_finish_next(unsigned(slot), ST_INPUT_ERROR, true); });

  // A meets-error reservation of one tag and a push of another
  slot = push_aborted(b, 0x54);
  push_in_access(b, 0x55, [&] { b.loader_finish_next(unsigned(slot), ST_INPUT_ERROR, true); });
  b.push_tag(0x54);
  expect_rejections(b, {false, true, true, false, false, false, false, false, false, true});
}

void test_statistics(Bench &b) {
  b.env().busy = 0.4;
  b.env().half = 0.2;
  b.env().finish = 0.3;
  b.env().decide = 0.1;
  for (unsigned i = 0; i < 200; ++i) {
    unsigned k = b.chance(0.2) ? 44 : 64;
    unsigned f1, f2;
    legal_params(k, f1, f2);
    if (b.model().ring().size() < 16) b.push(k, f1, f2, b.random(256));
    if (b.chance(0.6)) b.read(OFF_COMPLETION);
    if (b.chance(0.1)) b.read(OFF_STAT_JOBS_OK + 4 * b.random(8));
    if (b.chance(0.02)) b.write(OFF_STAT_CLEAR, b.random(2));
  }
  b.env() = EnvRates();
  b.idle(4);
  for (unsigned s = 0; s < 8; ++s) b.read(OFF_STAT_JOBS_OK + 4 * s);
  b.write(OFF_STAT_CLEAR, 1);
  b.expect_eq(b.read(OFF_STAT_CYCLES), 1, "STAT_CYCLES restarts at the clear");
  b.expect_eq(b.read(OFF_STAT_CYCLES), 3, "STAT_CYCLES counts every cycle");
  for (unsigned s = 0; s < 5; ++s) b.expect_eq(b.read(OFF_STAT_JOBS_OK + 4 * s), 0, "job counters cleared");
  b.write(OFF_STAT_CLEAR, 0xFFFFFFFE);
  b.expect(b.read(OFF_STAT_CYCLES) > 3, "clear needs bit 0");

  // Event counters count pulses, not the APB cycles around them
  b.write(OFF_STAT_CLEAR, 1);
  for (unsigned i = 0; i < 12; ++i) {
    b.next().half_done = i < 5;
    b.next().siso_busy = i >= 5;
    b.idle(1);
  }
  b.expect_eq(b.read(OFF_STAT_HALVES), 5, "STAT_HALVES");
  b.expect_eq(b.read(OFF_STAT_SISO_BUSY), 7, "STAT_SISO_BUSY");
}

void test_reset_mid_traffic(Bench &b) {
  for (unsigned round = 0; round < 4; ++round) {
    b.env().finish = 0.2;
    b.env().decide = 0.05;
    b.env().free = 0.02;
    b.env().clear = 0.01;
    b.env().busy = 0.5;
    for (unsigned i = 0; i < 40 + b.random(40); ++i) {
      unsigned f1, f2;
      legal_params(512, f1, f2);
      b.push(512, f1, f2, b.random(8));
      if (b.chance(0.3)) b.read(OFF_COMPLETION);
      if (b.chance(0.1)) b.write(OFF_ABORT, b.random(8));
    }
    b.env() = EnvRates();
    ApbIn setup;
    setup.psel = true;
    setup.paddr = OFF_LEVEL;
    b.hold_reset(1 + b.random(3), setup);
    ApbIn access = setup;
    access.penable = true;
    CycleOut out = b.cycle(access);
    b.expect(out.pready && !out.pslverr && out.prdata == 0, "LEVEL zero in the first cycle");
    b.expect_eq(b.read(OFF_STATUS), 0, "STATUS after reset");
    b.expect_eq(b.read(OFF_DESC_K), 0, "DESC_K after reset");
    b.expect_eq(b.read(OFF_STAT_JOBS_OK), 0, "statistics after reset");
  }
}

// Geometry stored at push, seen through the three read ports. The loader names the pushed
// slot in the push cycle, directly or as the slot below it, so the push reaches its ports
// through the bypass.
void test_geometry(Bench &b) {
  std::vector<unsigned> sizes = {0, 8, 32, 44, 520, 6152, 8191};
  for (unsigned k = 40; k <= 6144; ++k)
    if (RegsModel::k_in_lte_set(k)) sizes.push_back(k);
  unsigned round = 0;
  for (unsigned k : sizes) {
    unsigned f1, f2;
    legal_params(k, f1, f2);
    b.write(OFF_DESC_K, k);
    b.write(OFF_DESC_F, (f2 << 16) | f1);
    const unsigned slot = b.model().tail() & 15u;
    b.name_slots(int(round & 1 ? (slot + 15) & 15u : slot), int(slot));
    b.push_tag(round++ & 0xFF);
    const Geometry want = b.model().geometry(k);
    const LoadEntry cur = b.loader_cur();
    const LoadEntry next = b.loader_next();
    const LoadEntry &read = (round & 1) ? cur : next;
    if (read.log2p != want.log2p || read.seg_len != want.seg_len)
      b.fail("K=%u: loader port log2p %u seg_len %u, model %u %u", k, read.log2p, read.seg_len,
             want.log2p, want.seg_len);
    b.idle(1);
    const SlotEntry ctrl = b.ctrl_next();
    if (!(ctrl.geom == want) || ctrl.desc.k != k)
      b.fail("K=%u: controller port K %u log2p %u seg_len %u last_step %u", k, ctrl.desc.k,
             ctrl.geom.log2p, ctrl.geom.seg_len, ctrl.geom.last_step);
    if (RegsModel::k_in_lte_set(k)) b.finish_next(SRC_OUTPUT, slot, ST_OK, 2, true, 2);
    b.idle(2);
    b.read(OFF_COMPLETION);
  }

  // The corners of the specification, worked by hand
  struct Corner {
    unsigned k, num_siso, log2p, seg_len, last_step;
  };
  const Corner corners[] = {
      {40, 16, 0, 40, 19},     {40, 8, 0, 40, 19},     {40, 4, 0, 40, 19},
      {48, 16, 0, 48, 23},     {64, 16, 1, 32, 15},    {1056, 16, 4, 66, 32},
      {528, 16, 3, 66, 32},    {528, 4, 2, 132, 65},   {4160, 16, 4, 260, 129},
      {4160, 8, 3, 520, 259},  {4160, 4, 2, 1040, 519}, {6144, 16, 4, 384, 191},
      {6144, 8, 3, 768, 383},  {6144, 4, 2, 1536, 767}};
  unsigned checked = 0;
  for (const Corner &c : corners) {
    if (c.num_siso != HTD_NUM_SISO) continue;
    ++checked;
    unsigned f1, f2;
    legal_params(c.k, f1, f2);
    b.write(OFF_DESC_K, c.k);
    b.write(OFF_DESC_F, (f2 << 16) | f1);
    const unsigned slot = b.model().tail() & 15u;
    b.name_slots(int(slot), int(slot));
    b.push_tag(0xC0);
    b.idle(2);
    const SlotEntry got = b.ctrl_next();
    if (got.geom.log2p != c.log2p || got.geom.seg_len != c.seg_len ||
        got.geom.last_step != c.last_step)
      b.fail("K=%u at S=%u: log2p %u seg_len %u last_step %u, by hand %u %u %u", c.k, c.num_siso,
             got.geom.log2p, got.geom.seg_len, got.geom.last_step, c.log2p, c.seg_len,
             c.last_step);
    const LoadEntry cur = b.loader_cur();
    if (cur.log2p != c.log2p || cur.seg_len != c.seg_len || cur.tag != 0xC0)
      b.fail("K=%u at S=%u: loader port log2p %u seg_len %u", c.k, c.num_siso, cur.log2p,
             cur.seg_len);
    b.finish_next(SRC_OUTPUT, slot, ST_OK, 2, true, 2);
    b.idle(2);
    b.read(OFF_COMPLETION);
  }
  b.expect(checked >= 2, "hand-worked corners of this build");
  b.name_slots(-1, -1);
}

void test_random(Bench &b) {
  b.env().finish = 0.15;
  b.env().decide = 0.05;
  b.env().free = 0.01;
  b.env().clear = 0.005;
  b.env().unknown = 0.005;
  b.env().busy = 0.5;
  b.env().half = 0.1;
  for (unsigned i = 0; i < 3000; ++i) {
    unsigned choice = b.random(100);
    if (choice < 30) {
      unsigned k = b.chance(0.9) ? 40 + 8 * b.random(60) : b.random(8192);
      unsigned f1, f2;
      legal_params(k, f1, f2);
      if (b.chance(0.1)) f1 ^= 1;
      b.push(k, f1, f2, b.random(16), b.rng()() & 0xFFFFFF, b.random(8), b.random(8));
    } else if (choice < 35) {
      b.push_tag(b.random(16));
    } else if (choice < 60) {
      b.read(OFF_COMPLETION);
    } else if (choice < 68) {
      b.write(OFF_ABORT, b.random(16), b.chance(0.9) ? 0xF : b.random(16));
    } else if (choice < 75) {
      b.write(OFF_STATUS, b.rng()(), b.random(16));
    } else if (choice < 80) {
      b.write(OFF_IRQ_ENABLE, b.rng()(), b.random(16));
    } else if (choice < 92) {
      b.read(b.random(0x70) & ~3u);
    } else if (choice < 94) {
      b.write(b.random(0x1000), b.rng()(), b.random(16));
    } else if (choice < 95) {
      b.write(OFF_STAT_CLEAR, 1);
    } else {
      b.idle(1 + b.random(3));
    }
  }
}

}  // namespace

int main(int argc, char **argv) {
  struct Test {
    const char *name;
    void (*run)(Bench &);
  };
  const Test tests[] = {
      {"reset_values", test_reset_values},
      {"staging_strobes", test_staging_strobes},
      {"pslverr", test_pslverr},
      {"status_irq", test_status_irq},
      {"validation", test_validation},
      {"out_of_order_finish", test_out_of_order},
      {"full_ring", test_full_ring},
      {"full_fifo", test_full_fifo},
      {"abort", test_abort},
      {"reserved_tags", test_reserved_tags},
      {"reserved_tags_apart", test_reserved_tags_apart},
      {"abort_meets_input_error", test_abort_meets_input_error},
      {"reserve_in_push_cycle", test_reserve_in_push_cycle},
      {"meets_error_in_push_cycle", test_meets_error_in_push_cycle},
      {"statistics", test_statistics},
      {"reset_mid_traffic", test_reset_mid_traffic},
      {"geometry", test_geometry},
      {"random_1", test_random},
      {"random_2", test_random},
      {"random_3", test_random},
  };
  unsigned passed = 0;
  unsigned failed = 0;
  unsigned seed = 1;
  for (const Test &t : tests) {
    Bench bench(argc, argv);
    bench.begin(t.name, seed++);
    t.run(bench);
    if (bench.errors() == 0) {
      ++passed;
      std::printf("PASS %s\n", t.name);
    } else {
      ++failed;
      std::printf("FAIL %s (%u errors)\n", t.name, bench.errors());
    }
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
