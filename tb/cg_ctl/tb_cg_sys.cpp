// System test: zdma_cg_ctl switches zdma_top's cg_en, woken by the channels' requests (and held
// by their busy pins where the wrapper says so). The top's checker (tb/top) checks every cycle:
// copies against the reference memory, endings, and L_RG and L_AI for any cg_en pattern; the
// controller is compared with its reference model, and the arbiter's step enable with gate_en.
#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "../top/ahb_slave.h"
#include "../top/ref_model.h"
#include "../top/top_checker.h"
#include "Vzdma_top_cg_sys.h"
#include "cg_model.h"

#ifndef TB_DIV
#define TB_DIV 2
#endif
#ifndef TB_IDLE_CYC
#define TB_IDLE_CYC 4
#endif
#ifndef TB_ACT_BUSY
#define TB_ACT_BUSY 1
#endif

namespace zdma_tb {
namespace {

constexpr unsigned kNreq = 4;
constexpr unsigned kDiv = TB_DIV;
constexpr unsigned kIdle = TB_IDLE_CYC;
constexpr bool kActBusy = TB_ACT_BUSY != 0;
constexpr unsigned kWb = 4;
constexpr uint32_t kHalf = 0x8000;
uint32_t window(unsigned chan) { return 0x01000000u * (chan + 1); }

struct Failed {
  std::string what;
};

template <typename T>
uint64_t pin(const T& sig, unsigned lsb, unsigned width) {
  return (static_cast<uint64_t>(sig) >> lsb) & ((1ULL << width) - 1);
}
template <std::size_t W>
uint64_t pin(const VlWide<W>& sig, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++)
    if ((sig[(lsb + bit) / 32] >> ((lsb + bit) % 32)) & 1u) value |= 1ULL << bit;
  return value;
}
template <typename T>
void put(T& sig, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = ((1ULL << width) - 1) << lsb;
  sig = static_cast<T>((static_cast<uint64_t>(sig) & ~mask) | ((value << lsb) & mask));
}
template <std::size_t W>
void put(VlWide<W>& sig, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned pos = lsb + bit;
    if ((value >> bit) & 1u)
      sig[pos / 32] |= 1u << (pos % 32);
    else
      sig[pos / 32] &= ~(1u << (pos % 32));
  }
}

TopParams sys_params() {
  TopParams params;
  params.nreq = kNreq;
  params.gate_div = kDiv;
  return params;
}

class SysEnv {
 public:
  SysEnv(VerilatedContext* context, uint64_t seed)
      : context_(context),
        rng_(seed),
        slave_(32, rng_()),
        dut_(new Vzdma_top_cg_sys(context, "sys")),
        params_(sys_params()),
        checker_(params_, slave_.mem()),
        cg_(kDiv, kIdle) {
    slave_.set_cut_allowed(
        [this](unsigned master) { return master < kNreq && checker_.chan_aborted(master); });
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }
  ~SysEnv() {
    dut_->final();
    delete dut_;
  }

  AhbSlave& slave() { return slave_; }
  TopChecker& checker() { return checker_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t random(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }
  bool busy(unsigned chan) const { return pin(dut_->busy, chan, 1) != 0; }
  bool any_busy() const {
    for (unsigned chan = 0; chan < kNreq; chan++)
      if (busy(chan) || checker_.chan_active(chan)) return true;
    return false;
  }
  unsigned cg_mode() const { return dut_->cg_mode; }

  void start(unsigned chan, uint32_t src, uint32_t dst, uint32_t count) {
    next_[chan].start = true;
    next_[chan].src = src;
    next_[chan].dst = dst;
    next_[chan].count = count;
    set_[chan] = true;
  }
  void abort(unsigned chan) { next_[chan].abort = true; }
  bool rst_n = true;
  bool force_on = false;
  bool idle_off = false;
  bool test_en = false;

  [[noreturn]] void fail(const std::string& what) {
    checker_.fail(cycle_, what);
    throw Failed{what};
  }

  void step() {
    CycleRec cur;
    cur.cycle = cycle_;
    cur.rst_n = rst_n;
    for (unsigned chan = 0; chan < kNreq; chan++) {
      cur.in[chan] = next_[chan];
      if (!set_[chan]) {
        cur.in[chan].src = static_cast<uint32_t>(rng_());
        cur.in[chan].dst = static_cast<uint32_t>(rng_());
        cur.in[chan].count = static_cast<uint32_t>(rng_() & 0xffff);
      }
    }
    dut_->rst_n = rst_n;
    dut_->hang_clear = 0;
    dut_->force_on = force_on;
    dut_->idle_off = idle_off;
    dut_->test_en = test_en;
    for (unsigned chan = 0; chan < kNreq; chan++) {
      put(dut_->start, chan, 1, cur.in[chan].start);
      put(dut_->__SYM__abort, chan, 1, cur.in[chan].abort);
      put(dut_->src_addr, 32 * chan, 32, cur.in[chan].src);
      put(dut_->dst_addr, 32 * chan, 32, cur.in[chan].dst);
      put(dut_->word_count, 16 * chan, 16, cur.in[chan].count);
    }
    cur.resp = slave_.drive(!rst_n);
    dut_->m_hready = cur.resp.hready;
    dut_->m_hresp = cur.resp.hresp;
    dut_->m_hrdata = static_cast<std::remove_reference_t<decltype(dut_->m_hrdata)>>(cur.resp.hrdata);
    dut_->clk = 0;
    dut_->eval();
    if (dut_->gclk) fail("gclk high while clk is low");
    // This cycle's outputs: every one is a register or decodes registers.
    cur.cg_en = dut_->cg_en;
    cur.hang = dut_->hang;
    for (unsigned chan = 0; chan < kNreq; chan++) {
      cur.out[chan].done = pin(dut_->done, chan, 1);
      cur.out[chan].error = pin(dut_->error, chan, 1);
      cur.out[chan].busy = pin(dut_->busy, chan, 1);
      cur.out[chan].start_ignored = pin(dut_->start_ignored, chan, 1);
      cur.out[chan].status = static_cast<unsigned>(pin(dut_->status, 3 * chan, 3));
    }
    cur.bus.haddr = dut_->m_haddr;
    cur.bus.htrans = dut_->m_htrans;
    cur.bus.hburst = dut_->m_hburst;
    cur.bus.hsize = dut_->m_hsize;
    cur.bus.hwrite = dut_->m_hwrite;
    cur.bus.hprot = dut_->m_hprot;
    cur.bus.hwdata = static_cast<uint64_t>(dut_->m_hwdata) & 0xffffffffULL;
    cur.bus.hmaster = dut_->m_hmaster;
    const bool gate_en = dut_->gate_en;
    CgInputs cin;
    cin.rst_n = rst_n;
    cin.activity = kActBusy ? static_cast<uint32_t>(dut_->busy) : 0;
    cin.wake = dut_->wake;
    cin.force_on = force_on;
    cin.idle_off = idle_off;
    cin.test_en = test_en;
    if (cg_valid_) compare_controller(cin);
    // A reset cycle has gate_en high whatever the state, so its pulse is known even before the
    // first reset has made the model's state known.
    if (!cg_valid_ && !rst_n && !gate_en) fail("controller gate_en low in a reset cycle");
    const bool expect = (cg_valid_ || !rst_n) ? cg_.pulse(cin) : (gate_en || test_en);
    slave_.observe(cycle_, cur.bus, !rst_n);
    if (!slave_.violations().empty()) fail(slave_.violations().front());
    dut_->clk = 1;
    dut_->eval();
    if (dut_->gclk != expect) fail("gclk pulse differs from the controller model's");
    if (dut_->gclk) pulses_++;
    context_->timeInc(1);
    if (context_->errorCount() > 0) fail("an assertion of a bound checker failed (message above)");
    for (unsigned chan = 0; chan < kNreq; chan++) {
      next_[chan] = ChanIn();
      set_[chan] = false;
    }
    cycle_++;
    decode_state(cur.st);
    cur.st.valid = cur.rst_n && !cur.hang;
    checker_.process(cur);
    if (checker_.failed()) throw Failed{checker_.failures().front()};
    // With GATE_DIV equal to DIV the arbiter steps exactly in the gate_en cycles while in DIV.
    if (cur.rst_n && cur.cg_en && cur.st.step_en != gate_en)
      fail(std::string("arbiter step_en ") + (cur.st.step_en ? "high" : "low") +
           " in a DIV cycle with gate_en " + (gate_en ? "high" : "low"));
    if (cur.rst_n && cur.cg_en) div_cycles_++;
    if (cur.rst_n && cur.cg_en && !last_cg_) cg_rises_++;
    last_cg_ = cur.rst_n && cur.cg_en;
    if (cur.rst_n) mode_cycles_[cg_mode_now_ & 3]++;
    if (!rst_n) {
      cg_.reset();
      cg_valid_ = true;
    } else if (cg_valid_) {
      cg_.step(cin);
    }
    cg_mode_now_ = dut_->cg_mode;
    if (any_busy() && cycle_ > checker_.progress_cycle() + 3000)
      fail("watchdog: no progress for 3000 cycles with a transfer running");
    if (cycle_ > 3000000) fail("watchdog: cycle budget used up");
  }
  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles; count++) step();
  }
  void wait_idle() {
    for (uint64_t count = 0; any_busy(); count++) {
      if (count > 200000) fail("watchdog: channels still busy");
      step();
    }
  }
  void begin() {
    rst_n = false;
    run(3);
    rst_n = true;
  }
  int finish(const std::string& name) {
    force_on = false;
    test_en = false;
    wait_idle();
    run(kIdle + 4 * kDiv + 8);
    checker_.finish(cycle_);
    if (checker_.failed()) throw Failed{checker_.failures().front()};
    const Stats& st = checker_.stats();
    std::printf(
        "%s: %llu cycles, %llu beats, %llu grants; controller RUN %llu DIV %llu OFF %llu cycles, "
        "%llu DIV spells, %llu gclk pulses\n",
        name.c_str(), static_cast<unsigned long long>(cycle_),
        static_cast<unsigned long long>(st.data_beats), static_cast<unsigned long long>(st.grants),
        static_cast<unsigned long long>(mode_cycles_[0]),
        static_cast<unsigned long long>(mode_cycles_[1]),
        static_cast<unsigned long long>(mode_cycles_[2]), static_cast<unsigned long long>(cg_rises_),
        static_cast<unsigned long long>(pulses_));
    std::printf("endings: OK %llu ABORTED %llu BUS_ERROR %llu\n",
                static_cast<unsigned long long>(st.endings[kStOk]),
                static_cast<unsigned long long>(st.endings[kStAborted]),
                static_cast<unsigned long long>(st.endings[kStBusError]));
    std::printf("L_RG checked on %llu grants, max %llu (bound %u); L_AI on %llu aborts, max %llu "
                "(bound %u); NREQ %u GATE_DIV = DIV %u, cg_en from the controller\n",
                static_cast<unsigned long long>(st.lrg_count),
                static_cast<unsigned long long>(st.lrg_max), latency_rg(kNreq, kDiv, 16, 0),
                static_cast<unsigned long long>(st.lai_count),
                static_cast<unsigned long long>(st.lai_max), latency_ai(kNreq, kDiv, 16, 0), kNreq, kDiv);
    if (st.grants == 0 || st.data_beats == 0) fail("the run copied nothing");
    if (kDiv > 1 && cg_rises_ == 0) fail("cg_en never rose: the gating was not exercised");
    return 0;
  }
  uint64_t cg_rises() const { return cg_rises_; }
  uint64_t div_cycles() const { return div_cycles_; }

 private:
  void compare_controller(const CgInputs& cin) {
    if (dut_->cg_mode != cg_.mode || dut_->gate_en != cg_.gate_en(cin) ||
        dut_->cg_en != cg_.cg_en() || dut_->cg_running != cg_.running() ||
        dut_->wake_pending != cg_.pending) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "controller mode %s gate_en %d pending 0x%x; model mode %s gate_en %d "
                    "pending 0x%x",
                    cg_mode_name(dut_->cg_mode), dut_->gate_en, dut_->wake_pending,
                    cg_mode_name(cg_.mode), cg_.gate_en(cin), cg_.pending);
      fail(text);
    }
  }
  void decode_state(TopState& st) const {
    const unsigned base = 8 * kNreq;
    for (unsigned idx = 0; idx < kNreq; idx++) {
      st.hs[idx] = static_cast<unsigned>(pin(dut_->frozen_state, 8 * idx, 2));
      st.ctl[idx] = static_cast<unsigned>(pin(dut_->frozen_state, 8 * idx + 2, 3));
      st.mst[idx] = static_cast<unsigned>(pin(dut_->frozen_state, 8 * idx + 5, 3));
    }
    st.arb = static_cast<unsigned>(pin(dut_->frozen_state, base, 2));
    st.winner = static_cast<unsigned>(pin(dut_->frozen_state, base + 2, 4));
    st.pointer = static_cast<unsigned>(pin(dut_->frozen_state, base + 6, 4));
    st.pending = static_cast<uint32_t>(pin(dut_->frozen_state, base + 10, kNreq));
    st.phase = static_cast<unsigned>(pin(dut_->frozen_state, base + 10 + kNreq, 3));
    st.step_en = pin(dut_->frozen_state, base + 13 + kNreq, 1) != 0;
  }

  VerilatedContext* context_;
  std::mt19937_64 rng_;
  AhbSlave slave_;
  Vzdma_top_cg_sys* dut_;
  TopParams params_;
  TopChecker checker_;
  CgModel cg_;
  bool cg_valid_ = false;
  ChanIn next_[kNreq];
  bool set_[kNreq] = {};
  uint64_t cycle_ = 0;
  uint64_t pulses_ = 0;
  uint64_t cg_rises_ = 0;
  uint64_t div_cycles_ = 0;
  uint64_t mode_cycles_[4] = {};
  unsigned cg_mode_now_ = 0;
  bool last_cg_ = false;
};

// Rounds of copies on random channels, started at random delays, with quiet gaps long enough for
// the controller to step down; aborts at random points where asked; resets in operation where
// asked; force_on, idle_off and test_en switched at random where asked.
void traffic(SysEnv& env, unsigned rounds, double abort_prob, bool resets, bool knobs) {
  env.begin();
  for (unsigned round = 0; round < rounds; round++) {
    env.idle_off = env.chance(0.5);
    if (round % 5 == 0) env.slave().set_wait(env.chance(0.5) ? 0.3 : 0.0, 3);
    std::vector<bool> started(kNreq, false);
    std::vector<unsigned> start_at(kNreq), abort_at(kNreq, 0);
    for (unsigned chan = 0; chan < kNreq; chan++) {
      start_at[chan] = static_cast<unsigned>(env.random(4 * kDiv + 3 * kIdle + 20));
      if (env.chance(abort_prob)) abort_at[chan] = start_at[chan] + static_cast<unsigned>(env.random(70));
    }
    const bool reset_now = resets && env.chance(0.15);
    const unsigned reset_at = static_cast<unsigned>(env.random(80));
    for (unsigned tick = 0; tick < 200 || env.any_busy(); tick++) {
      if (tick > 20000) env.fail("watchdog: round did not drain");
      for (unsigned chan = 0; chan < kNreq; chan++) {
        if (tick == start_at[chan] && !env.busy(chan) && env.rst_n) {
          const uint32_t slot = (round % 16) * 0x400;
          const uint32_t count = 1 + static_cast<uint32_t>(env.random(env.chance(0.2) ? 200 : 40));
          env.start(chan, window(chan) + slot, window(chan) + kHalf + slot, count);
          started[chan] = true;
        }
        if (abort_at[chan] != 0 && tick == abort_at[chan] && started[chan]) env.abort(chan);
      }
      if (knobs) {
        if (env.chance(0.01)) env.force_on = !env.force_on;
        if (env.chance(0.02)) env.idle_off = !env.idle_off;
        if (env.chance(0.01)) env.test_en = !env.test_en;
      }
      env.rst_n = !(reset_now && tick >= reset_at && tick < reset_at + 2);
      env.step();
    }
    env.force_on = false;
    env.rst_n = true;
    // A quiet spell: the controller steps down before the next round.
    env.run(env.random(3 * kIdle + 4 * kDiv));
  }
}

}  // namespace
}  // namespace zdma_tb

int main(int argc, char** argv) {
  using namespace zdma_tb;
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  std::vector<std::string> words;
  for (int index = 1; index < argc; index++)
    if (argv[index][0] != '+') words.push_back(argv[index]);
  if (words.size() < 2) {
    std::printf("arguments: test name [rounds]\n");
    return 2;
  }
  const std::string& test = words[0];
  const std::string& name = words[1];
  const unsigned rounds = words.size() > 2 ? std::strtoul(words[2].c_str(), nullptr, 0) : 60;
  std::printf("%s: NREQ %u DIV %u IDLE_CYC %u, activity %s, seed %d\n", name.c_str(), kNreq, kDiv,
              kIdle, kActBusy ? "the channels' busy pins" : "none (wake only)", context.randSeed());
  SysEnv env(&context, 0x2545f4914f6cdd1dULL ^ static_cast<uint64_t>(context.randSeed()));
  try {
    if (test == "copies")
      traffic(env, rounds, 0.0, false, false);
    else if (test == "aborts")
      traffic(env, rounds, 0.6, false, false);
    else if (test == "mixed")
      traffic(env, rounds, 0.3, true, true);
    else
      env.fail("unknown test " + test);
    env.finish(name);
  } catch (const Failed& failed) {
    for (const std::string& text : env.checker().failures()) std::printf("ERROR %s\n", text.c_str());
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
