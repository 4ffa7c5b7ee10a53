// Lockstep bench of the arbiter pair and the channel-side driver of its requesters.
#include "arb_bench.h"

#include <algorithm>
#include <bitset>
#include <cstdio>
#include <limits>

#include "Vzdma_arb_pair.h"
#include "verilated.h"
#include "../coverage_dump.h"

#ifndef TB_NREQ
#error "TB_NREQ must match the NREQ the pair was built with"
#endif
#ifndef TB_GATE_DIV
#error "TB_GATE_DIV must match the GATE_DIV the pair was built with"
#endif

namespace {

constexpr int64_t kLongAgo = std::numeric_limits<int64_t>::min() / 4;
constexpr size_t kTraceDepth = 16;

unsigned popcount(uint32_t value) { return static_cast<unsigned>(std::bitset<32>(value).count()); }
bool bit(uint32_t vector, unsigned idx) { return (vector >> idx) & 1u; }

const char* hs_name(unsigned state) {
  static const char* const names[] = {"IDLE", "REQ", "WAIT", "OWN"};
  return names[state & 3u];
}

}  // namespace

ArbBench::ArbBench(int argc, char** argv, const std::string& name, unsigned burst_max)
    : name_(name),
      context_(new VerilatedContext),
      model_(TB_NREQ, TB_GATE_DIV),
      figures_{TB_NREQ, TB_GATE_DIV, burst_max},
      mask_(TB_NREQ >= 32 ? ~0u : ((1u << TB_NREQ) - 1u)),
      req_cycle_(TB_NREQ, -1),
      abort_cycle_(TB_NREQ, -1),
      abort_state_(TB_NREQ, HS_IDLE),
      abort_own_(TB_NREQ, 0),
      wait_run_(TB_NREQ, 0),
      own_run_(TB_NREQ, 0) {
  // Random initial state comes from +verilator+rand+reset+2 +verilator+seed+N.
  context_->commandArgs(argc, argv);
  top_.reset(new Vzdma_arb_pair(context_.get(), "top"));
  coverage.cancels_in_wait_by_phase.assign(TB_GATE_DIV, 0);
  coverage.cg_en_falls_by_phase.assign(TB_GATE_DIV, 0);
  // A waiting requester is served within N+1 rounds of at most 4D cycles plus a tenure.
  watchdog_limit_ = 2ull * (TB_NREQ + 1) * (4ull * TB_GATE_DIV + 48);
  // Verilator renames the port abort, a C++ library name, to __SYM__abort.
  top_->clk = 0;
  top_->rst_n = 0;
  top_->cg_en = 0;
  top_->need = 0;
  top_->__SYM__abort = 0;
  top_->burst_end = 0;
  top_->eval();
}

ArbBench::~ArbBench() {
  top_->final();
  zdma_write_coverage(context_.get());
}

PairSignals ArbBench::peek() const {
  PairInputs quiet;
  quiet.rst_n = true;
  return model_.outputs(quiet);
}

PairSignals ArbBench::read_dut() const {
  PairSignals sig;
  const uint32_t hs_mask = (2 * nreq() >= 32) ? ~0u : ((1u << (2 * nreq())) - 1u);
  sig.step_en = top_->step_en & 1u;
  sig.phase = top_->phase & 7u;
  sig.arb_state = top_->arb_state & 3u;
  sig.winner = top_->winner & 15u;
  sig.pointer = top_->pointer & 15u;
  sig.pending = top_->pending & mask_;
  sig.taken = top_->taken & mask_;
  sig.gnt = top_->gnt & mask_;
  sig.hs_state = top_->hs_state & hs_mask;
  sig.req = top_->req & mask_;
  sig.own = top_->own & mask_;
  sig.grant_take = top_->grant_take & mask_;
  sig.cancel = top_->cancel & mask_;
  return sig;
}

CycleRecord ArbBench::cycle(const PairInputs& raw) {
  PairInputs in = raw;
  in.need &= mask_;
  in.abort &= mask_;
  in.burst_end &= mask_;

  top_->clk = 0;
  top_->rst_n = in.rst_n;
  top_->cg_en = in.cg_en;
  top_->need = in.need;
  top_->__SYM__abort = in.abort;
  top_->burst_end = in.burst_end;
  top_->eval();

  CycleRecord record{now_, in, read_dut(), model_.outputs(in), comparing_};
  trace_.push_back(record);
  if (trace_.size() > kTraceDepth) trace_.pop_front();
  if (keep_history_) history_.push_back(record);

  if (comparing_) {
    compare(record.dut, record.ref);
    spec_checks(in, record.dut);
    bookkeeping(in, record.dut);
  }

  model_.step(in);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  prev_valid_ = true;
  prev_cg_en_ = in.cg_en && in.rst_n;
  if (!in.rst_n) {
    // The model is at its reset state from the next cycle on; so is every tracker.
    if (comparing_) ++coverage.resets_in_operation;
    comparing_ = true;
    std::fill(req_cycle_.begin(), req_cycle_.end(), -1);
    std::fill(abort_cycle_.begin(), abort_cycle_.end(), -1);
    std::fill(wait_run_.begin(), wait_run_.end(), 0);
    std::fill(own_run_.begin(), own_run_.end(), 0);
    cg_steady_since_ = kLongAgo;
    tenure_ok_since_ = kLongAgo;
    last_enabled_ = now_;
    prev_cg_en_ = false;  // the cycle after reset must be enabled
  }
  ++now_;
  return record;
}

void ArbBench::reset(unsigned cycles, const PairInputs& during) {
  PairInputs in = during;
  in.rst_n = false;
  for (unsigned count = 0; count < cycles; ++count) cycle(in);
}

void ArbBench::compare(const PairSignals& dut, const PairSignals& ref) {
  struct Field {
    const char* name;
    uint32_t dut;
    uint32_t ref;
    const char* rule;
  };
  const Field fields[] = {
      {"step_en", dut.step_en, ref.step_en,
       "Step enable: step_en = (phase == 0); next phase = cg_en ? phase + 1 wrapping : 0"},
      {"phase", dut.phase, ref.phase,
       "Step enable: the divider phase, 0 in enabled cycles and always 0 at GATE_DIV 1"},
      {"arb_state", dut.arb_state, ref.arb_state,
       "Arbiter gated-side table: IDLE->SAMPLE on any pending, SAMPLE->GRANT, GRANT->IDLE when "
       "own = 0, only with step_en"},
      {"winner", dut.winner, ref.winner,
       "Arbiter gated-side table: winner = first pending at or after pointer, at the sample"},
      {"pointer", dut.pointer, ref.pointer,
       "Arbiter gated-side table: pointer = (winner + 1) mod NREQ, at the sample"},
      {"pending", dut.pending, ref.pending,
       "Arbiter pending table: cancel clears, else req sets, else gnt clears, else hold"},
      {"taken", dut.taken, ref.taken, "taken[i] = state != IDLE && winner == i"},
      {"gnt", dut.gnt, ref.gnt, "gnt[i] = step_en && state == GRANT && winner == i && own == 0"},
      {"hs_state", dut.hs_state, ref.hs_state,
       "Requester table: IDLE need->REQ; REQ abort->IDLE else WAIT; WAIT gnt->OWN, "
       "abort && !taken->IDLE; OWN burst_end->IDLE"},
      {"req", dut.req, ref.req, "req = (state == REQ)"},
      {"own", dut.own, ref.own, "own: the requester is in OWN"},
      {"grant_take", dut.grant_take, ref.grant_take, "grant_take = (state == WAIT) && gnt"},
      {"cancel", dut.cancel, ref.cancel, "cancel = abort && !taken, in every state"},
  };
  std::string report;
  for (const Field& field : fields) {
    if (field.dut != field.ref) {
      char line[512];
      std::snprintf(line, sizeof line, "  %s: DUT 0x%x, model 0x%x; spec: %s\n", field.name,
                    field.dut, field.ref, field.rule);
      report += line;
    }
  }
  if (!report.empty()) fail("DUT differs from the reference model\n" + report);
}

void ArbBench::spec_checks(const PairInputs& in, const PairSignals& dut) {
  for (unsigned idx = 0; idx < nreq(); ++idx) {
    if (dut.hs(idx) == HS_WAIT && !bit(dut.pending, idx) && !bit(dut.taken, idx))
      fail("stuck: requester " + std::to_string(idx) +
           " in WAIT with pending and taken both clear");
  }
  check((dut.own & dut.pending) == 0, "invariant I2: a requester in OWN has its pending bit set");
  check(popcount(dut.own) <= 1, "invariant I3: more than one own bit");
  check(popcount(dut.gnt) <= 1, "more than one gnt bit");
  check(dut.winner < nreq() && dut.pointer < nreq(), "invariant I4: winner or pointer >= NREQ");
  if (prev_valid_ && !prev_cg_en_)
    check(dut.step_en == 1, "step_en low in the first cycle after reset or after cg_en was low");
  if (dut.step_en) {
    last_enabled_ = now_;
  } else {
    check(now_ - last_enabled_ < gate_div(), "enabled cycles more than GATE_DIV cycles apart");
  }
  (void)in;
}

void ArbBench::bookkeeping(const PairInputs& in, const PairSignals& sig) {
  if (!in.rst_n) return;
  const int64_t cycle_now = static_cast<int64_t>(now_);
  const unsigned phase = model_.phase();
  if (!in.cg_en) {
    cg_steady_since_ = cycle_now + 1;
    if (prev_cg_en_) {
      ++coverage.cg_en_falls;
      ++coverage.cg_en_falls_by_phase[phase];
    }
  }
  // L_RG needs only every tenure in the wait within T: the last OWN cycle past T before the
  // REQ. The steady figure also needs cg_en high from T + D cycles before the REQ (the current
  // owner's grant, at most T before it, then lies on the divider grid).
  const int64_t margin = figures_.tenure() + gate_div();
  for (unsigned idx = 0; idx < nreq(); ++idx) {
    const unsigned hs = sig.hs(idx);
    if (hs == HS_REQ) req_cycle_[idx] = cycle_now;
    if (bit(sig.grant_take, idx)) {
      GrantRecord grant{now_, idx, -1, false, false};
      if (req_cycle_[idx] >= 0) {
        const int64_t start = req_cycle_[idx];
        grant.latency = cycle_now - start;
        grant.bound_applies = tenure_ok_since_ <= start;
        grant.steady_applies = tenure_ok_since_ <= start - margin &&
                               cg_steady_since_ <= start - margin;
        if (grant.bound_applies) {
          worst_latency_checked = std::max(worst_latency_checked, grant.latency);
          if (grant.latency > static_cast<int64_t>(figures_.request_to_grant()))
            fail("request-to-grant latency " + std::to_string(grant.latency) +
                 " of requester " + std::to_string(idx) + " exceeds L_RG = " +
                 std::to_string(figures_.request_to_grant()));
        }
        if (grant.steady_applies) {
          worst_latency_steady = std::max(worst_latency_steady, grant.latency);
          if (grant.latency > static_cast<int64_t>(figures_.steady_request_to_grant()))
            fail("request-to-grant latency " + std::to_string(grant.latency) +
                 " of requester " + std::to_string(idx) + " with cg_en held high exceeds " +
                 std::to_string(figures_.steady_request_to_grant()));
        }
      }
      req_cycle_[idx] = -1;
      grants.push_back(grant);
      ++coverage.grants_taken;
    } else if (bit(sig.gnt, idx)) {
      ++coverage.grants_dropped;
    }
    // Abort-to-idle: from the first abort of a busy requester to its first IDLE cycle. L_AI
    // assumes a channel that acts on the abort: a grant taken after it is handed back in one OWN
    // cycle, and a burst it cuts ends within two (zero-wait slave).
    if (abort_cycle_[idx] >= 0) {
      if (hs == HS_IDLE) {
        const int64_t start = abort_cycle_[idx];
        const unsigned own_limit = abort_state_[idx] == HS_OWN ? 2 : 1;
        AbortRecord record{static_cast<uint64_t>(start), idx, abort_state_[idx],
                           cycle_now - start,
                           tenure_ok_since_ <= start && abort_own_[idx] <= own_limit};
        if (record.bound_applies) {
          worst_abort_checked = std::max(worst_abort_checked, record.latency);
          if (record.latency > static_cast<int64_t>(figures_.abort_to_idle()))
            fail("abort-to-idle latency " + std::to_string(record.latency) + " of requester " +
                 std::to_string(idx) + " exceeds L_AI = " +
                 std::to_string(figures_.abort_to_idle()));
        }
        aborts.push_back(record);
        abort_cycle_[idx] = -1;
      } else if (hs == HS_OWN) {
        ++abort_own_[idx];
      }
    } else if (bit(in.abort, idx) && hs != HS_IDLE) {
      abort_cycle_[idx] = cycle_now;
      abort_state_[idx] = hs;
      abort_own_[idx] = hs == HS_OWN ? 1 : 0;
    }
    if (bit(sig.cancel, idx)) {
      if (hs == HS_WAIT) {
        ++coverage.cancels_in_wait;
        ++coverage.cancels_in_wait_by_phase[phase];
      } else if (hs == HS_REQ) {
        ++coverage.cancels_in_req;
      }
    }
    if (hs == HS_WAIT && bit(in.abort, idx) && bit(sig.taken, idx)) ++coverage.aborts_while_taken;
    if (hs == HS_OWN) {
      if (++own_run_[idx] > figures_.tenure()) tenure_ok_since_ = cycle_now + 1;
    } else {
      own_run_[idx] = 0;
    }
    if (hs == HS_WAIT) {
      if (++wait_run_[idx] > watchdog_limit_)
        fail("watchdog: requester " + std::to_string(idx) + " in WAIT for " +
             std::to_string(wait_run_[idx]) + " cycles without a grant or cancel");
    } else {
      wait_run_[idx] = 0;
    }
  }
  if (sig.pending == mask_) ++coverage.all_pending;
  uint32_t waiting = 0;
  for (unsigned idx = 0; idx < nreq(); ++idx)
    if (sig.hs(idx) == HS_WAIT) waiting |= 1u << idx;
  if (sig.arb_state == ARB_IDLE && waiting == 0 && (sig.pending & sig.req) != 0)
    ++coverage.pending_left_in_req;
  if (sig.step_en && sig.arb_state == ARB_GRANT && sig.own != 0)
    ++coverage.grants_waiting_for_owner;
}

void ArbBench::print_trace() const {
  std::printf("cycle trace (last %zu cycles; D = DUT, M = model):\n", trace_.size());
  std::printf("%8s rst cg need abrt bend | src en ph st wn pt pend take  gnt  own  req canc gtak "
              "hs\n",
              "cycle");
  for (const CycleRecord& rec : trace_) {
    for (int side = 0; side < 2; ++side) {
      const PairSignals& sig = side == 0 ? rec.dut : rec.ref;
      if (side == 1 && !rec.compared) continue;
      std::string hs;
      for (unsigned idx = 0; idx < nreq(); ++idx) {
        hs += hs_name(sig.hs(idx));
        hs += ' ';
      }
      if (side == 0) {
        std::printf("%8llu %3u %2u %04x %04x %04x |", static_cast<unsigned long long>(rec.cycle),
                    rec.in.rst_n, rec.in.cg_en, rec.in.need, rec.in.abort, rec.in.burst_end);
      } else {
        std::printf("%8s %21s |", "", "");
      }
      std::printf(" %3c %2u %2u %2u %2x %2x %04x %04x %04x %04x %04x %04x %04x %s\n",
                  side == 0 ? 'D' : 'M', sig.step_en, sig.phase, sig.arb_state, sig.winner,
                  sig.pointer, sig.pending, sig.taken, sig.gnt, sig.own, sig.req, sig.cancel, sig.grant_take,
                  hs.c_str());
    }
  }
}

void ArbBench::fail(const std::string& why) {
  std::printf("FAIL %s at cycle %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(now_),
              why.c_str());
  print_trace();
  std::fflush(stdout);
  throw TestFailure(why);
}

Channels::Channels(unsigned nreq, std::mt19937_64& rng)
    : want(nreq, false), nreq_(nreq), rng_(rng), remembered_(nreq, false), own_count_(nreq, 0),
      tenure_(nreq, 0) {}

void Channels::reset() {
  std::fill(want.begin(), want.end(), false);
  std::fill(remembered_.begin(), remembered_.end(), false);
  std::fill(own_count_.begin(), own_count_.end(), 0);
  std::fill(tenure_.begin(), tenure_.end(), 0);
}

bool Channels::chance(double probability) {
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

void Channels::drive(const PairSignals& sig, PairInputs& in, uint32_t extra_abort) {
  in.need = 0;
  in.abort = 0;
  in.burst_end = 0;
  for (unsigned idx = 0; idx < nreq_; ++idx) {
    const unsigned hs = sig.hs(idx);
    const bool taken = bit(sig.taken, idx);
    const bool grant_take = bit(sig.grant_take, idx);
    bool need = false;
    bool abort = bit(extra_abort, idx);
    bool burst_end = false;

    if (config.wild) {
      need = chance(config.p_wild_need);
      abort = abort || chance(config.p_wild_abort);
      if (hs == HS_OWN) {
        ++own_count_[idx];
        burst_end = chance(config.p_wild_end) || own_count_[idx] >= config.wild_tenure_cap;
      } else {
        own_count_[idx] = 0;
        burst_end = chance(config.p_wild_end);
      }
      remembered_[idx] = false;
      tenure_[idx] = 0;
    } else {
      const bool asking = hs == HS_REQ || hs == HS_WAIT;
      if (!abort) abort = chance(asking ? config.p_abort : config.p_abort / 4);
      if (hs == HS_WAIT && remembered_[idx] && config.hold_abort) abort = true;
      // Sampled requests cannot be cancelled: the channel remembers the abort instead.
      if (hs == HS_WAIT && abort && taken) remembered_[idx] = true;
      if (hs == HS_IDLE) need = want[idx] || chance(config.p_need);
      if (hs == HS_REQ) want[idx] = false;
      if (grant_take) {
        if (remembered_[idx]) {
          tenure_[idx] = 1;
          ++handed_back;
        } else {
          tenure_[idx] = std::uniform_int_distribution<unsigned>(config.tenure_min,
                                                                 config.tenure_max)(rng_);
        }
        own_count_[idx] = 0;
      }
      if (hs == HS_OWN) {
        ++own_count_[idx];
        if (tenure_[idx] == 0) tenure_[idx] = 1;
        // An abort mid-burst lets the current data phase finish, then ends the tenure.
        if (abort && own_count_[idx] < tenure_[idx]) {
          const unsigned finish = std::uniform_int_distribution<unsigned>(0, 1)(rng_);
          tenure_[idx] = std::min(tenure_[idx], own_count_[idx] + finish);
        }
        burst_end = own_count_[idx] >= tenure_[idx];
        if (burst_end) {
          remembered_[idx] = false;
          tenure_[idx] = 0;
        }
      }
      if (hs != HS_WAIT && hs != HS_OWN) remembered_[idx] = false;
    }
    if (need) in.need |= 1u << idx;
    if (abort) in.abort |= 1u << idx;
    if (burst_end) in.burst_end |= 1u << idx;
  }
}
