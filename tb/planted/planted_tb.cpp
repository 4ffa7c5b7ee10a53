// Top-level hang test at the defaults. An abort lands on channel 0 in a cycle the arbiter's step
// enable is low while the requester waits unsampled. With the planted requester (WAIT ignores
// abort) hang must rise HANG_CYC cycles after the condition began, freeze the state of the
// completing cycle with its divider phase and step enable, release on hang_clear and re-arm; on
// the product top it must never rise.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "../hang/hang_model.h"
#include "../hang/port_bits.h"
#include "../top/ahb_slave.h"
#include "Vzdma_top.h"
#include "verilated.h"
#include "../coverage_dump.h"

static const unsigned kNreq = 4;
static const unsigned kGateDiv = 2;
static const unsigned kHangCyc = 64;
static const unsigned kCountW = 16;
static const unsigned kStateW = 9 * kNreq + 14;
static const unsigned kWords = (kStateW + 31) / 32;
static const unsigned kArbBase = 8 * kNreq;
static const unsigned kHsIdle = 0, kHsReq = 1, kHsWait = 2, kHsOwn = 3;
static const unsigned kArbIdle = 0, kArbSample = 1;
static const unsigned kStatusOk = 1, kStatusAborted = 3;

// The frozen_state bit map of the specification (The hang monitor, "Frozen pins in zdma_top").
struct PinState {
  unsigned hs[kNreq], ctl[kNreq], mst[kNreq];
  unsigned arb, winner, pointer, pending, phase, step_en;
  explicit PinState(const StateWords& words) {
    for (unsigned chan = 0; chan < kNreq; ++chan) {
      hs[chan] = word_field(words, 8 * chan, 2);
      ctl[chan] = word_field(words, 8 * chan + 2, 3);
      mst[chan] = word_field(words, 8 * chan + 5, 3);
    }
    arb = word_field(words, kArbBase, 2);
    winner = word_field(words, kArbBase + 2, 4);
    pointer = word_field(words, kArbBase + 6, 4);
    pending = word_field(words, kArbBase + 10, kNreq);
    phase = word_field(words, kArbBase + 10 + kNreq, 3);
    step_en = word_field(words, kArbBase + 13 + kNreq, 1);
  }
  uint32_t waiting() const {
    uint32_t bits = 0;
    for (unsigned chan = 0; chan < kNreq; ++chan) bits |= (hs[chan] == kHsWait ? 1u : 0u) << chan;
    return bits;
  }
  bool cond() const { return HangModel::condition(waiting(), arb == kArbIdle, pending); }
};

class TopBench {
 public:
  TopBench(int argc, char** argv)
      : context_(new VerilatedContext), slave_(32, 7), model_(kStateW, kHangCyc) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vzdma_top(context_.get()));
    src_.assign(kNreq, 0);
    dst_.assign(kNreq, 0);
    count_.assign(kNreq, 0);
    dut_->clk = 0;
    dut_->eval();
  }
  ~TopBench() {
    dut_->final();
    zdma_write_coverage(context_.get());
  }

  // Inputs of the current cycle; start, abort and hang_clear are pulses, cleared after each cycle.
  bool rst_n = false;
  uint32_t start = 0;
  uint32_t abort = 0;
  bool hang_clear = false;

  uint64_t now() const { return cycle_; }
  bool hang() const { return dut_->hang; }
  StateWords pins() const { return get_words(dut_->frozen_state, kWords); }
  bool done(unsigned chan) const { return (dut_->done >> chan) & 1u; }
  bool error(unsigned chan) const { return (dut_->error >> chan) & 1u; }
  bool busy(unsigned chan) const { return (dut_->busy >> chan) & 1u; }
  unsigned status(unsigned chan) const { return (dut_->status >> (3 * chan)) & 7u; }
  // Step enable of the current cycle, from the phase rule of the specification.
  bool step_en() const { return phase_ == 0; }
  // Divider phase of a past cycle by the same rule (cg_en is held high).
  unsigned phase_of(uint64_t cycle) const { return cycle < phases_.size() ? phases_[cycle] : 99; }
  unsigned errors() const { return errors_; }
  zdma_tb::AhbSlave& slave() { return slave_; }
  // The live state of the previous cycle and the condition in it, if the pins showed it.
  bool prev_observable() const { return prev_observable_; }
  const StateWords& prev_state() const { return prev_state_; }
  const std::vector<uint64_t>& hang_rises() const { return hang_rises_; }
  const std::vector<uint64_t>& cond_starts() const { return cond_starts_; }

  void program(unsigned chan, uint32_t src, uint32_t dst, unsigned count) {
    src_[chan] = src;
    dst_[chan] = dst;
    count_[chan] = count;
  }

  void check(bool ok, const std::string& what) {
    if (!ok) {
      if (errors_ < 30)
        std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
      ++errors_;
    }
  }

  void tick() {
    dut_->rst_n = rst_n;
    dut_->cg_en = 1;
    dut_->start = start;
    dut_->__SYM__abort = abort;  // Verilator renames the port: "abort" is a C library name
    dut_->hang_clear = hang_clear;
    put_words(dut_->src_addr, src_);
    put_words(dut_->dst_addr, dst_);
    uint64_t counts = 0;
    for (unsigned chan = 0; chan < kNreq; ++chan)
      counts |= static_cast<uint64_t>(count_[chan]) << (kCountW * chan);
    dut_->word_count = counts;
    const zdma_tb::AhbSlaveSignals resp = slave_.drive(!rst_n);
    dut_->m_hready = resp.hready;
    dut_->m_hresp = resp.hresp;
    dut_->m_hrdata = static_cast<uint32_t>(resp.hrdata);
    dut_->eval();
    zdma_tb::AhbMasterSignals bus;
    bus.haddr = dut_->m_haddr;
    bus.htrans = dut_->m_htrans;
    bus.hburst = dut_->m_hburst;
    bus.hsize = dut_->m_hsize;
    bus.hwrite = dut_->m_hwrite;
    bus.hprot = dut_->m_hprot;
    bus.hwdata = dut_->m_hwdata;
    bus.hmaster = dut_->m_hmaster;
    slave_.observe(cycle_, bus, !rst_n);
    const bool hang_before = dut_->hang;
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    phases_.push_back(static_cast<uint8_t>(phase_));
    step_model(hang_before);
    phase_ = !rst_n ? 0 : (phase_ + 1) % kGateDiv;
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    start = 0;
    abort = 0;
    hang_clear = false;
  }

 private:
  // The monitor's model, one cycle late: the pins of the new cycle show the live state of the
  // cycle just clocked unless the monitor was already hung in it, and then the model needs none.
  void step_model(bool hang_before) {
    const StateWords now_pins = pins();
    const bool observable = !rst_n || !(model_.hang() && !hang_clear);
    const PinState state(now_pins);
    const bool cond = observable && rst_n && state.cond();
    if (model_valid_ && observable && prev_observable_) {
      const PinState before(prev_state_);
      // The arbiter leaves IDLE only in an enabled cycle: checks the phase rule used here.
      if (before.arb == kArbIdle && state.arb == kArbSample)
        check(prev_step_en_, "arbiter sampled in a cycle the phase rule says is not enabled");
    }
    // The live pins carry the divider phase and step enable of the cycle just clocked.
    if (model_valid_ && observable && rst_n)
      check(state.phase == phase_ && state.step_en == (phase_ == 0 ? 1u : 0u),
            "divider phase or step enable on the pins differs from the phase rule");
    if (cond && !prev_cond_) cond_starts_.push_back(cycle_);
    model_.step(rst_n, state.waiting(), state.arb == kArbIdle, state.pending,
                observable ? now_pins : StateWords(kWords, 0), hang_clear);
    if (!rst_n) model_valid_ = true;
    if (model_valid_) {
      check(hang() == model_.hang(), "hang differs from the monitor model fed from the pins");
      check(now_pins == model_.frozen(), "frozen_state differs from the monitor model");
    }
    if (model_valid_ && hang() && !hang_before) hang_rises_.push_back(cycle_ + 1);
    prev_cond_ = cond;
    prev_observable_ = observable;
    prev_state_ = now_pins;
    prev_step_en_ = phase_ == 0;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vzdma_top> dut_;
  zdma_tb::AhbSlave slave_;
  HangModel model_;
  std::vector<uint32_t> src_, dst_, count_;
  unsigned phase_ = 0;
  uint64_t cycle_ = 0;
  bool model_valid_ = false;
  bool prev_observable_ = false;
  bool prev_cond_ = false;
  bool prev_step_en_ = false;
  StateWords prev_state_;
  std::vector<uint64_t> hang_rises_;
  std::vector<uint64_t> cond_starts_;
  std::vector<uint8_t> phases_;
  unsigned errors_ = 0;
};

// The divider phase and step enable held on the frozen pins against the phase rule's value for
// the cycle that completed the count.
static void check_frozen_phase(TopBench& bench, const StateWords& frozen, uint64_t completing,
                               const char* when) {
  const PinState state(frozen);
  const unsigned expect = bench.phase_of(completing);
  std::printf("%s: frozen divider phase %u, step enable %u; completing cycle %llu has phase %u, "
              "step enable %u by the phase rule\n",
              when, state.phase, state.step_en, (unsigned long long)completing, expect,
              expect == 0 ? 1u : 0u);
  bench.check(state.phase == expect, std::string("frozen divider phase is not that of the "
                                                 "completing cycle (") + when + ")");
  bench.check(state.step_en == (expect == 0 ? 1u : 0u),
              std::string("frozen step enable is not that of the completing cycle (") + when + ")");
}

// The reference state of the hang: requester 0 in WAIT, every other requester, every channel
// control (channel 0 ended with done ABORTED) and every AHB master IDLE, the arbiter IDLE with
// nothing pending, winner the last channel sampled and pointer one past it.
static void check_stuck_state(TopBench& bench, const StateWords& frozen, unsigned winner,
                              const char* when) {
  const PinState state(frozen);
  const std::string at = std::string(" (") + when + ")";
  bench.check(state.hs[0] == kHsWait, "frozen requester 0 is not WAIT" + at);
  for (unsigned chan = 1; chan < kNreq; ++chan)
    bench.check(state.hs[chan] == kHsIdle, "frozen requester not IDLE" + at);
  for (unsigned chan = 0; chan < kNreq; ++chan)
    bench.check(state.mst[chan] == 0, "frozen AHB master not IDLE" + at);
  for (unsigned chan = 0; chan < kNreq; ++chan)
    bench.check(state.ctl[chan] == 0, "frozen control state not IDLE" + at);
  bench.check(state.arb == kArbIdle, "frozen arbiter state not IDLE" + at);
  bench.check(state.winner == winner, "frozen winner is not the last requester sampled" + at);
  bench.check(state.pointer == (winner + 1) % kNreq,
              "frozen pointer is not past the last winner" + at);
  bench.check(state.pending == 0, "frozen pending bits not clear" + at);
}

int main(int argc, char** argv) {
  const bool planted = TB_PLANTED;
  const std::string name = planted ? "hang_top_planted" : "hang_top_fixed";
  TopBench bench(argc, argv);
  std::printf("%s: NREQ %u GATE_DIV %u HANG_CYC %u, %s requester\n", name.c_str(), kNreq, kGateDiv,
              kHangCyc, planted ? "planted" : "product");
  bench.rst_n = false;
  for (int index = 0; index < 4; ++index) bench.tick();
  bench.rst_n = true;

  // Channel 0 copies 8 words per attempt. The abort goes into the first cycle after a request
  // pulse that is not enabled, once a tenure has been granted (so winner and pointer are known).
  bench.program(0, 0x100, 0x400, 8);
  bool seen_own = false;
  uint64_t abort_cycle = 0;
  for (unsigned attempt = 0; attempt < 8 && !abort_cycle; ++attempt) {
    for (unsigned index = 0; index < attempt + 2; ++index) bench.tick();
    bench.start = 1;
    bench.tick();
    for (unsigned index = 0; index < 200 && !abort_cycle; ++index) {
      const PinState before(bench.prev_state());
      if (bench.prev_observable() && before.hs[0] == kHsOwn) seen_own = true;
      if (seen_own && bench.prev_observable() && before.hs[0] == kHsReq && !bench.step_en()) {
        bench.abort = 1;
        abort_cycle = bench.now();
      } else if (!bench.busy(0) && (bench.done(0) || bench.error(0))) {
        break;
      }
      bench.tick();
    }
  }
  bench.check(abort_cycle != 0, "no request pulse of channel 0 before an enable-low cycle");
  if (!abort_cycle) {
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  const uint64_t abort_at = abort_cycle;
  std::printf("abort of channel 0 in cycle %llu (divider phase %u, step enable low)\n",
              (unsigned long long)abort_at, bench.phase_of(abort_at));

  // The abort cycle as the pins show it: requester 0 waits, its pending bit is set, arbiter idle.
  const PinState at_abort(bench.prev_state());
  bench.check(bench.prev_observable() && at_abort.hs[0] == kHsWait && (at_abort.pending & 1u) &&
                  at_abort.arb == kArbIdle,
              "abort cycle is not WAIT with the request pending and unsampled");
  // The channel ends as for any abort before the sample; the planted bug is in the requester only.
  bench.check(bench.done(0) && bench.status(0) == kStatusAborted && !bench.busy(0),
              "abort before the sample does not end with done ABORTED the next cycle");

  // Up to the cycle the hang should rise, then 20 cycles of it. The condition begins the cycle
  // after the abort (the cancel has cleared the pending bit), so the pins freeze in cycle
  // abort+1+HANG_CYC on the state of the cycle before it. Channel 1 is started in that completing
  // cycle: the state changes in the next one, which must not be frozen, and the copy runs while
  // the pins hold.
  const uint64_t expected_rise = abort_at + 1 + kHangCyc;
  bench.program(1, 0x1000, 0x2000, 16);
  StateWords at_rise;
  while (bench.now() < expected_rise + 20) {
    if (bench.now() == expected_rise - 1) bench.start = 2;
    if (planted && bench.now() >= expected_rise) {
      bench.check(bench.hang(),
                  "planted: hang not high from HANG_CYC cycles after the condition began");
    } else {
      bench.check(!bench.hang(), planted ? "planted: hang rose early" : "product: hang rose");
    }
    if (bench.now() == expected_rise) at_rise = bench.pins();
    bench.tick();
  }
  if (planted) {
    bench.check(!bench.cond_starts().empty() && bench.cond_starts()[0] == abort_at + 1,
                "planted: the condition did not begin the cycle after the abort");
    check_stuck_state(bench, at_rise, 0, "first hang");
    check_frozen_phase(bench, at_rise, expected_rise - 1, "first hang");
    // HANG_CYC is a multiple of GATE_DIV and cg_en stays high: the completing cycle has the
    // abort's phase, so the snapshot shows the abort's enable-low phase.
    bench.check(bench.phase_of(expected_rise - 1) == bench.phase_of(abort_at) &&
                    PinState(at_rise).step_en == 0,
                "planted: the snapshot does not show the enable-low phase of the abort");
    bench.check(bench.pins() == at_rise, "planted: frozen pins moved while hung");
  } else {
    const PinState live(bench.pins());
    bench.check(live.hs[0] == kHsIdle, "product: requester 0 did not return to IDLE on the abort");
  }

  // The clear comes while channel 1 is still copying: the pins show it from the next cycle.
  bench.check(bench.busy(1), "channel 1 not busy at the clear");
  bench.hang_clear = true;
  bench.tick();
  bench.check(!bench.hang(), "hang high the cycle after hang_clear");
  if (planted) {
    const PinState released(bench.pins());
    bench.check(released.ctl[1] != 0,
                "planted: pins still frozen after hang_clear (channel 1 not shown)");
  }

  // Channel 1 completes; in the planted top the condition comes back and so does the hang.
  const uint64_t end_at = abort_at + 400;
  uint64_t done1_at = 0;
  while (bench.now() < end_at) {
    if (!done1_at && bench.done(1)) done1_at = bench.now();
    bench.tick();
  }
  bench.check(done1_at && bench.status(1) == kStatusOk && !bench.error(1),
              "channel 1 copy did not end OK");
  for (unsigned word = 0; word < 16; ++word) {
    const uint64_t expected = bench.slave().mem().read(0x1000 + 4 * word);
    bench.check(bench.slave().mem().read(0x2000 + 4 * word) == expected,
                "channel 1 copied a wrong word");
  }
  if (planted) {
    const auto& rises = bench.hang_rises();
    const auto& starts = bench.cond_starts();
    bench.check(rises.size() == 2 && rises[0] == expected_rise,
                "planted: hang did not rise exactly twice");
    bench.check(starts.size() >= 2 && rises.size() == 2 && rises[1] == starts.back() + kHangCyc,
                "planted: second hang not HANG_CYC cycles after the condition came back");
    bench.check(bench.hang(), "planted: second hang not held");
    check_stuck_state(bench, bench.pins(), 1, "second hang");
    if (rises.size() == 2) check_frozen_phase(bench, bench.pins(), rises[1] - 1, "second hang");
    if (rises.size() == 2 && starts.size() >= 2)
      std::printf("condition from %llu and %llu; hang from %llu and %llu\n",
                  (unsigned long long)starts[0], (unsigned long long)starts.back(),
                  (unsigned long long)rises[0], (unsigned long long)rises[1]);
  } else {
    bench.check(bench.hang_rises().empty() && bench.cond_starts().empty(),
                "product: hang condition seen");
  }

  // Clear, then a reset in operation: pins and hang cleared, and no hang afterwards.
  bench.hang_clear = true;
  bench.tick();
  for (int index = 0; index < 10; ++index) bench.tick();
  bench.rst_n = false;
  bench.tick();
  bench.tick();
  bench.rst_n = true;
  bench.check(!bench.hang() && bench.pins() == StateWords(kWords, 0),
              "reset did not clear hang and pins");
  const size_t rises_before = bench.hang_rises().size();
  for (unsigned index = 0; index < 3 * kHangCyc; ++index) bench.tick();
  bench.check(bench.hang_rises().size() == rises_before && !bench.hang(),
              "hang after a reset in operation");

  for (const auto& violation : bench.slave().violations()) bench.check(false, violation);
  std::printf("%llu cycles, %u hang rises, %u errors\n", (unsigned long long)bench.now(),
              (unsigned)bench.hang_rises().size(), bench.errors());
  if (bench.errors()) {
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
