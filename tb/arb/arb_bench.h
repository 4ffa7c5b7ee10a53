// Lockstep bench of the arbiter pair: drives the Verilated zdma_arb_pair and the reference model
// with the same pins, compares every output every cycle, and keeps the latency bookkeeping.
#ifndef ARB_BENCH_H
#define ARB_BENCH_H

#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "arb_model.h"

class VerilatedContext;
class Vzdma_arb_pair;

// Figures of the specification's section "Latency", in cycles, written from its derivation and
// independent of the RTL and of the bound checkers. Inline so that the state-space search checks
// the very formulas the lockstep bench asserts. The bounds hold for every pattern of cg_en; the
// steady_ figures are the tighter ones with cg_en held high since T + D cycles before the event.
struct LatencyFigures {
  unsigned nreq;
  unsigned gate_div;
  unsigned burst_max;
  unsigned wait_states = 0;  // W: wait states in one tenure
  static unsigned larger(unsigned first, unsigned second) {
    return first > second ? first : second;
  }
  // T = B + 1 + W: the longest tenure, B beats, the last data phase and the wait states.
  unsigned tenure() const { return burst_max + 1 + wait_states; }
  // The first round waits for a third channel's tenure only where that channel can ask again in
  // time for its own turn: N >= 4, or N = 3 with D >= 2. Elsewhere it is an idle arbiter's
  // sample, GRANT and grant pulse.
  bool first_round_waits_for_owner() const { return nreq >= 4 || (nreq == 3 && gate_div >= 2); }

  // P = max(3D, T + D): sample, GRANT and pulse, or the release at g + T + 1 missed by an enabled
  // cycle at g + T, the next one D later.
  unsigned round() const { return larger(3 * gate_div, tenure() + gate_div); }
  // F = max(3D, T + D - 1): the other requester sampled in the cycle after the previous grant.
  unsigned first_round() const {
    return first_round_waits_for_owner() ? larger(3 * gate_div, tenure() + gate_div - 1)
                                         : 3 * gate_div;
  }
  // L_RG = (N - 1) * P + F.
  unsigned request_to_grant() const { return (nreq - 1) * round() + first_round(); }
  // L_AI: an abort the cycle after the sample waits for the grant (at most 2D after the sample
  // with no owner, T + D - 1 after a previous owner's grant), hands it back in one OWN cycle,
  // and busy falls in the next.
  unsigned abort_to_idle() const {
    return nreq == 1 ? 2 * gate_div + 1 : larger(2 * gate_div + 1, tenure() + gate_div);
  }

  // Steady gating: every enabled cycle on one grid of D, P = D * max(3, ceil((T + 1) / D)).
  unsigned steady_round() const {
    return gate_div * larger(3, (tenure() + 1 + gate_div - 1) / gate_div);
  }
  unsigned steady_first_round() const {
    return first_round_waits_for_owner() ? larger(3 * gate_div, steady_round() - gate_div)
                                         : 3 * gate_div;
  }
  unsigned steady_request_to_grant() const {
    return (nreq - 1) * steady_round() + steady_first_round();
  }
  unsigned steady_abort_to_idle() const {
    return nreq == 1 ? 2 * gate_div + 1 : steady_round() - gate_div + 1;
  }
};

class TestFailure : public std::runtime_error {
 public:
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

struct GrantRecord {
  uint64_t cycle;
  unsigned requester;
  int64_t latency;      // cycles from REQ to the grant taken, -1 if the REQ was not seen
  bool bound_applies;   // every tenure in the wait within T: L_RG holds, whatever cg_en did
  bool steady_applies;  // and cg_en high since T + D cycles before the REQ: the steady figure
};

// An abort of a busy requester (REQ, WAIT or OWN) and the cycle it is back in IDLE, where the
// channel's busy falls.
struct AbortRecord {
  uint64_t cycle;
  unsigned requester;
  unsigned state;       // requester state in the abort cycle
  int64_t latency;      // cycles from the abort to the first IDLE cycle
  bool bound_applies;   // tenures within T, and the channel acted on the abort as specified
};

struct CycleRecord {
  uint64_t cycle;
  PairInputs in;
  PairSignals dut;
  PairSignals ref;
  bool compared;
};

// Events the random tests must reach, so that a quiet run cannot pass.
struct BenchCoverage {
  uint64_t grants_taken = 0;
  uint64_t grants_dropped = 0;
  uint64_t cancels_in_wait = 0;
  uint64_t cancels_in_req = 0;
  uint64_t aborts_while_taken = 0;
  uint64_t resets_in_operation = 0;
  uint64_t cg_en_falls = 0;
  uint64_t all_pending = 0;
  uint64_t grants_waiting_for_owner = 0;
  // Arbiter IDLE, nobody in WAIT, a pending bit of a requester in REQ: left by an abort in REQ
  // while a stale sample of the same requester was still taken.
  uint64_t pending_left_in_req = 0;
  std::vector<uint64_t> cancels_in_wait_by_phase;
  std::vector<uint64_t> cg_en_falls_by_phase;
};

class ArbBench {
 public:
  ArbBench(int argc, char** argv, const std::string& name, unsigned burst_max);
  ~ArbBench();

  unsigned nreq() const { return model_.nreq(); }
  unsigned gate_div() const { return model_.gate_div(); }
  uint32_t mask() const { return mask_; }
  const LatencyFigures& figures() const { return figures_; }
  uint64_t now() const { return now_; }
  unsigned phase() const { return model_.phase(); }
  bool comparing() const { return comparing_; }

  // Signals of the coming cycle that do not depend on its inputs (cancel reads as 0).
  PairSignals peek() const;
  // One clock cycle with these pins; returns what was driven and seen in it.
  CycleRecord cycle(const PairInputs& in);
  // rst_n low for the given number of cycles, other pins as given.
  void reset(unsigned cycles, const PairInputs& during = PairInputs());

  [[noreturn]] void fail(const std::string& why);
  void check(bool condition, const std::string& why) {
    if (!condition) fail(why);
  }

  void set_watchdog(uint64_t limit) { watchdog_limit_ = limit; }
  void keep_history(bool keep) { keep_history_ = keep; }
  const std::vector<CycleRecord>& history() const { return history_; }
  void clear_history() { history_.clear(); }

  std::vector<GrantRecord> grants;
  std::vector<AbortRecord> aborts;
  BenchCoverage coverage;
  int64_t worst_latency_checked = -1;  // over grants where L_RG applies, any cg_en pattern
  int64_t worst_latency_steady = -1;   // over grants where the steady figure applies
  int64_t worst_abort_checked = -1;    // over aborts where L_AI applies, any cg_en pattern

 private:
  PairSignals read_dut() const;
  void compare(const PairSignals& dut, const PairSignals& ref);
  void spec_checks(const PairInputs& in, const PairSignals& dut);
  void bookkeeping(const PairInputs& in, const PairSignals& sig);
  void print_trace() const;

  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vzdma_arb_pair> top_;
  ArbPairModel model_;
  LatencyFigures figures_;
  uint32_t mask_;
  uint64_t now_ = 0;
  bool comparing_ = false;
  std::deque<CycleRecord> trace_;
  bool keep_history_ = false;
  std::vector<CycleRecord> history_;

  // Step-enable checks.
  bool prev_valid_ = false;
  bool prev_cg_en_ = true;
  uint64_t last_enabled_ = 0;
  // Latency bookkeeping: cycle of the REQ per requester, and from when the bound's premises hold.
  std::vector<int64_t> req_cycle_;
  std::vector<int64_t> abort_cycle_;
  std::vector<unsigned> abort_state_;
  std::vector<unsigned> abort_own_;  // OWN cycles since the abort
  std::vector<uint64_t> wait_run_;
  std::vector<uint64_t> own_run_;
  int64_t cg_steady_since_ = 0;
  int64_t tenure_ok_since_ = 0;
  uint64_t watchdog_limit_ = 0;
};

// The channel side of each requester as the specification describes it: one request per burst,
// an abort honoured at once or remembered while taken, a remembered abort ending the tenure in its
// first cycle, and a tenure of at most T cycles; or, in wild mode, free random pins.
struct ChannelConfig {
  double p_need = 0.1;
  double p_abort = 0.0;
  bool hold_abort = false;
  unsigned tenure_min = 1;
  unsigned tenure_max = 17;
  bool wild = false;
  double p_wild_need = 0.3;
  double p_wild_abort = 0.1;
  double p_wild_end = 0.2;
  unsigned wild_tenure_cap = 40;
};

class Channels {
 public:
  Channels(unsigned nreq, std::mt19937_64& rng);
  void reset();
  // Sets need, abort and burst_end from the coming cycle's signals; extra_abort adds aborts.
  void drive(const PairSignals& sig, PairInputs& in, uint32_t extra_abort = 0);

  ChannelConfig config;
  std::vector<bool> want;  // a directed request: need while IDLE until the REQ is seen
  uint64_t handed_back = 0;

 private:
  bool chance(double probability);
  unsigned nreq_;
  std::mt19937_64& rng_;
  std::vector<bool> remembered_;
  std::vector<unsigned> own_count_;
  std::vector<unsigned> tenure_;
};

#endif
