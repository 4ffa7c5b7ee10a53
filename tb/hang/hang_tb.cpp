// Unit test of zdma_hang_mon: every cycle the pins are compared with the reference model, and the
// directed scenarios also check the timing the specification states (hang from c+HANG_CYC, the
// frozen state of c+HANG_CYC-1, release one cycle after hang_clear, re-arm HANG_CYC cycles later).
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "Vzdma_hang_mon.h"
#include "hang_model.h"
#include "port_bits.h"
#include "verilated.h"
#include "../coverage_dump.h"

static const unsigned kNreq = TB_NREQ;
static const unsigned kStateW = TB_STATE_W;
static const unsigned kHangCyc = TB_HANG_CYC;
static const unsigned kWords = (kStateW + 31) / 32;

class Bench {
 public:
  explicit Bench(uint64_t seed, int argc, char** argv)
      : context_(new VerilatedContext), rng_(seed), model_(kStateW, kHangCyc) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vzdma_hang_mon(context_.get()));
    state_.assign(kWords, 0);
    dut_->clk = 0;
    dut_->eval();
  }
  ~Bench() {
    dut_->final();
    zdma_write_coverage(context_.get());
  }

  // Inputs of the current cycle.
  bool rst_n = false;
  uint32_t waiting = 0;
  bool arb_idle = false;
  uint32_t pending = 0;
  bool hang_clear = false;

  uint64_t now() const { return cycle_; }
  bool hang() const { return dut_->hang; }
  StateWords frozen() const { return get_words(dut_->frozen_state, kWords); }
  const StateWords& state() const { return state_; }
  unsigned errors() const { return errors_; }

  uint64_t random(uint64_t bound) { return bound ? rng_() % bound : 0; }
  void new_state() {
    for (auto& word : state_) word = static_cast<uint32_t>(rng_());
    if (kStateW % 32) state_.back() &= (1u << (kStateW % 32)) - 1;
  }

  void set_cond(bool on) {
    // Any non-empty set of waiting requesters.
    waiting = on ? static_cast<uint32_t>(random((1u << kNreq) - 1)) + 1 : 0;
    arb_idle = true;
    pending = 0;
  }

  void check(bool ok, const char* what) {
    if (!ok) {
      if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what);
      ++errors_;
    }
  }

  // One cycle: drive this cycle's inputs, clock, then compare the new register values.
  void tick() {
    dut_->rst_n = rst_n;
    dut_->waiting = waiting;
    dut_->arb_idle = arb_idle;
    dut_->pending = pending;
    dut_->hang_clear = hang_clear;
    put_words(dut_->state_in, state_);
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    model_.step(rst_n, waiting, arb_idle, pending, state_, hang_clear);
    if (model_valid_ || !rst_n) {
      model_valid_ = true;
      check(hang() == model_.hang(), "hang differs from the reference model");
      check(frozen() == model_.frozen(), "frozen_state differs from the reference model");
    }
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void reset(unsigned cycles) {
    rst_n = false;
    for (unsigned index = 0; index < cycles; ++index) {
      new_state();
      tick();
    }
    rst_n = true;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vzdma_hang_mon> dut_;
  std::mt19937_64 rng_;
  HangModel model_;
  StateWords state_;
  uint64_t cycle_ = 0;
  bool model_valid_ = false;
  unsigned errors_ = 0;
};

// Holds the condition for `cycles` cycles from now with a new state each cycle and checks that
// hang stays low; returns the state of the last cycle.
static StateWords hold_cond_no_hang(Bench& bench, unsigned cycles) {
  StateWords last;
  for (unsigned index = 0; index < cycles; ++index) {
    bench.set_cond(true);
    bench.new_state();
    bench.check(!bench.hang(), "hang before HANG_CYC cycles of the condition");
    last = bench.state();
    bench.tick();
  }
  return last;
}

// Idle cycles without the condition: hang stays low and the pins follow the state.
static void idle_cycles(Bench& bench, unsigned cycles) {
  for (unsigned index = 0; index < cycles; ++index) {
    bench.set_cond(false);
    bench.new_state();
    const StateWords before = bench.state();
    bench.check(!bench.hang(), "hang without the condition");
    bench.tick();
    bench.check(bench.frozen() == before, "frozen_state does not follow the previous state");
  }
}

// Hang is high from now on: the frozen pins hold `expected` while the inputs change.
static void check_hung(Bench& bench, unsigned cycles, const StateWords& expected, bool keep_cond) {
  for (unsigned index = 0; index < cycles; ++index) {
    bench.set_cond(keep_cond);
    bench.new_state();
    bench.check(bench.hang(), "hang dropped without hang_clear");
    bench.check(bench.frozen() == expected,
                "frozen_state is not the state of the completing cycle");
    bench.tick();
  }
}

// A full run of the condition from now: hang low for HANG_CYC cycles, then high with the pins
// frozen on the last of them. Returns that state.
static StateWords run_to_hang(Bench& bench) {
  const StateWords completing = hold_cond_no_hang(bench, kHangCyc);
  bench.check(bench.hang(), "no hang HANG_CYC cycles after the condition began");
  bench.check(bench.frozen() == completing,
              "frozen_state is not the state of the completing cycle");
  return completing;
}

// Clears in the current cycle and checks the release in the next one.
static void clear_now(Bench& bench, bool keep_cond) {
  bench.set_cond(keep_cond);
  bench.new_state();
  bench.hang_clear = true;
  const StateWords at_clear = bench.state();
  bench.check(bench.hang(), "hang low when clearing");
  bench.tick();
  bench.hang_clear = false;
  bench.check(!bench.hang(), "hang still high the cycle after hang_clear");
  bench.check(bench.frozen() == at_clear, "frozen_state not released by hang_clear");
}

static void test_short(Bench& bench) {
  bench.reset(3);
  idle_cycles(bench, 2);
  for (unsigned length = 1; length < kHangCyc; ++length) {
    hold_cond_no_hang(bench, length);
    idle_cycles(bench, 1 + static_cast<unsigned>(bench.random(3)));
  }
  // Back to back runs of HANG_CYC-1 separated by one cycle without the condition.
  for (unsigned round = 0; round < 4; ++round) {
    hold_cond_no_hang(bench, kHangCyc - 1);
    idle_cycles(bench, 1);
  }
}

static void test_exact(Bench& bench) {
  bench.reset(2);
  for (unsigned round = 0; round < 3; ++round) {
    idle_cycles(bench, 3);
    const StateWords completing = run_to_hang(bench);
    // The condition ends at once; hang holds, with and without the condition.
    check_hung(bench, 2 * kHangCyc + 5, completing, false);
    check_hung(bench, 7, completing, true);
    clear_now(bench, false);
    idle_cycles(bench, kHangCyc + 4);
  }
}

// Runs shorter than HANG_CYC cut by each of the condition's terms and by a clear while hang is
// low; each cut restarts the count, so only a full run afterwards raises hang.
static void test_interrupted(Bench& bench) {
  bench.reset(2);
  for (unsigned cut = 0; cut < 5; ++cut) {
    const unsigned random_length = 1 + static_cast<unsigned>(bench.random(kHangCyc - 1));
    const unsigned lengths[] = {kHangCyc - 1, kHangCyc / 2, 1, random_length, kHangCyc - 1};
    for (unsigned length : lengths) {
      hold_cond_no_hang(bench, length);
      bench.set_cond(true);
      bench.new_state();
      if (cut == 0) bench.waiting = 0;
      if (cut == 1) bench.arb_idle = false;
      if (cut == 2) bench.pending = 1u << bench.random(kNreq);
      if (cut == 3) bench.hang_clear = true;
      if (cut == 4) bench.waiting = 0, bench.arb_idle = false, bench.pending = 1;
      bench.check(!bench.hang(), "hang before HANG_CYC cycles of the condition");
      bench.tick();
      bench.hang_clear = false;
    }
    run_to_hang(bench);
    clear_now(bench, false);
    idle_cycles(bench, 2);
  }
}

// The condition stays; each clear re-arms and hang comes back HANG_CYC cycles after the release.
static void test_rearm(Bench& bench) {
  bench.reset(2);
  idle_cycles(bench, 1);
  StateWords completing = run_to_hang(bench);
  const unsigned waits[] = {0, 1, 5, kHangCyc, 2};
  for (unsigned wait : waits) {
    check_hung(bench, wait, completing, true);
    clear_now(bench, true);
    completing = run_to_hang(bench);
  }
  // A clear held for several cycles: the count starts when it drops.
  for (unsigned held = 2; held < 5; ++held) {
    for (unsigned index = 0; index < held; ++index) {
      bench.set_cond(true);
      bench.new_state();
      bench.hang_clear = true;
      bench.tick();
      bench.check(!bench.hang(), "hang high while hang_clear is held");
    }
    bench.hang_clear = false;
    completing = run_to_hang(bench);
  }
}

// Reset in operation: mid-count, while hung, and held; the monitor restarts from zero.
static void test_reset(Bench& bench) {
  bench.reset(2);
  for (unsigned reset_len = 1; reset_len < 4; ++reset_len) {
    if (kHangCyc > 1) hold_cond_no_hang(bench, (kHangCyc + 1) / 2);
    bench.set_cond(true);
    bench.reset(reset_len);
    bench.check(!bench.hang(), "hang high after reset");
    bench.check(bench.frozen() == StateWords(kWords, 0), "frozen_state not cleared by reset");
    const StateWords completing = run_to_hang(bench);
    check_hung(bench, 3, completing, true);
    bench.set_cond(true);
    bench.reset(reset_len);
    bench.check(!bench.hang(), "hang high after a reset while hung");
    bench.check(bench.frozen() == StateWords(kWords, 0), "frozen_state not cleared by reset");
    run_to_hang(bench);
    bench.set_cond(true);
    bench.reset(1);
    idle_cycles(bench, 2);
  }
}

// Random inputs in bursts: the condition for random lengths around HANG_CYC, random cuts, clears
// and resets, all against the model. The events the scenarios need must each have happened.
static void test_random(Bench& bench, uint64_t cycles) {
  bench.reset(1 + static_cast<unsigned>(bench.random(3)));
  std::map<std::string, uint64_t> seen;
  bool was_hung = false;
  bool cleared = false;
  uint64_t run_left = 0;
  while (bench.now() < cycles) {
    if (run_left == 0) {
      run_left = 1 + bench.random(2 * kHangCyc + 4);
      const bool on = bench.random(3) != 0;
      bench.set_cond(on);
      if (!on && bench.random(2)) {
        bench.waiting = static_cast<uint32_t>(bench.random(1u << kNreq));
        bench.arb_idle = bench.random(2);
        bench.pending = static_cast<uint32_t>(bench.random(1u << kNreq));
      }
    }
    --run_left;
    bench.new_state();
    bench.hang_clear = bench.random(bench.hang() ? 8 : 4 * kHangCyc) == 0;
    bench.rst_n = bench.random(bench.hang() ? 500 : 20000) != 0;
    const bool cond = HangModel::condition(bench.waiting, bench.arb_idle, bench.pending);
    if (bench.hang() && !was_hung) ++seen[cleared ? "re-armed hang" : "first hang"];
    if (bench.hang() && bench.hang_clear)
      ++seen[cond ? "clear while the condition holds" : "clear"];
    if (bench.hang() && bench.hang_clear) cleared = true;
    if (bench.hang() && !bench.rst_n) ++seen["reset while hung"];
    if (!bench.rst_n) cleared = false;
    was_hung = bench.hang();
    bench.tick();
  }
  const char* needed[] = {"first hang", "re-armed hang", "clear", "clear while the condition holds",
                          "reset while hung"};
  for (const char* event : needed) {
    std::printf("  %-32s %llu\n", event, (unsigned long long)seen[event]);
    bench.check(seen[event] > 0, "a needed event never happened in the random run");
  }
}

int main(int argc, char** argv) {
  std::string scenario;
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg[0] == '+') continue;
    if (scenario.empty()) {
      scenario = arg;
    } else {
      seed = std::strtoull(arg.c_str(), nullptr, 10);
    }
  }
  std::string name = "hang_" + scenario + "_h" + std::to_string(kHangCyc);
  if (scenario == "random") name += "_s" + std::to_string(seed);
  const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"short", test_short},
      {"exact", test_exact},
      {"interrupted", test_interrupted},
      {"rearm", test_rearm},
      {"reset", test_reset},
      {"random", [](Bench& bench) { test_random(bench, 200000); }},
  };
  auto test = tests.find(scenario);
  if (test == tests.end()) {
    std::printf("FAIL unknown scenario '%s'\n", scenario.c_str());
    return 2;
  }
  Bench bench(seed, argc, argv);
  std::printf("%s: NREQ %u STATE_W %u HANG_CYC %u, stimulus seed %llu\n", name.c_str(), kNreq,
              kStateW, kHangCyc, (unsigned long long)seed);
  test->second(bench);
  std::printf("%llu cycles, %u errors\n", (unsigned long long)bench.now(), bench.errors());
  if (bench.errors() != 0) {
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
