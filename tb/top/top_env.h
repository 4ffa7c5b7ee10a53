// Test environment of zdma_top: drives the pins cycle by cycle, answers on the AHB port with the
// slave model, reads the state pins and runs the checker; prints a cycle trace on a failure.
// It reads only zdma_top's ports; ZDMA_TB_GATE_LEVEL marks a build without the bound checkers.
#pragma once

#include <verilated.h>

#include <cstdio>
#include <functional>
#include <random>
#include <stdexcept>
#include <string>
#include <type_traits>
#include <vector>

#include "Vzdma_top.h"
#include "top_checker.h"

#ifndef ZDMA_TB_NREQ
#define ZDMA_TB_NREQ 4
#endif
#ifndef ZDMA_TB_GATE_DIV
#define ZDMA_TB_GATE_DIV 2
#endif
#ifndef ZDMA_TB_HDATA_W
#define ZDMA_TB_HDATA_W 32
#endif
#ifndef ZDMA_TB_BURST_MAX
#define ZDMA_TB_BURST_MAX 16
#endif
#ifndef ZDMA_TB_COUNT_W
#define ZDMA_TB_COUNT_W 16
#endif
// 1 for a synthesized netlist: no bound checker (sva/) is built in, so none of their assertions
// runs; every check of the C++ checker and reference models still runs from the ports.
#ifndef ZDMA_TB_GATE_LEVEL
#define ZDMA_TB_GATE_LEVEL 0
#endif

namespace zdma_tb {

struct TestFailed : std::runtime_error {
  explicit TestFailed(const std::string& what) : std::runtime_error(what) {}
};

inline uint64_t field_mask(unsigned width) { return width >= 64 ? ~0ULL : (1ULL << width) - 1; }

template <typename T>
uint64_t get_field(const T& sig, unsigned lsb, unsigned width) {
  return (static_cast<uint64_t>(sig) >> lsb) & field_mask(width);
}
template <std::size_t W>
uint64_t get_field(const VlWide<W>& sig, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned pos = lsb + bit;
    if ((sig[pos / 32] >> (pos % 32)) & 1u) value |= 1ULL << bit;
  }
  return value;
}
template <typename T>
void set_field(T& sig, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = field_mask(width) << lsb;
  uint64_t word = static_cast<uint64_t>(sig);
  word = (word & ~mask) | ((value << lsb) & mask);
  sig = static_cast<T>(word);
}
template <std::size_t W>
void set_field(VlWide<W>& sig, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1u)
      sig[pos / 32] |= mask;
    else
      sig[pos / 32] &= ~mask;
  }
}

class TopEnv {
 public:
  TopEnv(const std::string& name, VerilatedContext* context)
      : name_(name),
        context_(context),
        params_(make_params()),
        rng_(0x243f6a8885a308d3ULL ^ static_cast<uint64_t>(context->randSeed())),
        slave_(params_.hdata_w, rng_()),
        dut_(new Vzdma_top(context, "top")),
        checker_(params_, slave_.mem()) {
    slave_.set_cut_allowed(
        [this](unsigned master) { return master < params_.nreq && checker_.chan_aborted(master); });
    ring_.resize(kRing);
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
    ring_[0].cycle = 0;
    read_outputs(ring_[0]);
  }
  ~TopEnv() {
    dut_->final();
    delete dut_;
  }

  static TopParams make_params() {
    TopParams params;
    params.nreq = ZDMA_TB_NREQ;
    params.gate_div = ZDMA_TB_GATE_DIV;
    params.hdata_w = ZDMA_TB_HDATA_W;
    params.burst_max = ZDMA_TB_BURST_MAX;
    params.count_w = ZDMA_TB_COUNT_W;
    return params;
  }

  const std::string& name() const { return name_; }
  const TopParams& params() const { return params_; }
  unsigned nreq() const { return params_.nreq; }
  unsigned wb() const { return params_.word_bytes(); }
  AhbSlave& slave() { return slave_; }
  TopChecker& checker() { return checker_; }
  const Stats& stats() const { return checker_.stats(); }
  const Prediction& pred() const { return checker_.prediction(); }
  std::mt19937_64& rng() { return rng_; }
  uint64_t random(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }
  uint64_t cycle() const { return cycle_; }
  // Outputs of the cycle about to run (its inputs not yet applied).
  const CycleRec& now() const { return ring_[cycle_ % kRing]; }
  // State of the previous cycle from frozen_state.
  const TopState& last_state() const { return ring_[(cycle_ + kRing - 1) % kRing].st; }
  bool busy(unsigned chan) const { return now().out[chan].busy; }
  bool any_busy() const {
    for (unsigned idx = 0; idx < params_.nreq; idx++)
      if (busy(idx) || checker_.chan_active(idx)) return true;
    return false;
  }

  // Stimulus of the next cycle to run.
  void start(unsigned chan, uint32_t src, uint32_t dst, uint32_t count, bool abort = false) {
    next_[chan].start = true;
    next_[chan].abort = abort;
    next_[chan].src = src;
    next_[chan].dst = dst;
    next_[chan].count = count & static_cast<uint32_t>(field_mask(params_.count_w));
    pins_set_[chan] = true;
  }
  void abort(unsigned chan) { next_[chan].abort = true; }
  void set_cg(bool on) { cg_en_ = on; }
  void set_reset(bool active) { rst_n_ = !active; }
  void hang_clear_pulse() { hang_clear_ = true; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }
  void set_cycle_budget(uint64_t cycles) { budget_ = cycles; }
  void poke(uint32_t addr, uint64_t data) {
    slave_.mem().write(addr, data);
    checker_.ref_mem().write(addr, data);
  }
  std::function<void(TopEnv&)> on_cycle;

  void fail(const std::string& what) {
    checker_.fail(cycle_, what);
    throw TestFailed(what);
  }
  void require(bool cond, const std::string& what) {
    if (!cond) fail("test check: " + what);
  }

  // One clock cycle: the stimulus hook, inputs and slave response applied, the rising edge, then
  // the outputs of the next cycle read and the cycle just run checked with its state.
  void step() {
    CycleRec& cur = ring_[cycle_ % kRing];
    if (on_cycle) on_cycle(*this);
    cur.rst_n = rst_n_;
    cur.cg_en = cg_en_;
    cur.hang_clear = hang_clear_;
    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      cur.in[idx] = next_[idx];
      if (!pins_set_[idx] && garbage_pins) {
        cur.in[idx].src = static_cast<uint32_t>(rng_());
        cur.in[idx].dst = static_cast<uint32_t>(rng_());
        cur.in[idx].count = static_cast<uint32_t>(rng_() & field_mask(params_.count_w));
      }
    }
    apply_inputs(cur);
    cur.resp = slave_.drive(!rst_n_);
    dut_->m_hready = cur.resp.hready;
    dut_->m_hresp = cur.resp.hresp;
    dut_->m_hrdata =
        static_cast<std::remove_reference_t<decltype(dut_->m_hrdata)>>(cur.resp.hrdata);
    dut_->clk = 0;
    dut_->eval();
    check_no_comb_path(cur);
    slave_.observe(cycle_, cur.bus, !cur.rst_n);
    if (!slave_.violations().empty()) {
      checker_.fail_text(cycle_,
                         slave_.violations().front() + " [channel spec, The AHB-Lite subset]");
      throw TestFailed(slave_.violations().front());
    }
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    if (context_->errorCount() > 0)
      fail(
          "an assertion of a bound checker failed (its message is above) "
          "[verification plan, Bound checkers]");
    for (unsigned idx = 0; idx < kMaxReq; idx++) {
      next_[idx] = ChanIn();
      pins_set_[idx] = false;
    }
    hang_clear_ = false;
    cycle_++;
    CycleRec& nxt = ring_[cycle_ % kRing];
    nxt = CycleRec();
    nxt.cycle = cycle_;
    read_outputs(nxt);
    decode_state(cur.st);
    cur.st.valid = cur.rst_n && !(cur.hang && !cur.hang_clear);
    checker_.process(cur);
    if (checker_.failed()) throw TestFailed(checker_.failures().front());
    if (any_busy() && cycle_ > checker_.progress_cycle() + watchdog_)
      fail("watchdog: no start, request, grant, beat or ending for " + std::to_string(watchdog_) +
           " cycles with a transfer running [verification plan, Test list]");
    if (cycle_ >= budget_) fail("cycle budget of the test used up");
  }

  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles; count++) step();
  }
  void run_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what) {
    for (uint64_t count = 0; !done(); count++) {
      if (count >= max_cycles) fail("timed out waiting for " + what);
      step();
    }
  }
  void wait_idle(uint64_t max_cycles = 200000) {
    run_until([this] { return !any_busy(); }, max_cycles, "all channels idle");
  }
  // Synchronous reset for the given cycles, then the first cycle out of reset is next.
  void reset(unsigned cycles) {
    set_reset(true);
    run(cycles);
    set_reset(false);
  }
  void begin() {
    if (!build_noted_) {
      build_noted_ = true;
      if (ZDMA_TB_GATE_LEVEL)
        std::printf(
            "gate-level build: the bound checkers of sva/ are not in this build, so none of their "
            "assertions ran; the C++ checker and reference models checked every cycle from the "
            "ports\n");
    }
    set_cg(true);
    reset(3);
  }

  // Drains, runs the final checks and prints the verdict; returns the exit code.
  int finish() {
    on_cycle = nullptr;
    wait_idle();
    run(4);
    checker_.finish(cycle_);
    if (checker_.failed()) throw TestFailed(checker_.failures().front());
    print_summary();
    std::printf("PASS %s\n", name_.c_str());
    return 0;
  }

  void print_summary() const {
    const Stats& st = stats();
    std::printf(
        "summary: %llu cycles, %llu data beats, %llu grants, %llu handed back, %llu "
        "dropped, %llu resets in operation, %llu starts ignored\n",
        static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(st.data_beats),
        static_cast<unsigned long long>(st.grants), static_cast<unsigned long long>(st.handbacks),
        static_cast<unsigned long long>(st.dropped_grants),
        static_cast<unsigned long long>(st.resets_in_op),
        static_cast<unsigned long long>(st.start_ignored));
    std::printf("bursts (read/write):");
    const unsigned kinds[] = {kHburstSingle, kHburstIncr, kHburstIncr4, kHburstIncr8,
                              kHburstIncr16};
    for (unsigned kind : kinds)
      std::printf(" %s %llu/%llu", hburst_name(kind),
                  static_cast<unsigned long long>(st.bursts[0][kind]),
                  static_cast<unsigned long long>(st.bursts[1][kind]));
    std::printf("\nendings:");
    for (unsigned code = 1; code <= kStBusError; code++)
      std::printf(" %s %llu", status_name(code), static_cast<unsigned long long>(st.endings[code]));
    std::printf("\nERROR beats read first/middle/last %llu/%llu/%llu, write %llu/%llu/%llu\n",
                static_cast<unsigned long long>(st.error_pos[0][0]),
                static_cast<unsigned long long>(st.error_pos[0][1]),
                static_cast<unsigned long long>(st.error_pos[0][2]),
                static_cast<unsigned long long>(st.error_pos[1][0]),
                static_cast<unsigned long long>(st.error_pos[1][1]),
                static_cast<unsigned long long>(st.error_pos[1][2]));
    std::printf("aborts by phase:");
    for (unsigned phase = 0; phase < kAbPhaseCount; phase++)
      if (st.abort_phase[phase])
        std::printf(" %s %llu", abort_phase_name(phase),
                    static_cast<unsigned long long>(st.abort_phase[phase]));
    if (st.grant_abort_handback || st.grant_abort_beat)
      std::printf(" (grant-cycle aborts: %llu handed back, %llu with beat 0)",
                  static_cast<unsigned long long>(st.grant_abort_handback),
                  static_cast<unsigned long long>(st.grant_abort_beat));
    std::printf("\n");
    if (st.first_req_max)
      std::printf("start to first REQ %llu..%llu cycles, tenure end to next REQ %llu..%llu\n",
                  static_cast<unsigned long long>(st.first_req_min),
                  static_cast<unsigned long long>(st.first_req_max),
                  static_cast<unsigned long long>(st.next_req_min == kNever ? 0 : st.next_req_min),
                  static_cast<unsigned long long>(st.next_req_max));
    // Every measurement was checked against its bound, whatever cg_en did; the premise is the
    // tenure length, so a window with a tenure longer than B + 1 is checked at its own T.
    const unsigned nreq = params_.nreq;
    const unsigned div = params_.gate_div;
    const unsigned burst = params_.burst_max;
    std::printf(
        "L_RG checked on %llu grants (%llu with a tenure longer than B + 1 in the window, each "
        "checked at its own T = B + 1 + W, longest W %u; T is taken from the tenures of each "
        "window, so none is voided); zero-wait windows: "
        "measured max %llu, bound L_RG %u at NREQ %u GATE_DIV %u BURST_MAX %u, any cg_en\n",
        static_cast<unsigned long long>(st.lrg_count),
        static_cast<unsigned long long>(st.lrg_count_waits), st.max_tenure_waits,
        static_cast<unsigned long long>(st.lrg_max), latency_rg(nreq, div, burst, 0), nreq, div,
        burst);
    std::printf(
        "L_AI checked on %llu aborts (%llu with a tenure longer than B + 1 in the window, none "
        "voided); zero-wait windows: measured max %llu, bound L_AI %u, any cg_en\n",
        static_cast<unsigned long long>(st.lai_count),
        static_cast<unsigned long long>(st.lai_count_waits),
        static_cast<unsigned long long>(st.lai_max), latency_ai(nreq, div, burst, 0));
    std::printf("bound checkers (sva/): %s\n",
                ZDMA_TB_GATE_LEVEL ? "not in this gate-level build, their assertions did not run"
                                   : "built in, assertions on");
  }

  // The last cycles around a failure, for the report.
  void print_trace() const {
    // Cycles already run; the current one has no inputs yet.
    const uint64_t last = cycle_ > 0 ? cycle_ - 1 : 0;
    const uint64_t first = last > 24 ? last - 24 : 0;
    std::vector<unsigned> chans;
    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      bool active = false;
      for (uint64_t cyc = first; cyc <= last; cyc++) {
        const CycleRec& rec = ring_[cyc % kRing];
        active = active || rec.out[idx].busy || rec.in[idx].start || rec.in[idx].abort ||
                 (rec.st.valid && rec.st.hs[idx] != kHsIdle);
      }
      if (active || params_.nreq <= 4) chans.push_back(idx);
    }
    std::printf(
        "trace (hs I/R/W/O and ph from frozen_state; en, gnt from the reference arbiter):\n");
    std::printf(" cycle rst cg en ph gnt | arb w p pend | HTRANS HADDR    W HB RDY RSP HM |");
    for (unsigned idx : chans) std::printf(" c%-2u hs s a b d e st si |", idx);
    std::printf("\n");
    for (uint64_t cyc = first; cyc <= last; cyc++) {
      const CycleRec& rec = ring_[cyc % kRing];
      std::printf("%6llu  %d   %d  %d  %u %3d | %u %2u %2u %04x | %u      %08x %u %u  %d   %d   "
                  "%2u |",
                  static_cast<unsigned long long>(cyc), rec.rst_n, rec.cg_en, rec.step_en,
                  rec.st.phase, rec.gnt,
                  rec.st.arb, rec.st.winner, rec.st.pointer, rec.st.pending, rec.bus.htrans,
                  rec.bus.haddr, rec.bus.hwrite, rec.bus.hburst, rec.resp.hready, rec.resp.hresp,
                  rec.bus.hmaster);
      for (unsigned idx : chans) {
        const char hs_char = rec.st.valid ? "IRWO"[rec.st.hs[idx] & 3] : '?';
        std::printf("      %c  %d %d %d %d %d %u  %d  |", hs_char, rec.in[idx].start,
                    rec.in[idx].abort, rec.out[idx].busy, rec.out[idx].done, rec.out[idx].error,
                    rec.out[idx].status, rec.out[idx].start_ignored);
      }
      std::printf("\n");
    }
  }

  bool garbage_pins = true;

 private:
  static constexpr unsigned kRing = 64;

  void read_outputs(CycleRec& rec) const {
    const unsigned nreq = params_.nreq;
    for (unsigned idx = 0; idx < nreq; idx++) {
      ChanOut& out = rec.out[idx];
      out.done = get_field(dut_->done, idx, 1);
      out.error = get_field(dut_->error, idx, 1);
      out.busy = get_field(dut_->busy, idx, 1);
      out.start_ignored = get_field(dut_->start_ignored, idx, 1);
      out.status = static_cast<unsigned>(get_field(dut_->status, 3 * idx, 3));
    }
    rec.bus.haddr = static_cast<uint32_t>(dut_->m_haddr);
    rec.bus.htrans = dut_->m_htrans;
    rec.bus.hburst = dut_->m_hburst;
    rec.bus.hsize = dut_->m_hsize;
    rec.bus.hwrite = dut_->m_hwrite;
    rec.bus.hprot = dut_->m_hprot;
    rec.bus.hwdata = static_cast<uint64_t>(dut_->m_hwdata) & field_mask(params_.hdata_w);
    rec.bus.hmaster = dut_->m_hmaster;
    rec.hang = dut_->hang;
  }

  // frozen_state: per channel 8 bits (requester 2, control 3, master 3), then arbiter state 2,
  // winner 4, pointer 4, pending NREQ, divider phase 3 and step enable 1 ("Frozen pins in
  // zdma_top").
  void decode_state(TopState& st) const {
    const unsigned nreq = params_.nreq;
    const unsigned base = 8 * nreq;
    for (unsigned idx = 0; idx < nreq; idx++) {
      st.hs[idx] = static_cast<unsigned>(get_field(dut_->frozen_state, 8 * idx, 2));
      st.ctl[idx] = static_cast<unsigned>(get_field(dut_->frozen_state, 8 * idx + 2, 3));
      st.mst[idx] = static_cast<unsigned>(get_field(dut_->frozen_state, 8 * idx + 5, 3));
    }
    st.arb = static_cast<unsigned>(get_field(dut_->frozen_state, base, 2));
    st.winner = static_cast<unsigned>(get_field(dut_->frozen_state, base + 2, 4));
    st.pointer = static_cast<unsigned>(get_field(dut_->frozen_state, base + 6, 4));
    st.pending = static_cast<uint32_t>(get_field(dut_->frozen_state, base + 10, nreq));
    st.phase = static_cast<unsigned>(get_field(dut_->frozen_state, base + 10 + nreq, 3));
    st.step_en = get_field(dut_->frozen_state, base + 13 + nreq, 1) != 0;
  }

  void apply_inputs(const CycleRec& rec) {
    const unsigned nreq = params_.nreq;
    dut_->rst_n = rec.rst_n;
    dut_->cg_en = rec.cg_en;
    dut_->hang_clear = rec.hang_clear;
    for (unsigned idx = 0; idx < nreq; idx++) {
      const ChanIn& in = rec.in[idx];
      set_field(dut_->start, idx, 1, in.start);
      // Verilator renames the port abort, which is also a C library function.
      set_field(dut_->__SYM__abort, idx, 1, in.abort);
      set_field(dut_->src_addr, 32 * idx, 32, in.src);
      set_field(dut_->dst_addr, 32 * idx, 32, in.dst);
      set_field(dut_->word_count, params_.count_w * idx, params_.count_w, in.count);
    }
  }

  // Every output is a function of registers: none may move with this cycle's inputs.
  void check_no_comb_path(CycleRec& rec) {
    CycleRec after;
    read_outputs(after);
    bool same = after.bus.haddr == rec.bus.haddr && after.bus.htrans == rec.bus.htrans &&
                after.bus.hburst == rec.bus.hburst && after.bus.hsize == rec.bus.hsize &&
                after.bus.hwrite == rec.bus.hwrite && after.bus.hprot == rec.bus.hprot &&
                after.bus.hwdata == rec.bus.hwdata && after.bus.hmaster == rec.bus.hmaster &&
                after.hang == rec.hang;
    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      const ChanOut& one = after.out[idx];
      const ChanOut& two = rec.out[idx];
      same = same && one.done == two.done && one.error == two.error && one.busy == two.busy &&
             one.start_ignored == two.start_ignored && one.status == two.status;
    }
    if (!same && rec.rst_n && checker_armed_) {
      checker_.fail(cycle_,
                    "an output moved with the inputs of its own cycle: combinational "
                    "path from a pin, HREADY, HRESP or HRDATA [channel spec, The AHB-Lite subset]");
      throw TestFailed("combinational path");
    }
    if (!rec.rst_n) checker_armed_ = true;
  }

  std::string name_;
  VerilatedContext* context_;
  TopParams params_;
  std::mt19937_64 rng_;
  AhbSlave slave_;
  Vzdma_top* dut_;
  TopChecker checker_;
  std::vector<CycleRec> ring_;
  ChanIn next_[kMaxReq];
  bool pins_set_[kMaxReq] = {};
  bool rst_n_ = false;
  bool cg_en_ = true;
  bool hang_clear_ = false;
  bool checker_armed_ = false;
  bool build_noted_ = false;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 1500;
  uint64_t budget_ = 5000000;
};

}  // namespace zdma_tb
