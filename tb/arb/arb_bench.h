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

// Figures of the specification's section "Latency", for a zero-wait slave and cg_en high. Inline
// so that the state-space search checks the very formulas the lockstep bench asserts.
struct LatencyFigures {
  unsigned nreq;
  unsigned gate_div;
  unsigned burst_max;
  // T: the longest tenure, B beats and the last data phase.
  unsigned tenure() const { return burst_max + 1; }
  // P = D * max(3, ceil((B + 2) / D)): the longest arbitration round.
  unsigned round() const {
    const unsigned span = (burst_max + 2 + gate_div - 1) / gate_div;
    return gate_div * (span > 3 ? span : 3);
  }
  // The first round F waits for a previous owner granted D before another requester's sample
  // (P - D) only where a third channel can be that owner and still ask again in time: N >= 4, or
  // N = 3 with D >= 2. Elsewhere it is an idle arbiter's sample, grant and pulse (3D).
  bool first_round_waits_for_owner() const { return nreq >= 4 || (nreq == 3 && gate_div >= 2); }
  unsigned first_round() const {
    const unsigned idle = 3 * gate_div;
    const unsigned owner = round() - gate_div;
    return (first_round_waits_for_owner() && owner > idle) ? owner : idle;
  }
  // L_RG = (N - 1) * P + F.
  unsigned request_to_grant() const { return (nreq - 1) * round() + first_round(); }
  // L_AI: an abort just after the sample waits for the grant, hands it back in one cycle, and
  // busy falls in the next; 2D + 1 with no other owner at N = 1, P - D + 1 otherwise.
  unsigned abort_to_idle() const {
    return nreq == 1 ? 2 * gate_div + 1 : round() - gate_div + 1;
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
  bool bound_applies;   // cg_en steadily high and tenures within T around the wait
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
  BenchCoverage coverage;
  int64_t worst_latency_checked = -1;  // over grants where the bound applies
  int64_t worst_latency_loose = -1;    // cg_en high only from REQ to grant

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
