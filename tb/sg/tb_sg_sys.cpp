// System test of zdma_sg: the fetcher and its channel beside two plain channels on one arbiter
// and one master port served by the AHB slave model. Every cycle the models of sys_model.h check
// the walk, the copies, the grant order and the latency bounds; each walk's ending, completed
// count, irq pulses and STATUS words are also checked against the chain the test wrote.
#include <verilated.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vzdma_sg_sys.h"
#include "sys_model.h"

#ifndef TB_HDATA_W
#define TB_HDATA_W 32
#endif
#ifndef TB_GATE_DIV
#define TB_GATE_DIV 2
#endif
#ifndef TB_COMPLETED_W
#define TB_COMPLETED_W 16
#endif

namespace zdma_sg_sys {
namespace {

constexpr unsigned kHdataW = TB_HDATA_W;
constexpr unsigned kGateDiv = TB_GATE_DIV;
constexpr unsigned kCompletedW = TB_COMPLETED_W;
constexpr unsigned kWb = kHdataW / 8;
constexpr unsigned kBurstMax = 16;
// Disjoint address windows: descriptors, the walk's copies, each plain channel's copies.
constexpr uint32_t kDescBase = 0x00400000;
constexpr uint32_t kSgSrcBase = 0x10000000;
constexpr uint32_t kSgDstBase = 0x20000000;
constexpr uint32_t kPlainSrcBase[2] = {0x30000000, 0x40000000};
constexpr uint32_t kPlainDstBase[2] = {0x38000000, 0x48000000};
constexpr uint32_t kPlainSlots = 64;
constexpr uint32_t kPlainSlotBytes = 0x4000;

struct Failed {
  std::string what;
};

SysParams sys_params() {
  SysParams params;
  params.hdata_w = kHdataW;
  params.gate_div = kGateDiv;
  params.burst_max = kBurstMax;
  params.completed_w = kCompletedW;
  return params;
}

template <typename T>
uint64_t pin(const T& sig, unsigned lsb, unsigned width) {
  const uint64_t mask = width >= 64 ? ~0ULL : (1ULL << width) - 1;
  return (static_cast<uint64_t>(sig) >> lsb) & mask;
}
template <typename T>
void put(T& sig, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ULL : (1ULL << width) - 1) << lsb;
  sig = static_cast<T>((static_cast<uint64_t>(sig) & ~mask) | ((value << lsb) & mask));
}

enum CgMode : unsigned { kCgHigh, kCgLow, kCgRandom, kCgRuns, kCgModes };

// Error kinds of a walk; the ending each gives is written next to it in expect_outcome().
enum WalkError : unsigned {
  kErrNone,
  kErrHeadMisaligned,
  kErrNextMisaligned,
  kErrFetch,
  kErrWriteBack,
  kErrChanMisaligned,
  kErrChanRange,
  kErrChanBusRead,
  kErrChanBusWrite,
  kErrKinds
};
const char* const kErrNames[] = {"none",           "head_misaligned", "next_misaligned",
                                 "fetch_error",    "wb_error",        "chan_misaligned",
                                 "chan_range",     "chan_bus_read",   "chan_bus_write"};

struct Chain {
  std::vector<Desc> descs;
  uint32_t head = 0;
  unsigned error = kErrNone;
  unsigned error_at = 0;
  std::vector<uint32_t> error_addrs;
  uint32_t status_marker[64] = {};
};

class SysEnv {
 public:
  SysEnv(VerilatedContext* context, uint64_t seed)
      : context_(context),
        rng_(seed),
        slave_(kHdataW, rng_()),
        dut_(new Vzdma_sg_sys(context, "sys")),
        checker_(sys_params(), slave_.mem()) {
    slave_.set_cut_allowed([this](unsigned master) { return checker_.cut_allowed(master); });
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }
  ~SysEnv() {
    dut_->final();
    delete dut_;
  }

  SysChecker& checker() { return checker_; }
  AhbSlave& slave() { return slave_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t random(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }

  // Stimulus of the coming cycle.
  bool rst_n = true;
  unsigned cg_mode = kCgRandom;
  bool sg_start = false;
  bool sg_abort = false;
  uint32_t sg_head = 0;
  // The plain channels: start a copy whenever idle after a gap, abort with a probability.
  bool plain_on = true;
  double plain_abort_prob = 0.0;
  unsigned plain_max_count = 300;

  // The fetcher's registered outputs of the current cycle, for stimulus aimed at a state.
  unsigned sg_state_now() const { return dut_->sg_state; }
  bool sg_busy_now() const { return dut_->sg_busy; }
  bool fetcher_owns_now() const { return pin(dut_->hs_state, 0, 2) == kHsOwn; }
  bool plain_busy(unsigned idx) const { return pin(dut_->pc_busy, idx, 1) != 0; }
  bool plain_idle() const {
    return !plain_busy(0) && !plain_busy(1) && !checker_.chan(2).active() &&
           !checker_.chan(3).active();
  }

  void write32(uint32_t addr, uint32_t value) {
    mem_write32(slave_.mem(), addr, value);
    mem_write32(checker_.ref_mem(), addr, value);
  }

  [[noreturn]] void fail(const std::string& what) {
    checker_.failures().fail(cycle_, what);
    throw Failed{what};
  }

  void step() {
    SysRec rec;
    rec.cycle = cycle_;
    rec.rst_n = rst_n;
    rec.cg_en = next_cg();
    rec.sg_start = sg_start;
    rec.sg_abort = sg_abort;
    rec.head = sg_start ? sg_head : static_cast<uint32_t>(rng_());
    drive_plain(rec);
    dut_->rst_n = rst_n;
    dut_->cg_en = rec.cg_en;
    dut_->sg_start = rec.sg_start;
    dut_->sg_abort = rec.sg_abort;
    dut_->sg_head_addr = rec.head;
    for (unsigned idx = 0; idx < 2; idx++) {
      const ChanPins& pins = rec.ch[idx + 2];
      put(dut_->pc_start, idx, 1, pins.start);
      put(dut_->pc_abort, idx, 1, pins.abort);
      put(dut_->pc_src_addr, 32 * idx, 32, pins.src);
      put(dut_->pc_dst_addr, 32 * idx, 32, pins.dst);
      put(dut_->pc_word_count, 16 * idx, 16, pins.count);
    }
    rec.resp = slave_.drive(!rst_n);
    dut_->m_hready = rec.resp.hready;
    dut_->m_hresp = rec.resp.hresp;
    dut_->m_hrdata =
        static_cast<std::remove_reference_t<decltype(dut_->m_hrdata)>>(rec.resp.hrdata);
    dut_->clk = 0;
    dut_->eval();
    read_outputs(rec);
    trace(rec);
    checker_.process(rec);
    if (checker_.failures().any()) throw Failed{checker_.failures().list.front()};
    slave_.observe(cycle_, rec.bus, !rst_n);
    if (!slave_.violations().empty()) fail(slave_.violations().front());
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    if (context_->errorCount() > 0) fail("an assertion of a bound checker failed (message above)");
    sg_start = false;
    sg_abort = false;
    cycle_++;
    const bool anything_busy = rec.busy || checker_.walk().busy() || !plain_idle() ||
                               checker_.chan(1).active();
    if (anything_busy && cycle_ > checker_.progress_cycle() + 4000)
      fail("watchdog: no progress for 4000 cycles with a walk or a copy running");
    if (cycle_ > 6000000) fail("watchdog: cycle budget used up");
  }
  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles; count++) step();
  }
  void begin() {
    rst_n = false;
    run(3);
    rst_n = true;
  }
  // Waits for the walk to end (busy low with no ending due).
  void wait_walk(uint64_t limit) {
    for (uint64_t count = 0; count < 3 || sg_busy_now() || checker_.walk().busy(); count++) {
      if (count > limit) fail("watchdog: the walk did not end within " + std::to_string(limit));
      step();
    }
  }
  void drain() {
    plain_on = false;
    for (uint64_t count = 0; !plain_idle() || sg_busy_now(); count++) {
      if (count > 200000) fail("watchdog: the channels did not drain");
      step();
    }
    run(8);
    checker_.finish(cycle_);
    if (checker_.failures().any()) throw Failed{checker_.failures().list.front()};
  }

 private:
  bool next_cg() {
    switch (cg_mode) {
      case kCgHigh: cg_ = true; break;
      case kCgLow: cg_ = false; break;
      case kCgRandom: cg_ = chance(0.5); break;
      default:
        if (cg_run_ == 0) {
          cg_ = !cg_;
          cg_run_ = 1 + static_cast<unsigned>(random(cg_ ? 60 : 12));
        }
        cg_run_--;
        break;
    }
    return cg_;
  }

  void drive_plain(SysRec& rec) {
    for (unsigned idx = 0; idx < 2; idx++) {
      ChanPins& pins = rec.ch[idx + 2];
      pins.src = static_cast<uint32_t>(rng_());
      pins.dst = static_cast<uint32_t>(rng_());
      pins.count = static_cast<uint32_t>(rng_() & 0xffff);
      const bool busy = plain_busy(idx);
      if (busy && plain_abort_prob > 0 && chance(plain_abort_prob)) pins.abort = true;
      if (!busy && plain_on && rst_n) {
        if (gap_[idx] > 0) {
          gap_[idx]--;
        } else {
          const uint32_t slot = static_cast<uint32_t>(random(kPlainSlots)) * kPlainSlotBytes;
          uint32_t offset = static_cast<uint32_t>(random(0x1000 / kWb)) * kWb;
          if (chance(0.3)) offset = 0x400 - kWb * static_cast<uint32_t>(1 + random(20));
          pins.start = true;
          pins.src = kPlainSrcBase[idx] + slot + offset;
          pins.dst = kPlainDstBase[idx] + slot + static_cast<uint32_t>(random(0x1000 / kWb)) * kWb;
          const unsigned longest = chance(0.3) ? plain_max_count : std::min(plain_max_count, 40u);
          pins.count = 1 + static_cast<uint32_t>(random(longest));
          gap_[idx] = static_cast<unsigned>(random(chance(0.5) ? 4 : 40));
        }
      }
    }
  }

  // The last cycles, printed on a failure.
  void trace(const SysRec& rec) {
    char line[320];
    std::snprintf(line, sizeof line,
                  "%7llu rst %d cg %d | sg st %s busy %d d/e %d/%d code %u cmpl %u irq %d desc "
                  "%08x st/ab %d/%d | ch1 s %d b %d code %u | hs %u%u%u%u own %x gnt %x req %x "
                  "can %x | %s %08x w%d b%u wd %llx rd %llx rdy %d resp %d",
                  static_cast<unsigned long long>(rec.cycle), rec.rst_n, rec.cg_en,
                  sg_state_name(rec.sg_state), rec.busy, rec.done, rec.error, rec.status,
                  rec.completed, rec.irq, rec.desc_addr, rec.sg_start, rec.sg_abort,
                  rec.ch[kSgChan].start, rec.ch[kSgChan].busy, rec.ch[kSgChan].status, rec.hs[0],
                  rec.hs[1], rec.hs[2], rec.hs[3], rec.own, rec.gnt, rec.req, rec.cancel,
                  rec.bus.htrans == 2 ? "NSEQ" : (rec.bus.htrans == 3 ? "SEQ " : "--  "),
                  rec.bus.haddr, rec.bus.hwrite, rec.bus.hburst,
                  static_cast<unsigned long long>(rec.bus.hwdata),
                  static_cast<unsigned long long>(rec.resp.hrdata), rec.resp.hready,
                  rec.resp.hresp);
    trace_[trace_pos_ % kTraceLen] = line;
    trace_pos_++;
  }

 public:
  void print_trace() const {
    const size_t count = std::min<size_t>(trace_pos_, kTraceLen);
    for (size_t idx = trace_pos_ - count; idx < trace_pos_; idx++)
      std::printf("TRACE %s\n", trace_[idx % kTraceLen].c_str());
  }

 private:
  static constexpr size_t kTraceLen = 60;
  std::string trace_[kTraceLen];
  size_t trace_pos_ = 0;

  void read_outputs(SysRec& rec) {
    rec.busy = dut_->sg_busy;
    rec.done = dut_->sg_done;
    rec.error = dut_->sg_error;
    rec.status = dut_->sg_status;
    rec.start_ignored = dut_->sg_start_ignored;
    rec.irq = dut_->sg_irq;
    rec.completed = static_cast<uint32_t>(dut_->sg_completed);
    rec.desc_addr = dut_->sg_desc_addr;
    rec.sg_state = dut_->sg_state;
    rec.sg_hprot = dut_->sg_hprot;
    ChanPins& sc = rec.ch[kSgChan];
    sc.src = dut_->sc_src_addr;
    sc.dst = dut_->sc_dst_addr;
    sc.count = dut_->sc_word_count;
    sc.start = dut_->sc_start;
    sc.abort = dut_->sc_abort;
    sc.busy = dut_->sc_busy;
    sc.done = dut_->sc_done;
    sc.error = dut_->sc_error;
    sc.status = dut_->sc_status;
    sc.start_ignored = dut_->sc_start_ignored;
    for (unsigned idx = 0; idx < 2; idx++) {
      ChanPins& pins = rec.ch[idx + 2];
      pins.busy = pin(dut_->pc_busy, idx, 1);
      pins.done = pin(dut_->pc_done, idx, 1);
      pins.error = pin(dut_->pc_error, idx, 1);
      pins.status = static_cast<unsigned>(pin(dut_->pc_status, 3 * idx, 3));
      pins.start_ignored = pin(dut_->pc_start_ignored, idx, 1);
    }
    for (unsigned idx = 0; idx < kNreq; idx++)
      rec.hs[idx] = static_cast<unsigned>(pin(dut_->hs_state, 2 * idx, 2));
    rec.req = dut_->arb_req;
    rec.cancel = dut_->arb_cancel;
    rec.own = dut_->arb_own;
    rec.gnt = dut_->arb_gnt;
    rec.taken = dut_->arb_taken;
    rec.pending = dut_->arb_pending;
    rec.arb_state = dut_->arb_state;
    rec.winner = dut_->arb_winner;
    rec.pointer = dut_->arb_pointer;
    rec.phase = dut_->arb_phase;
    rec.step_en = dut_->arb_step_en;
    rec.bus.haddr = dut_->m_haddr;
    rec.bus.htrans = dut_->m_htrans;
    rec.bus.hburst = dut_->m_hburst;
    rec.bus.hsize = dut_->m_hsize;
    rec.bus.hwrite = dut_->m_hwrite;
    rec.bus.hprot = dut_->m_hprot;
    rec.bus.hwdata = static_cast<uint64_t>(dut_->m_hwdata);
    rec.bus.hmaster = dut_->m_hmaster;
  }

  VerilatedContext* context_;
  std::mt19937_64 rng_;
  AhbSlave slave_;
  Vzdma_sg_sys* dut_;
  SysChecker checker_;
  uint64_t cycle_ = 0;
  bool cg_ = true;
  unsigned cg_run_ = 0;
  unsigned gap_[2] = {};
};

// Builds chains, runs walks and checks each ending against the chain.
class WalkRunner {
 public:
  explicit WalkRunner(SysEnv& env) : env_(env) {}

  struct Options {
    unsigned min_len = 1;
    unsigned max_len = 12;
    unsigned error = kErrNone;
    bool short_copies = false;  // counts 0 to 3: hand-offs wait for the prefetch
    bool long_copies = false;   // counts of 150 or more: the prefetch ends first
    unsigned abort_state = 8;   // abort in the first cycle of this state (8: none)
    unsigned abort_delay = 0;   // ... after this many cycles in it
    bool abort_start_cycle = false;
    bool abort_own = false;     // abort the walk in a cycle its own tenure runs, after the delay
    bool start_again = false;   // a start while busy
    uint64_t reset_delay = kNever;  // a reset in operation this many cycles after the start
    bool back_to_back = false;      // the next walk starts in the first cycle with busy low
  };

  unsigned counts_seen[kErrKinds] = {};
  unsigned walks_checked = 0;
  unsigned aborted_in[9] = {};
  unsigned aborted_start = 0;
  unsigned aborted_own = 0;
  unsigned ignored_starts = 0;
  unsigned resets = 0;

  Chain build(const Options& opts) {
    Chain chain;
    const unsigned len =
        opts.min_len + static_cast<unsigned>(env_.random(opts.max_len - opts.min_len + 1));
    // Descriptor slots in a fresh block, in a shuffled order, so NEXT jumps back and forth.
    std::vector<uint32_t> slots;
    for (unsigned idx = 0; idx < len; idx++)
      slots.push_back(desc_next_ + idx * 64 + 32 * static_cast<uint32_t>(env_.random(2)));
    desc_next_ += len * 64 + 0x400;
    std::shuffle(slots.begin(), slots.end(), rng_shuffle_);
    for (unsigned idx = 0; idx < len; idx++) {
      Desc desc;
      desc.addr = slots[idx];
      const unsigned count = pick_count(opts);
      uint32_t src_off = static_cast<uint32_t>(env_.random(0x400 / kWb)) * kWb;
      uint32_t dst_off = static_cast<uint32_t>(env_.random(0x400 / kWb)) * kWb;
      if (env_.chance(0.4)) src_off = 0x400 - kWb * static_cast<uint32_t>(1 + env_.random(24));
      if (env_.chance(0.3)) dst_off = 0x400 - kWb * static_cast<uint32_t>(1 + env_.random(24));
      desc.src = kSgSrcBase + copy_next_ + src_off;
      desc.dst = kSgDstBase + copy_next_ + dst_off;
      copy_next_ += ((count * kWb + 0x800) + 0x3ff) & ~0x3ffu;
      desc.ctrl = count | (env_.chance(0.4) ? 1u << 17 : 0u);
      chain.descs.push_back(desc);
    }
    for (unsigned idx = 0; idx + 1 < len; idx++) chain.descs[idx].next = chain.descs[idx + 1].addr;
    chain.descs.back().ctrl |= 1u << 16;
    // A LAST descriptor's NEXT is not used: point it anywhere, misaligned or not.
    chain.descs.back().next = static_cast<uint32_t>(env_.random(2) ? env_.random(1u << 31) : 0);
    chain.head = chain.descs.front().addr;
    inject(chain, opts);
    for (size_t idx = 0; idx < chain.descs.size(); idx++) {
      const Desc& desc = chain.descs[idx];
      env_.write32(desc.addr + 0x00, desc.src);
      env_.write32(desc.addr + 0x04, desc.dst);
      env_.write32(desc.addr + 0x08, desc.ctrl);
      env_.write32(desc.addr + 0x0c, desc.next);
      chain.status_marker[idx] = 0x5a000000u | static_cast<uint32_t>(env_.random(1u << 24));
      env_.write32(desc.addr + 0x10, chain.status_marker[idx]);
      env_.write32(desc.addr + 0x14, 0xa5a5a5a5u);
    }
    return chain;
  }

  // One walk: start, the aimed abort or second start, wait for the ending, check it.
  void run(const Chain& chain, const Options& opts) {
    const bool chained = deferred_.pending;
    size_t outcomes_before = env_.checker().walk().outcomes().size();
    env_.sg_head = chain.head;
    env_.sg_start = true;
    env_.sg_abort = opts.abort_start_cycle;
    env_.step();
    if (chained) {
      // Started in the first cycle after the previous ending: its check is due now that the
      // models have seen that cycle.
      env_.step();
      settle();
      outcomes_before = env_.checker().walk().outcomes().size();
    }
    unsigned in_state = 0;
    unsigned seen_state = 9;
    bool aborted = opts.abort_start_cycle;
    if (aborted) aborted_start++;
    bool restarted = false;
    bool was_reset = false;
    unsigned own_cycles = 0;
    const uint64_t again_at = env_.cycle() + env_.random(200);
    for (uint64_t count = 0; env_.sg_busy_now() || count < 3; count++) {
      if (count > 400000) env_.fail("watchdog: the walk did not end");
      const unsigned state = env_.sg_state_now();
      if (!aborted && opts.abort_own && env_.fetcher_owns_now() &&
          own_cycles++ >= opts.abort_delay) {
        env_.sg_abort = true;
        aborted = true;
        aborted_own++;
      }
      if (!aborted && opts.abort_state < 8 && env_.sg_busy_now()) {
        in_state = state == seen_state ? in_state + 1 : 0;
        seen_state = state;
        if (state == opts.abort_state && in_state >= opts.abort_delay) {
          env_.sg_abort = true;
          aborted = true;
          aborted_in[state]++;
        }
      }
      if (count == opts.reset_delay) {
        env_.rst_n = false;
        env_.run(2);
        env_.rst_n = true;
        was_reset = true;
        resets++;
      }
      if (opts.start_again && !restarted && env_.sg_busy_now() && env_.cycle() >= again_at) {
        env_.sg_start = true;
        env_.sg_head = static_cast<uint32_t>(env_.random(1u << 31));
        restarted = true;
        ignored_starts++;
      }
      env_.step();
    }
    for (uint32_t addr : chain.error_addrs) env_.slave().set_error(addr, false, false);
    deferred_.pending = true;
    deferred_.chain = chain;
    deferred_.outcomes_before = outcomes_before;
    deferred_.aborted = aborted;
    deferred_.was_reset = was_reset;
    // Back to back: the next walk starts in the first cycle with busy low, and checks this one.
    if (opts.back_to_back) return;
    env_.run(3);
    settle();
  }

  // The check of a walk left for later, once the models have seen its ending.
  void flush() {
    if (!deferred_.pending) return;
    env_.run(3);
    settle();
  }

 private:
  unsigned pick_count(const Options& opts) {
    if (opts.short_copies) return static_cast<unsigned>(env_.random(4));
    if (opts.long_copies) return 150 + static_cast<unsigned>(env_.random(200));
    static const unsigned kShapes[] = {0, 1, 2, 3, 4, 5, 7, 8, 12, 16, 17, 31, 33, 64};
    if (env_.chance(0.15)) return 100 + static_cast<unsigned>(env_.random(200));
    return kShapes[env_.random(sizeof kShapes / sizeof kShapes[0])];
  }

  void settle() {
    if (!deferred_.pending) return;
    deferred_.pending = false;
    const auto& outcomes = env_.checker().walk().outcomes();
    const size_t before = deferred_.outcomes_before;
    // A reset in operation ends the walk with no ending; the models check the cleared pins.
    if (deferred_.was_reset && outcomes.size() == before) return;
    if (outcomes.size() != before + 1)
      env_.fail("the walk model saw " + std::to_string(outcomes.size() - before) +
                " endings for one start");
    check_outcome(deferred_.chain, outcomes.back(), deferred_.aborted);
    walks_checked++;
    counts_seen[deferred_.chain.error]++;
  }

  void inject(Chain& chain, const Options& opts) {
    chain.error = opts.error;
    const unsigned len = static_cast<unsigned>(chain.descs.size());
    unsigned at = static_cast<unsigned>(env_.random(len));
    switch (opts.error) {
      case kErrHeadMisaligned:
        chain.head += 4 * static_cast<uint32_t>(1 + env_.random(7));
        break;
      case kErrNextMisaligned:
        if (len < 2) {
          chain.error = kErrNone;
          break;
        }
        at = static_cast<unsigned>(env_.random(len - 1));
        chain.descs[at].next += 4 * static_cast<uint32_t>(1 + env_.random(7));
        break;
      case kErrFetch: {
        const uint32_t beat = static_cast<uint32_t>(env_.random(16 / kWb));
        const uint32_t addr = chain.descs[at].addr + beat * kWb;
        env_.slave().set_error(addr, true, false);
        chain.error_addrs.push_back(addr);
        break;
      }
      case kErrWriteBack: {
        const uint32_t addr = chain.descs[at].addr + 0x10;
        env_.slave().set_error(addr, false, true);
        chain.error_addrs.push_back(addr);
        break;
      }
      case kErrChanMisaligned:
        chain.descs[at].src += 2;
        if (chain.descs[at].count() == 0) chain.descs[at].ctrl |= 5;
        break;
      case kErrChanRange:
        chain.descs[at].src = 0xffffff00u;
        // Word-aligned, but the last word passes 2^32.
        chain.descs[at].ctrl = (chain.descs[at].ctrl & ~0xffffu) |
                               (0x100 / kWb + 1 + static_cast<uint32_t>(env_.random(50)));
        break;
      case kErrChanBusRead:
      case kErrChanBusWrite: {
        Desc& desc = chain.descs[at];
        if (desc.count() == 0) desc.ctrl |= 9;
        const uint32_t word = static_cast<uint32_t>(env_.random(desc.count()));
        const bool read = opts.error == kErrChanBusRead;
        const uint32_t addr = (read ? desc.src : desc.dst) + word * kWb;
        env_.slave().set_error(addr, read, !read);
        chain.error_addrs.push_back(addr);
        break;
      }
      default:
        break;
    }
    chain.error_at = at;
  }

  // The ending the chain gives, from the specification's error list, with no abort.
  void expect_outcome(const Chain& chain, unsigned* status, uint32_t* desc_addr,
                      unsigned* completed) const {
    const unsigned len = static_cast<unsigned>(chain.descs.size());
    const unsigned at = chain.error_at;
    switch (chain.error) {
      case kErrHeadMisaligned:
        *status = kSgDescMisaligned, *desc_addr = chain.head, *completed = 0;
        return;
      case kErrNextMisaligned:
        *status = kSgDescMisaligned, *desc_addr = chain.descs[at].next, *completed = at + 1;
        return;
      case kErrFetch:
        *status = kSgFetchError, *desc_addr = chain.descs[at].addr, *completed = at;
        return;
      case kErrWriteBack:
        *status = kSgWbError, *desc_addr = chain.descs[at].addr, *completed = at;
        return;
      case kErrChanMisaligned:
        *status = kSgMisaligned, *desc_addr = chain.descs[at].addr, *completed = at;
        return;
      case kErrChanRange:
        *status = kSgRange, *desc_addr = chain.descs[at].addr, *completed = at;
        return;
      case kErrChanBusRead:
      case kErrChanBusWrite:
        *status = kSgBusError, *desc_addr = chain.descs[at].addr, *completed = at;
        return;
      default:
        *status = kSgOk, *desc_addr = chain.descs[len - 1].addr, *completed = len;
        return;
    }
  }

  void check_outcome(const Chain& chain, const WalkModel::Outcome& outcome, bool aborted) {
    char text[300];
    unsigned status = 0;
    uint32_t desc_addr = 0;
    unsigned completed = 0;
    expect_outcome(chain, &status, &desc_addr, &completed);
    if (aborted && outcome.status == kSgAborted) {
      // ABORTED: the last descriptor handed over, and what was written back by then. Any other
      // ending means the chain's own ending came first (a misaligned head in CHECK, a stop
      // already taken, or the walk over before the abort), and must be the chain's.
      completed = outcome.completed;
      desc_addr = outcome.handed.empty() ? chain.head : outcome.handed.back();
      status = kSgAborted;
      if (completed > outcome.handed.size())
        env_.fail("more write-backs than descriptors handed over [sg spec, Walk]");
    }
    if (outcome.status != status || outcome.desc_addr != desc_addr ||
        outcome.completed != completed) {
      std::snprintf(text, sizeof text,
                    "walk of %zu descriptors with %s at %u ended %s at 0x%08x with %u written "
                    "back; the chain gives %s at 0x%08x with %u [sg spec, Errors and abort; "
                    "Walk]",
                    chain.descs.size(), kErrNames[chain.error], chain.error_at,
                    sg_status_name(outcome.status), outcome.desc_addr, outcome.completed,
                    sg_status_name(status), desc_addr, completed);
      env_.fail(text);
    }
    // Write-backs: D0 .. D(completed-1) in order, OK or ZERO, irq for each flagged one; every
    // other STATUS word keeps its marker.
    unsigned irqs = 0;
    if (outcome.written.size() != completed) env_.fail("write-back count differs from completed");
    for (unsigned idx = 0; idx < chain.descs.size(); idx++) {
      const Desc& desc = chain.descs[idx];
      const uint32_t word = mem_word32(env_.slave().mem(), desc.addr + 0x10);
      const uint32_t reserved = mem_word32(env_.slave().mem(), desc.addr + 0x14);
      if (idx < completed) {
        const unsigned code = desc.count() == 0 ? kSgZero : kSgOk;
        if (outcome.written[idx].first != desc.addr || word != code ||
            (kHdataW == 64 ? reserved != 0 : reserved != 0xa5a5a5a5u)) {
          std::snprintf(text, sizeof text,
                        "descriptor %u at 0x%08x: STATUS 0x%08x, word 0x14 0x%08x after the walk; "
                        "expected %s and %s [sg spec, Descriptor]",
                        idx, desc.addr, word, reserved, sg_status_name(code),
                        kHdataW == 64 ? "0" : "untouched");
          env_.fail(text);
        }
        if (desc.irq()) irqs++;
      } else if (word != chain.status_marker[idx] || reserved != 0xa5a5a5a5u) {
        std::snprintf(text, sizeof text,
                      "descriptor %u at 0x%08x not written back but its STATUS is 0x%08x "
                      "[sg spec, Descriptor: only a completed descriptor is written back]",
                      idx, desc.addr, word);
        env_.fail(text);
      }
    }
    if (outcome.irqs != irqs)
      env_.fail("irq pulsed " + std::to_string(outcome.irqs) + " times, the chain has " +
                std::to_string(irqs) + " flagged descriptors written back [sg spec, Walk]");
  }

  struct Deferred {
    bool pending = false;
    Chain chain;
    size_t outcomes_before = 0;
    bool aborted = false;
    bool was_reset = false;
  };
  SysEnv& env_;
  Deferred deferred_;
  uint32_t desc_next_ = kDescBase;
  uint32_t copy_next_ = 0;
  std::mt19937 rng_shuffle_{12345};
};

void print_stats(SysEnv& env, const std::string& name, const WalkRunner& runner) {
  const SysChecker& chk = env.checker();
  const WalkModel::Stats& ws = chk.walk().stats();
  const ArbChecker::Stats& as = chk.arb().stats();
  std::printf("%s: %llu cycles, HDATA_W %u GATE_DIV %u COMPLETED_W %u\n", name.c_str(),
              static_cast<unsigned long long>(env.cycle()), kHdataW, kGateDiv, kCompletedW);
  std::printf("walks %llu (checked against the chain: %u), fetches %llu, write-backs %llu, irq "
              "%llu, starts ignored %llu\n",
              static_cast<unsigned long long>(ws.walks), runner.walks_checked,
              static_cast<unsigned long long>(ws.fetches),
              static_cast<unsigned long long>(ws.writebacks),
              static_cast<unsigned long long>(ws.irqs),
              static_cast<unsigned long long>(ws.start_ignored));
  std::printf("walk endings:");
  for (unsigned code = 0; code < 10; code++)
    if (ws.endings[code])
      std::printf(" %s %llu", sg_status_name(code),
                  static_cast<unsigned long long>(ws.endings[code]));
  std::printf("\naborts taken in:");
  for (unsigned state = 0; state < 8; state++)
    if (ws.aborts_in[state])
      std::printf(" %s %llu", sg_state_name(state),
                  static_cast<unsigned long long>(ws.aborts_in[state]));
  std::printf("\nhand-offs %llu: R = 1 at %llu (prefetch ended by done at %llu, all R = 1), max R "
              "%llu (bound there %llu), max E %llu; job requests held to s_k+1 / e+2: %llu\n",
              static_cast<unsigned long long>(ws.handoffs),
              static_cast<unsigned long long>(ws.restart_one),
              static_cast<unsigned long long>(ws.restart_one_due),
              static_cast<unsigned long long>(ws.restart_max),
              static_cast<unsigned long long>(ws.restart_bound),
              static_cast<unsigned long long>(ws.e_max),
              static_cast<unsigned long long>(ws.req_timing));
  std::printf("fetcher after an abort: %llu grants handed back, %llu bursts cut after a beat; "
              "cancels of a waiting request with step_en low:",
              static_cast<unsigned long long>(ws.handbacks),
              static_cast<unsigned long long>(ws.cut_jobs));
  for (unsigned idx = 0; idx < kNreq; idx++)
    std::printf(" r%u %llu", idx, static_cast<unsigned long long>(as.cancel_step_low[idx]));
  std::printf("\n");
  std::printf("walk abort-to-idle: %llu measured, zero-wait max %llu (L_AI + 2 = %u at zero "
              "wait)\n",
              static_cast<unsigned long long>(ws.lai_count),
              static_cast<unsigned long long>(ws.lai_max),
              zdma_tb::latency_ai(kNreq, kGateDiv, kBurstMax, 0) + 2);
  std::printf("grant order checked on %llu cycles against ArbModel; grants", 
              static_cast<unsigned long long>(as.cycles));
  for (unsigned idx = 0; idx < kNreq; idx++)
    std::printf(" r%u %llu", idx, static_cast<unsigned long long>(as.grants[idx]));
  std::printf(", dropped %llu\n", static_cast<unsigned long long>(as.dropped));
  std::printf("L_RG held on every grant (bound %u at zero wait, larger with the window's longest "
              "tenure):",
              zdma_tb::latency_rg(kNreq, kGateDiv, kBurstMax, 0));
  for (unsigned idx = 0; idx < kNreq; idx++)
    std::printf(" r%u %llu grants (%llu with wait states), zero-wait max %llu", idx,
                static_cast<unsigned long long>(as.lrg_count[idx]),
                static_cast<unsigned long long>(as.lrg_waits[idx]),
                static_cast<unsigned long long>(as.lrg_max[idx]));
  std::printf("\n");
  for (unsigned idx = 1; idx < kNreq; idx++) {
    const ChanTracker::Stats& cs = chk.chan(idx).stats();
    std::printf("channel %u: %llu starts, endings OK %llu ZERO %llu ABORTED %llu MISALIGNED %llu "
                "RANGE %llu BUS_ERROR %llu; words read %llu written %llu, 1 KB splits %llu, "
                "bursts SINGLE %llu INCR %llu INCR4 %llu INCR8 %llu INCR16 %llu; L_AI %llu "
                "aborts, zero-wait max %llu (bound %u)\n",
                idx, static_cast<unsigned long long>(cs.starts),
                static_cast<unsigned long long>(cs.endings[1]),
                static_cast<unsigned long long>(cs.endings[2]),
                static_cast<unsigned long long>(cs.endings[3]),
                static_cast<unsigned long long>(cs.endings[4]),
                static_cast<unsigned long long>(cs.endings[5]),
                static_cast<unsigned long long>(cs.endings[6]),
                static_cast<unsigned long long>(cs.words_read),
                static_cast<unsigned long long>(cs.words_written),
                static_cast<unsigned long long>(cs.kb_splits),
                static_cast<unsigned long long>(cs.bursts[zdma_tb::kHburstSingle]),
                static_cast<unsigned long long>(cs.bursts[zdma_tb::kHburstIncr]),
                static_cast<unsigned long long>(cs.bursts[zdma_tb::kHburstIncr4]),
                static_cast<unsigned long long>(cs.bursts[zdma_tb::kHburstIncr8]),
                static_cast<unsigned long long>(cs.bursts[zdma_tb::kHburstIncr16]),
                static_cast<unsigned long long>(cs.lai_count),
                static_cast<unsigned long long>(cs.lai_max),
                zdma_tb::latency_ai(kNreq, kGateDiv, kBurstMax, 0));
  }
  std::printf("memory words compared with the reference models at the end: %llu\n",
              static_cast<unsigned long long>(chk.words_compared()));
}

void require(SysEnv& env, bool cond, const std::string& what) {
  if (!cond) env.fail("nothing checked: " + what);
}

// Checks common to every test: something was copied, granted, compared.
void require_common(SysEnv& env, const WalkRunner& runner) {
  const SysChecker& chk = env.checker();
  require(env, runner.walks_checked > 0, "no walk ran");
  require(env, chk.arb().stats().grants[kFetcher] > 0, "the fetcher was never granted");
  for (unsigned idx = 1; idx < kNreq; idx++)
    require(env, chk.chan(idx).stats().words_written > 0,
            "channel " + std::to_string(idx) + " wrote no word");
  require(env, chk.words_compared() > 0, "no memory word compared");
  require(env, chk.arb().stats().cycles > 0, "no cycle of grant order compared");
  for (unsigned idx = 0; idx < kNreq; idx++)
    require(env, chk.arb().stats().lrg_count[idx] > 0,
            "no grant of requester " + std::to_string(idx) + " held to L_RG");
  require(env, chk.walk().stats().req_timing > 0, "no job request timing checked");
}

void set_slave_waits(SysEnv& env) {
  const unsigned pick = static_cast<unsigned>(env.random(3));
  if (pick == 0)
    env.slave().set_wait(0.0, 0);
  else if (pick == 1)
    env.slave().set_wait(0.2, 2);
  else
    env.slave().set_wait(0.5, 3);
}

// Chains with mixed burst shapes and 1 KB splits while the plain channels copy.
void test_chains(SysEnv& env, WalkRunner& runner, unsigned walks) {
  for (unsigned walk = 0; walk < walks; walk++) {
    env.cg_mode = static_cast<unsigned>(env.random(kCgModes));
    set_slave_waits(env);
    WalkRunner::Options opts;
    opts.max_len = walk % 5 == 0 ? 24 : 10;
    opts.start_again = env.chance(0.2);
    opts.back_to_back = walk % 4 == 1;
    runner.run(runner.build(opts), opts);
    if (!opts.back_to_back) env.run(env.random(30));
  }
  runner.flush();
  require(env, env.checker().walk().stats().start_at_ending > 0,
          "no walk started in the cycle its predecessor's ending was posted");
  std::printf("chains: %llu walks started in the cycle their predecessor's ending was posted\n",
              static_cast<unsigned long long>(env.checker().walk().stats().start_at_ending));
  require(env, env.checker().walk().stats().handoffs > 0, "no hand-off");
  require(env, env.checker().walk().stats().endings[kSgOk] > 0, "no walk ended OK");
}

// Every error kind in turn while the plain channels copy; they must finish with OK.
void test_errors(SysEnv& env, WalkRunner& runner, unsigned walks) {
  for (unsigned walk = 0; walk < walks; walk++) {
    env.cg_mode = static_cast<unsigned>(env.random(kCgModes));
    set_slave_waits(env);
    WalkRunner::Options opts;
    opts.min_len = 2;
    opts.max_len = 8;
    opts.error = 1 + walk % (kErrKinds - 1);
    runner.run(runner.build(opts), opts);
    env.run(env.random(30));
  }
  for (unsigned kind = 1; kind < kErrKinds; kind++)
    require(env, runner.counts_seen[kind] > 0, std::string("no walk with ") + kErrNames[kind]);
}

// Aborts aimed at each state of the walk, and in the start cycle, while the plain channels copy.
void test_aborts(SysEnv& env, WalkRunner& runner, unsigned walks) {
  static const unsigned kTargets[] = {kSCheck, kSFetch, kSStart, kSCopy, kSWait, kSLast, kSStop};
  for (unsigned walk = 0; walk < walks; walk++) {
    env.cg_mode = static_cast<unsigned>(env.random(kCgModes));
    set_slave_waits(env);
    WalkRunner::Options opts;
    const unsigned target = kTargets[walk % 7];
    opts.max_len = 6;
    opts.short_copies = target == kSWait || env.chance(0.3);
    if (target == kSStop) opts.error = kErrWriteBack;  // STOP with WB_ERROR, then the abort
    if (walk % 11 == 10) {
      opts.abort_start_cycle = true;
    } else if (walk % 5 == 2) {
      opts.abort_own = true;  // inside a fetch or write-back tenure, on any of its cycles
    } else {
      opts.abort_state = target;
    }
    // START and CHECK last one cycle; the others may be entered later in the state.
    const bool one_cycle = target == kSStart || target == kSCheck;
    opts.abort_delay = one_cycle ? 0 : static_cast<unsigned>(env.random(target == kSCopy ? 40 : 3));
    if (opts.abort_own) opts.abort_delay = static_cast<unsigned>(env.random(kWb == 4 ? 6 : 4));
    runner.run(runner.build(opts), opts);
    env.run(env.random(30));
  }
  const WalkModel::Stats& ws = env.checker().walk().stats();
  std::printf("aborts aimed, by the state the walk was in:");
  for (unsigned state = 1; state < 8; state++)
    std::printf(" %s %u", sg_state_name(state), runner.aborted_in[state]);
  std::printf("; in the start cycle %u; in the fetcher's own tenure %u\n", runner.aborted_start,
              runner.aborted_own);
  require(env, runner.aborted_in[kSStop] > 0, "no abort in STOP (after a WB_ERROR)");
  require(env, runner.aborted_start > 0, "no abort in the start cycle");
  require(env, ws.cut_jobs > 0, "no fetcher burst cut by an abort after a beat");
  for (unsigned state : {kSCheck, kSFetch, kSStart, kSCopy, kSLast})
    require(env, ws.aborts_in[state] > 0,
            std::string("no abort taken in ") + sg_state_name(state));
  require(env, ws.lai_count > 0, "no walk abort-to-idle measured");
}

// Restart latency: long copies on a quiet bus (the prefetch ends first: R = 1), then zero and
// short counts with the plain channels and wait states loading the bus (R above 1, held to the
// bound).
void test_restart(SysEnv& env, WalkRunner& runner, unsigned walks) {
  env.plain_on = false;
  env.slave().set_wait(0.0, 0);
  env.cg_mode = kCgHigh;
  for (unsigned walk = 0; walk < walks / 2; walk++) {
    WalkRunner::Options opts;
    opts.min_len = 4;
    opts.max_len = 8;
    opts.long_copies = true;
    runner.run(runner.build(opts), opts);
  }
  const WalkModel::Stats& ws = env.checker().walk().stats();
  require(env, ws.restart_one_due > 0 && ws.restart_one == ws.handoffs,
          "long copies on a quiet bus gave hand-offs with R above 1 or none");
  const uint64_t quiet = ws.handoffs;
  env.plain_on = true;
  for (unsigned walk = walks / 2; walk < walks; walk++) {
    env.cg_mode = static_cast<unsigned>(env.random(kCgModes));
    set_slave_waits(env);
    WalkRunner::Options opts;
    opts.min_len = 4;
    opts.max_len = 12;
    opts.short_copies = true;
    runner.run(runner.build(opts), opts);
  }
  require(env, ws.handoffs > quiet && ws.restart_max > 1, "no hand-off waited for its prefetch");
  std::printf("restart: %llu hand-offs with long copies on a quiet bus, all R = 1; %llu hand-offs "
              "waited for the prefetch (s_(k+1) = e_(k+1) + 1, the last beat loaded straight into "
              "the channel pins)\n",
              static_cast<unsigned long long>(quiet),
              static_cast<unsigned long long>(ws.handoffs - ws.restart_one_due));
}

// Everything at random: chains, errors, aborts, second starts, plain-channel aborts.
void test_mixed(SysEnv& env, WalkRunner& runner, unsigned walks) {
  env.plain_abort_prob = 0.002;
  for (unsigned walk = 0; walk < walks; walk++) {
    env.cg_mode = static_cast<unsigned>(env.random(kCgModes));
    set_slave_waits(env);
    WalkRunner::Options opts;
    opts.max_len = 10;
    if (env.chance(0.4)) opts.error = 1 + static_cast<unsigned>(env.random(kErrKinds - 1));
    if (env.chance(0.3)) {
      opts.abort_state = 1 + static_cast<unsigned>(env.random(7));
      const bool one_cycle = opts.abort_state == kSStart || opts.abort_state == kSCheck;
      opts.abort_delay = one_cycle ? 0 : static_cast<unsigned>(env.random(20));
    }
    opts.short_copies = env.chance(0.2);
    opts.start_again = env.chance(0.2);
    if (walk % 12 == 5) opts.reset_delay = env.random(400);
    runner.run(runner.build(opts), opts);
    env.run(env.random(30));
  }
  uint64_t plain_aborts = 0;
  for (unsigned idx = 2; idx < kNreq; idx++)
    plain_aborts += env.checker().chan(idx).stats().lai_count;
  require(env, plain_aborts > 0, "no plain channel abort measured against L_AI");
  require(env, runner.resets > 0, "no reset in operation");
  std::printf("mixed: %u resets in operation\n", runner.resets);
}

}  // namespace
}  // namespace zdma_sg_sys

int main(int argc, char** argv) {
  using namespace zdma_sg_sys;
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  std::vector<std::string> words;
  for (int index = 1; index < argc; index++)
    if (argv[index][0] != '+') words.push_back(argv[index]);
  if (words.size() < 2) {
    std::printf("arguments: test name [walks]\n");
    return 2;
  }
  const std::string& test = words[0];
  const std::string& name = words[1];
  const unsigned walks = words.size() > 2 ? std::strtoul(words[2].c_str(), nullptr, 0) : 40;
  std::printf("%s: seed %d\n", name.c_str(), context.randSeed());
  SysEnv env(&context, 0x9e3779b97f4a7c15ULL ^ static_cast<uint64_t>(context.randSeed()));
  WalkRunner runner(env);
  try {
    env.begin();
    if (test == "chains")
      test_chains(env, runner, walks);
    else if (test == "errors")
      test_errors(env, runner, walks);
    else if (test == "aborts")
      test_aborts(env, runner, walks);
    else if (test == "restart")
      test_restart(env, runner, walks);
    else if (test == "mixed")
      test_mixed(env, runner, walks);
    else
      env.fail("unknown test " + test);
    runner.flush();
    env.drain();
    print_stats(env, name, runner);
    require_common(env, runner);
    // Plain channels must finish untouched by the walk's errors and aborts.
    if (test == "errors" || test == "aborts" || test == "restart" || test == "chains") {
      for (unsigned idx = 2; idx < kNreq; idx++) {
        const ChanTracker::Stats& cs = env.checker().chan(idx).stats();
        if (cs.endings[1] + cs.endings[2] != cs.starts)
          env.fail("plain channel " + std::to_string(idx) + " had an ending other than OK");
      }
    }
  } catch (const Failed&) {
    env.print_trace();
    for (const std::string& text : env.checker().failures().list)
      std::printf("ERROR %s\n", text.c_str());
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
