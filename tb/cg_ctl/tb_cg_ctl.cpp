// Unit tests of zdma_cg_ctl with the clock gate's behavioural model, the bound checker built in,
// in a wrapper with one register of the gated domain: the reference model (cg_model.h) is
// compared every cycle, gclk is sampled in both phases of clk and its pulses counted against the
// model, the domain register follows the predicted pulses, and a cycle watchdog ends every wait.
#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vzdma_cg_ctl_domain.h"
#include "Vzdma_cg_ctl_domain___024root.h"
#include "cg_model.h"

#ifndef TB_DIV
#define TB_DIV 2
#endif
#ifndef TB_IDLE_CYC
#define TB_IDLE_CYC 16
#endif
#ifndef TB_NACT
#define TB_NACT 1
#endif
#ifndef TB_NWAKE
#define TB_NWAKE 4
#endif

namespace zdma_tb {
namespace {

constexpr unsigned kDiv = TB_DIV;
constexpr unsigned kIdle = TB_IDLE_CYC;
constexpr unsigned kNact = TB_NACT;
constexpr unsigned kNwake = TB_NWAKE;
constexpr uint32_t kActMask = (1u << kNact) - 1;
constexpr uint32_t kWakeMask = (1u << kNwake) - 1;
// Width of the wrapper's domain register (its DOM_W).
constexpr uint32_t kDomainMask = 0xffff;

struct TestFailed : std::runtime_error {
  explicit TestFailed(const std::string& what) : std::runtime_error(what) {}
};

class CgBench {
 public:
  CgBench(VerilatedContext* context, uint64_t seed)
      : context_(context),
        rng_(seed),
        dut_(new Vzdma_cg_ctl_domain(context, "cg")),
        model_(kDiv, kIdle) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }
  ~CgBench() {
    dut_->final();
    delete dut_;
  }

  CgInputs in;
  const CgModel& model() const { return model_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t random(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }
  unsigned dut_mode() const { return dut_->mode; }
  uint64_t pulses() const { return pulses_; }
  // The domain register: the design's, and the value the model's pulses give it (known from
  // the first edge that samples rst_n low).
  unsigned dut_domain() const { return dut_->domain_count; }
  bool domain_known() const { return domain_known_; }
  unsigned domain_expect() const { return domain_expect_; }
  uint64_t gated_resets() const { return gated_resets_; }

  [[noreturn]] void fail(const std::string& what) {
    char text[64];
    std::snprintf(text, sizeof text, "cycle %llu: ", static_cast<unsigned long long>(cycle_));
    throw TestFailed(text + what);
  }
  void require(bool cond, const std::string& what) {
    if (!cond) fail("test check: " + what);
  }

  // One cycle: low phase with this cycle's inputs, the rising edge, the high phase with a change
  // of test_en that the latch must hold off, the falling edge; then the model steps. Every
  // disagreement of the cycle is reported together.
  void step() {
    apply_inputs();
    if (dut_->gclk) fail("gclk high while clk is low");
    std::string mismatch;
    if (model_valid_) mismatch = compare();
    // A reset cycle has gate_en high whatever the state, so it is known even before the first
    // reset has made the model's state known.
    const bool known = model_valid_ || !in.rst_n;
    if (!model_valid_ && !in.rst_n && !dut_->gate_en)
      mismatch += "; gate_en low in a reset cycle, the model has it high";
    if (!in.rst_n && model_valid_ && !model_.enable_reg) gated_resets_++;
    // Before the first reset the state is random: the gate is checked against the design's own
    // gate_en; afterwards, and in every reset cycle, against the model's.
    const bool expect = known ? model_.pulse(in) : (dut_->gate_en || in.test_en);
    dut_->clk = 1;
    dut_->eval();
    const bool high = dut_->gclk;
    if (high != expect)
      mismatch += std::string("; gclk ") + (high ? "pulsed" : "stayed low") +
                  " in the high phase, the model " + (expect ? "has a pulse" : "has none");
    dut_->test_en = !in.test_en;
    dut_->eval();
    if (dut_->gclk != high) fail("gclk moved in the high phase when test_en changed");
    dut_->test_en = in.test_en;
    dut_->eval();
    if (dut_->gclk != high) fail("gclk moved in the high phase when test_en changed back");
    if (high) pulses_++;
    if (high && model_valid_ && model_.mode == kModeDiv) div_pulses_++;
    // The domain register samples rst_n on the edges the model lets through.
    if (expect && !in.rst_n) {
      domain_expect_ = 0;
      domain_known_ = true;
    } else if (expect && domain_known_) {
      domain_expect_ = (domain_expect_ + 1) & kDomainMask;
    }
    if (domain_known_ && dut_->domain_count != domain_expect_)
      mismatch += "; domain register " + std::to_string(dut_->domain_count) +
                  " after the edge, model " + std::to_string(domain_expect_);
    dut_->clk = 0;
    dut_->eval();
    if (dut_->gclk) fail("gclk high after the falling edge");
    context_->timeInc(1);
    if (!mismatch.empty()) fail(mismatch.substr(2));
    if (asserts_on_ && context_->errorCount() > 0)
      fail("an assertion of the bound checker failed (its message is above)");
    if (!in.rst_n) {
      model_.reset();
      model_valid_ = true;
    } else if (model_valid_) {
      model_.step(in);
    }
    cycle_++;
    if (cycle_ >= budget_) fail("watchdog: cycle budget of the test used up");
  }

  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles; count++) step();
  }
  template <typename Pred>
  uint64_t run_until(Pred done, uint64_t max_cycles, const std::string& what) {
    uint64_t count = 0;
    for (; !done(); count++) {
      if (count >= max_cycles) fail("watchdog: timed out waiting for " + what);
      step();
    }
    return count;
  }
  void quiet() {
    in.activity = 0;
    in.wake = 0;
    in.force_on = false;
  }
  void reset(unsigned cycles) {
    in.rst_n = false;
    run(cycles);
    in.rst_n = true;
  }
  // Reset from the random initial state, then the reset state of the page.
  void begin() {
    quiet();
    in.idle_off = false;
    in.test_en = false;
    reset(2);
    check_reset_state();
  }
  // Read in the first cycle after the release, rst_n high at the pins: gate_en is then the
  // enable register that reset set, not the reset term.
  void check_reset_state() {
    apply_inputs();
    require(dut_->mode == kModeRun && dut_->gate_en && dut_->wake_pending == 0 && dut_->running &&
                !dut_->cg_en,
            "reset state: RUN, gate_en high, nothing pending");
    require(dut_phase() == 0 && dut_idle() == 0, "reset state: phase and idle count 0");
  }
  // To a mode by the shortest way: force_on back to RUN first where needed, then quiet.
  uint64_t to_mode(unsigned mode, bool idle_off) {
    if (model_.mode != mode && model_.mode != kModeRun) {
      quiet();
      in.force_on = true;
      run_until([&] { return model_.mode == kModeRun; }, 2 * kDiv + 2, "RUN on force_on");
    }
    quiet();
    in.idle_off = idle_off;
    return run_until([&] { return model_.mode == mode; }, 4 * kIdle + 4 * kDiv + 8,
                     std::string("mode ") + cg_mode_name(mode));
  }
  void to_phase(unsigned phase) {
    run_until([&] { return model_.mode == kModeDiv && model_.phase == phase; }, kDiv + 1,
              "DIV phase " + std::to_string(phase));
  }
  // Cycles until the design is in RUN.
  uint64_t cycles_to_run() {
    return run_until([&] { return dut_->mode == kModeRun; }, 2 * kDiv + 4, "RUN");
  }

  unsigned dut_phase() const {
#if TB_DIV > 1
    return dut_->rootp->zdma_cg_ctl_domain__DOT__u_zdma_cg_ctl__DOT__g_phase__DOT__phase_reg;
#else
    return 0;
#endif
  }
  unsigned dut_idle() const {
#if TB_IDLE_CYC > 1
    return dut_->rootp->zdma_cg_ctl_domain__DOT__u_zdma_cg_ctl__DOT__g_idle__DOT__idle_cnt_reg;
#else
    return 0;
#endif
  }
  // Fault injection: the unused mode code, with the bound checker off around it, since the
  // checker asserts the code never occurs.
  void force_mode_code(unsigned code) {
    dut_->rootp->zdma_cg_ctl_domain__DOT__u_zdma_cg_ctl__DOT__mode_reg = code;
    model_.mode = code;
  }
  void set_asserts(bool on) {
    asserts_on_ = on;
    context_->assertOn(on);
  }
  void print_summary(const std::string& name) const {
    std::printf("%s: %llu cycles, %llu gclk pulses (%llu in DIV), each against the model; %llu "
                "reset cycles with the enable register low\n",
                name.c_str(), static_cast<unsigned long long>(cycle_),
                static_cast<unsigned long long>(pulses_),
                static_cast<unsigned long long>(div_pulses_),
                static_cast<unsigned long long>(gated_resets_));
  }
  uint64_t div_pulses() const { return div_pulses_; }

 private:
  // This cycle's inputs at the pins, in the low phase of clk.
  void apply_inputs() {
    dut_->rst_n = in.rst_n;
    dut_->activity = in.activity & kActMask;
    dut_->wake = in.wake & kWakeMask;
    dut_->force_on = in.force_on;
    dut_->idle_off = in.idle_off;
    dut_->test_en = in.test_en;
    dut_->clk = 0;
    dut_->eval();
  }
  // The design's outputs and counters against the model in this cycle; empty when they agree.
  std::string compare() const {
    const bool gate_en = model_.gate_en(in);
    const bool same_mode = dut_->mode == model_.mode;
    const bool same = same_mode && dut_->gate_en == gate_en && dut_->running == model_.running() &&
                      dut_->cg_en == model_.cg_en() && dut_->wake_pending == model_.pending;
    std::string text;
    if (!same) {
      char line[200];
      std::snprintf(line, sizeof line,
                    "; design mode %s gate_en %d running %d cg_en %d pending 0x%x; model mode %s "
                    "gate_en %d pending 0x%x%s",
                    cg_mode_name(dut_->mode), dut_->gate_en, dut_->running, dut_->cg_en,
                    dut_->wake_pending, cg_mode_name(model_.mode), gate_en, model_.pending,
                    in.rst_n ? "" : " (reset cycle)");
      text += line;
    }
    // The phase runs in DIV and the idle count in RUN; elsewhere the page fixes neither.
    if (model_.mode == kModeDiv && dut_phase() != model_.phase)
      text += "; DIV phase " + std::to_string(dut_phase()) + ", model " +
              std::to_string(model_.phase);
    if (model_.mode == kModeRun && dut_idle() != model_.idle)
      text += "; idle count " + std::to_string(dut_idle()) + ", model " +
              std::to_string(model_.idle);
    return text;
  }

  VerilatedContext* context_;
  std::mt19937_64 rng_;
  Vzdma_cg_ctl_domain* dut_;
  CgModel model_;
  bool model_valid_ = false;
  bool domain_known_ = false;
  unsigned domain_expect_ = 0;
  uint64_t gated_resets_ = 0;
  bool asserts_on_ = true;
  uint64_t cycle_ = 0;
  uint64_t budget_ = 2000000;
  uint64_t pulses_ = 0;
  uint64_t div_pulses_ = 0;
};

uint32_t one_bit(CgBench& bench, unsigned width) { return 1u << bench.random(width); }

// Every mode and transition with each reason to leave DIV and OFF, and the pulses of DIV.
void test_modes(CgBench& bench) {
  bench.begin();
  const uint64_t to_div = bench.to_mode(kModeDiv, false);
  bench.require(to_div == kIdle, "first step down after IDLE_CYC cycles, took " +
                                     std::to_string(to_div));
  // Pulses: one per period, in phase 0.
  const uint64_t before = bench.pulses();
  bench.run(5 * kDiv);
  bench.require(bench.pulses() - before == 5, "five DIV periods give five pulses, gave " +
                                                  std::to_string(bench.pulses() - before));
  const char* const kReasons[] = {"activity", "force_on", "wake"};
  for (unsigned reason = 0; reason < 3; reason++) {
    bench.to_mode(kModeDiv, false);
    bench.to_phase(kDiv - 1);
    if (reason == 0) bench.in.activity = one_bit(bench, kNact);
    if (reason == 1) bench.in.force_on = true;
    if (reason == 2) bench.in.wake = one_bit(bench, kNwake);
    bench.step();
    bench.quiet();
    bench.require(bench.dut_mode() == kModeRun,
                  std::string("DIV left to RUN on ") + kReasons[reason] + " at the period end");
    bench.to_mode(kModeOff, true);
    const uint64_t off_start = bench.pulses();
    bench.run(3 * kDiv + 5);
    bench.require(bench.pulses() == off_start, "no pulse in OFF");
    if (reason == 0) bench.in.activity = one_bit(bench, kNact);
    if (reason == 1) bench.in.force_on = true;
    if (reason == 2) bench.in.wake = one_bit(bench, kNwake);
    bench.step();
    bench.quiet();
    bench.require(bench.dut_mode() == kModeRun,
                  std::string("OFF left to RUN in the next cycle on ") + kReasons[reason]);
  }
  // OFF is never entered from DIV: idle_off rising in DIV leaves the mode alone.
  bench.to_mode(kModeDiv, false);
  bench.in.idle_off = true;
  bench.run(4 * kDiv + 3);
  bench.require(bench.dut_mode() == kModeDiv, "DIV stays DIV when idle_off rises");
}

// A wake in each phase of the period, from OFF and from RUN: the page's latency table.
void test_wake_phase(CgBench& bench) {
  bench.begin();
  for (unsigned round = 0; round < 2; round++) {
    for (unsigned phase = 0; phase < kDiv; phase++) {
      bench.to_mode(kModeDiv, false);
      bench.run(bench.random(2) * kDiv);
      bench.to_phase(phase);
      const uint32_t bit = one_bit(bench, kNwake);
      bench.in.wake = bit;
      bench.step();
      bench.in.wake = 0;
      const uint64_t latency = 1 + bench.cycles_to_run();
      std::printf("wake in DIV phase %u: RUN after %llu cycles (table %u, L_WAKE %u)\n", phase,
                  static_cast<unsigned long long>(latency), kDiv - phase, bench.model().l_wake());
      bench.require(latency == kDiv - phase, "wake latency from DIV phase " + std::to_string(phase));
      bench.require(latency <= bench.model().l_wake(), "wake latency within L_WAKE");
    }
    bench.to_mode(kModeOff, true);
    bench.in.wake = one_bit(bench, kNwake);
    bench.step();
    bench.in.wake = 0;
    bench.require(bench.dut_mode() == kModeRun, "wake latency from OFF is 1");
    // From RUN: 0 cycles, and the domain stays running.
    bench.quiet();
    bench.run(bench.random(kIdle));
    bench.in.wake = kWakeMask;
    bench.step();
    bench.in.wake = 0;
    bench.require(bench.dut_mode() == kModeRun, "a wake in RUN keeps RUN");
  }
  // A wake held as a level over a whole DIV period.
  bench.to_mode(kModeDiv, false);
  bench.in.wake = one_bit(bench, kNwake);
  const uint64_t latency = bench.cycles_to_run();
  bench.in.wake = 0;
  bench.require(latency <= bench.model().l_wake(), "a level wake within L_WAKE");
}

// A wake during the idle countdown restarts it: the wake cycle and the cycle it is pending are
// not quiet, so the step down follows IDLE_CYC quiet cycles after them.
void test_wake_idle(CgBench& bench) {
  bench.begin();
  for (unsigned round = 0; round < 6; round++) {
    bench.to_mode(kModeRun, false);
    bench.quiet();
    const unsigned quiet = kIdle > 1 ? 1 + static_cast<unsigned>(bench.random(kIdle - 1)) : 0;
    bench.run(quiet);
    bench.require(bench.dut_mode() == kModeRun, "still RUN during the countdown");
    bench.in.wake = one_bit(bench, kNwake);
    bench.step();
    bench.in.wake = 0;
    const uint64_t wake_cycle = bench.cycle() - 1;
    const uint64_t took = bench.run_until([&] { return bench.dut_mode() == kModeDiv; },
                                          kIdle + 8, "the step down after the wake");
    const uint64_t first_div = bench.cycle();
    bench.require(first_div == wake_cycle + 2 + kIdle,
                  "step down IDLE_CYC quiet cycles after the wake and its pending cycle (" +
                      std::to_string(took) + " cycles)");
  }
}

// force_on holds RUN; in DIV it is read at the period end; in OFF at once.
void test_force_on(CgBench& bench) {
  bench.begin();
  bench.in.force_on = true;
  bench.run(3 * kIdle + 5);
  bench.require(bench.dut_mode() == kModeRun, "force_on: no step down");
  bench.in.force_on = false;
  const uint64_t took = bench.to_mode(kModeDiv, false);
  bench.require(took == kIdle, "step down IDLE_CYC cycles after force_on falls");
  if (kDiv > 1) {
    for (unsigned phase = 0; phase + 1 < kDiv; phase++) {
      bench.to_phase(phase);
      bench.in.force_on = true;
      bench.step();
      bench.in.force_on = false;
      bench.require(bench.dut_mode() == kModeDiv, "a force_on pulse before the period end");
    }
    bench.to_phase(kDiv - 1);
    bench.step();
    bench.require(bench.dut_mode() == kModeDiv, "DIV held after a short force_on");
  }
  bench.run(bench.random(kDiv));
  bench.in.force_on = true;
  bench.require(bench.cycles_to_run() <= kDiv, "force_on held in DIV: RUN within a period");
  bench.in.force_on = false;
  bench.to_mode(kModeOff, true);
  bench.in.force_on = true;
  bench.step();
  bench.require(bench.dut_mode() == kModeRun, "force_on in OFF: RUN in the next cycle");
  bench.in.force_on = false;
}

// idle_off both ways, and only its value in the step-down cycle counts.
void test_idle_off(CgBench& bench) {
  bench.begin();
  for (unsigned round = 0; round < 8; round++) {
    const bool want_off = (round & 1) != 0;
    bench.to_mode(kModeRun, false);
    bench.quiet();
    bench.in.idle_off = !want_off;
    bench.run_until(
        [&] {
          return bench.model().mode == kModeRun && bench.model().pending == 0 &&
                 bench.model().idle + 1 == kIdle;
        },
        kIdle + 4, "the last quiet cycle of the countdown");
    bench.in.idle_off = want_off;
    bench.step();
    bench.in.idle_off = !want_off;
    bench.require(bench.dut_mode() == (want_off ? kModeOff : kModeDiv),
                  std::string("step down to ") + (want_off ? "OFF" : "DIV") +
                      " as idle_off says in the step-down cycle");
    bench.run(2 * kDiv + 2);
    bench.require(bench.dut_mode() == (want_off ? kModeOff : kModeDiv),
                  "the mode stays while idle_off changes");
    bench.in.activity = one_bit(bench, kNact);
    bench.cycles_to_run();
    bench.quiet();
  }
}

// Activity in DIV (read at the period end, a short pulse not held) and in OFF (every cycle).
void test_activity(CgBench& bench) {
  bench.begin();
  for (unsigned bit = 0; bit < kNact; bit++) {
    bench.to_mode(kModeDiv, false);
    if (kDiv > 1) {
      bench.to_phase(0);
      bench.in.activity = 1u << bit;
      bench.run(kDiv - 1);
      bench.in.activity = 0;
      bench.step();
      bench.require(bench.dut_mode() == kModeDiv, "activity before the period end is not held");
    }
    bench.to_phase(kDiv - 1);
    bench.in.activity = 1u << bit;
    bench.step();
    bench.in.activity = 0;
    bench.require(bench.dut_mode() == kModeRun, "activity at the period end: RUN");
    bench.to_mode(kModeOff, true);
    bench.in.activity = 1u << bit;
    bench.step();
    bench.require(bench.dut_mode() == kModeRun, "activity in OFF: RUN in the next cycle");
    bench.run(kIdle + 3);
    bench.require(bench.dut_mode() == kModeRun, "activity held: no step down");
    bench.quiet();
  }
}

// test_en: gclk every cycle in every mode; the mode machine and the wake hold as without it.
void test_test_en(CgBench& bench) {
  bench.begin();
  for (unsigned round = 0; round < 4; round++) {
    const bool off = (round & 1) != 0;
    bench.to_mode(off ? kModeOff : kModeDiv, off);
    bench.in.test_en = true;
    const uint64_t before = bench.pulses();
    const uint64_t span = 4 * kDiv + 5;
    bench.run(span);
    bench.require(bench.pulses() - before == span, "test_en: a pulse every cycle");
    bench.require(bench.dut_mode() == (off ? kModeOff : kModeDiv), "test_en leaves the mode alone");
    if (!off && kDiv > 1) {
      // A wake in phase 0 is pending through the forced pulses until the period ends.
      bench.to_phase(0);
      bench.in.wake = one_bit(bench, kNwake);
      bench.step();
      bench.in.wake = 0;
      bench.require(bench.model().pending != 0, "wake pending");
      bench.cycles_to_run();
    }
    bench.in.test_en = false;
  }
  // test_en switching at random while the controller runs through its modes.
  for (unsigned count = 0; count < 3000; count++) {
    bench.in.test_en = bench.chance(0.3);
    bench.in.activity = bench.chance(0.02) ? one_bit(bench, kNact) : 0;
    bench.in.wake = bench.chance(0.03) ? one_bit(bench, kNwake) : 0;
    bench.in.idle_off = bench.chance(0.5);
    bench.step();
  }
}

// Reset in each mode, mid-period and with wakes pending.
void test_reset_op(CgBench& bench) {
  bench.begin();
  for (unsigned round = 0; round < 12; round++) {
    const unsigned mode = round % 3;
    if (mode == kModeRun) {
      bench.quiet();
      bench.run(bench.random(kIdle));
    } else {
      bench.to_mode(mode, mode == kModeOff);
    }
    bench.in.wake = static_cast<uint32_t>(bench.random(kWakeMask + 1));
    bench.in.activity = static_cast<uint32_t>(bench.random(kActMask + 1));
    bench.run(bench.random(kDiv + 2));
    bench.reset(1 + static_cast<unsigned>(bench.random(3)));
    bench.quiet();
    bench.check_reset_state();
    const uint64_t took = bench.to_mode(kModeDiv, false);
    bench.require(took == kIdle, "IDLE_CYC cycles after a reset before the step down");
  }
}

// Resets of one and two cycles in RUN, OFF and each DIV phase, the domain register checked at its
// reset value: 0 after the edge that samples rst_n low, 1 one cycle after the release, in RUN. A
// one-cycle reset in OFF or in a DIV cycle without a pulse reaches the domain only if gate_en is
// high in the reset cycle itself; RUN, the DIV pulse and two-cycle resets are the contrast.
void test_domain_reset(CgBench& bench) {
  bench.begin();
  struct ResetCase {
    unsigned mode;
    unsigned phase;
    unsigned length;
  };
  std::vector<ResetCase> cases;
  for (unsigned length = 1; length <= 2; length++) {
    cases.push_back({kModeRun, 0, length});
    cases.push_back({kModeOff, 0, length});
    for (unsigned phase = 0; phase < kDiv; phase++) cases.push_back({kModeDiv, phase, length});
  }
  const unsigned kRounds = 3;
  uint64_t gated = 0;
  for (unsigned round = 0; round < kRounds; round++) {
    for (const ResetCase& rc : cases) {
      const std::string where = std::string(rc.length == 1 ? "one" : "two") + "-cycle reset in " +
                                cg_mode_name(rc.mode) +
                                (rc.mode == kModeDiv ? " phase " + std::to_string(rc.phase) : "");
      if (rc.mode == kModeRun) {
        bench.to_mode(kModeRun, false);
        // Busy for a few cycles: RUN held, the domain register counting.
        bench.in.activity = one_bit(bench, kNact);
        bench.run(1 + bench.random(4));
        bench.quiet();
      } else if (rc.mode == kModeOff) {
        bench.to_mode(kModeOff, true);
        bench.run(bench.random(3));
      } else {
        bench.to_mode(kModeDiv, false);
        bench.run(bench.random(2) * kDiv);
        bench.to_phase(rc.phase);
      }
      bench.require(bench.model().mode == rc.mode &&
                        (rc.mode != kModeDiv || bench.model().phase == rc.phase),
                    where + ": arranged");
      bench.require(bench.domain_known() && bench.domain_expect() != 0,
                    where + ": the domain register has counted away from its reset value");
      // The enable register is low in OFF and in DIV after phase 0: the cases the reset term
      // of gate_en is for.
      if (!bench.model().enable_reg) gated++;
      // The reset cycle carries a wake and activity, which reset overrides.
      bench.in.wake = static_cast<uint32_t>(bench.random(kWakeMask + 1));
      bench.in.activity = static_cast<uint32_t>(bench.random(kActMask + 1));
      bench.in.rst_n = false;
      for (unsigned count = 0; count < rc.length; count++) {
        bench.step();
        bench.require(bench.domain_expect() == 0 && bench.dut_domain() == 0,
                      where + ": domain register " + std::to_string(bench.dut_domain()) +
                          " after the edge that samples rst_n low, reset value 0");
      }
      // The release cycle is in RUN, a pulse: the domain counts its first cycle out of reset.
      bench.in.rst_n = true;
      bench.quiet();
      bench.check_reset_state();
      bench.step();
      bench.require(bench.domain_expect() == 1 && bench.dut_domain() == 1,
                    where + ": domain register " + std::to_string(bench.dut_domain()) +
                        " one cycle after the release, 1 expected");
    }
  }
  // Every OFF case and every DIV case after phase 0, both lengths, in every round.
  const uint64_t want = uint64_t{kRounds} * 2 * (1 + (kDiv - 1));
  bench.require(gated == want, "resets with the enable register low: " + std::to_string(gated) +
                                   " of " + std::to_string(want));
}

// The unused mode code goes to RUN with the clock running.
void test_fault_code(CgBench& bench) {
  bench.begin();
  for (unsigned round = 0; round < 3; round++) {
    bench.to_mode(round == 1 ? kModeOff : kModeDiv, round == 1);
    bench.set_asserts(false);
    bench.force_mode_code(3);
    bench.step();
    bench.require(bench.dut_mode() == kModeRun && bench.model().enable_reg, "code 3 goes to RUN");
    bench.step();
    bench.step();
    bench.set_asserts(true);
  }
}

// Seeded random stimulus; every mode, transition and wake phase must be met.
void test_random(CgBench& bench, uint64_t cycles) {
  bench.begin();
  uint64_t visits[3] = {};
  uint64_t moves[3][3] = {};
  std::vector<uint64_t> phase_wakes(kDiv, 0);
  unsigned prev = kModeRun;
  double busy_level = 0.05;
  for (uint64_t count = 0; count < cycles; count++) {
    if (bench.chance(0.002)) busy_level = bench.chance(0.5) ? 0.0 : bench.chance(0.5) ? 0.02 : 0.3;
    bench.in.activity = bench.chance(busy_level) ? static_cast<uint32_t>(bench.random(kActMask + 1)) : 0;
    bench.in.wake = bench.chance(busy_level) ? static_cast<uint32_t>(bench.random(kWakeMask + 1)) : 0;
    bench.in.force_on = bench.chance(busy_level / 4);
    if (bench.chance(0.05)) bench.in.idle_off = bench.chance(0.5);
    bench.in.test_en = bench.chance(0.01) ? !bench.in.test_en : bench.in.test_en;
    bench.in.rst_n = !bench.chance(0.0005);
    const CgModel& model = bench.model();
    if (model.mode == kModeDiv && bench.in.wake != 0 && bench.in.rst_n) phase_wakes[model.phase]++;
    bench.step();
    const unsigned now = bench.dut_mode();
    visits[now]++;
    moves[prev][now]++;
    prev = now;
  }
  bench.in.rst_n = true;
  std::printf("visits RUN %llu DIV %llu OFF %llu; RUN->DIV %llu RUN->OFF %llu DIV->RUN %llu "
              "OFF->RUN %llu\n",
              static_cast<unsigned long long>(visits[0]), static_cast<unsigned long long>(visits[1]),
              static_cast<unsigned long long>(visits[2]), static_cast<unsigned long long>(moves[0][1]),
              static_cast<unsigned long long>(moves[0][2]), static_cast<unsigned long long>(moves[1][0]),
              static_cast<unsigned long long>(moves[2][0]));
  bench.require(moves[0][1] && moves[0][2] && moves[1][0] && moves[2][0],
                "every transition met in the random run");
  for (unsigned phase = 0; phase < kDiv; phase++)
    bench.require(phase_wakes[phase] > 0, "a wake in DIV phase " + std::to_string(phase));
  // The domain register is checked after every edge; at least one reset must have needed the
  // reset term of gate_en.
  bench.require(bench.gated_resets() > 0,
                "a reset in a cycle with the enable register low (OFF or a DIV gap) met");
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
    std::printf("arguments: test name [cycles]\n");
    return 2;
  }
  const std::string& test = words[0];
  const std::string& name = words[1];
  const uint64_t cycles = words.size() > 2 ? std::strtoull(words[2].c_str(), nullptr, 0) : 100000;
  CgBench bench(&context, 0x9e3779b97f4a7c15ULL ^ static_cast<uint64_t>(context.randSeed()));
  std::printf("%s: DIV %u IDLE_CYC %u NACT %u NWAKE %u, seed %d\n", name.c_str(), kDiv, kIdle, kNact,
              kNwake, context.randSeed());
  try {
    if (test == "modes")
      test_modes(bench);
    else if (test == "wake_phase")
      test_wake_phase(bench);
    else if (test == "wake_idle")
      test_wake_idle(bench);
    else if (test == "force_on")
      test_force_on(bench);
    else if (test == "idle_off")
      test_idle_off(bench);
    else if (test == "activity")
      test_activity(bench);
    else if (test == "test_en")
      test_test_en(bench);
    else if (test == "reset_op")
      test_reset_op(bench);
    else if (test == "fault_code")
      test_fault_code(bench);
    else if (test == "domain_reset")
      test_domain_reset(bench);
    else if (test == "random")
      test_random(bench, cycles);
    else
      throw TestFailed("unknown test " + test);
    bench.quiet();
    bench.run(2 * kDiv + 4);
  } catch (const TestFailed& error) {
    std::printf("%s\nFAIL %s\n", error.what(), name.c_str());
    return 1;
  }
  bench.print_summary(name);
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
