// Unit tests of zdma_arb with its requesters, each checked every cycle against the reference model;
// one binary per parameter corner, the test chosen by its arguments.
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <limits>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "arb_bench.h"

namespace {

constexpr unsigned kBurstMax = 16;

bool bit(uint32_t vector, unsigned idx) { return (vector >> idx) & 1u; }

struct TestContext {
  ArbBench& bench;
  std::mt19937_64 rng;
  uint64_t cycles;
};

PairInputs running(bool cg_en = true) {
  PairInputs in;
  in.rst_n = true;
  in.cg_en = cg_en;
  return in;
}

bool quiet(const PairSignals& sig) {
  return sig.hs_state == 0 && sig.arb_state == ARB_IDLE && sig.pending == 0;
}

// Runs cycles with the channels driving until the coming cycle satisfies the predicate; the
// coming cycle is left for the caller to drive.
void run_until(ArbBench& bench, Channels& channels,
               const std::function<bool(const PairSignals&)>& done, uint64_t timeout,
               const std::string& what, bool cg_en = true) {
  for (uint64_t count = 0;; ++count) {
    const PairSignals sig = bench.peek();
    if (done(sig)) return;
    if (count >= timeout) bench.fail("timed out after " + std::to_string(timeout) +
                                     " cycles waiting for " + what);
    PairInputs in = running(cg_en);
    channels.drive(sig, in);
    bench.cycle(in);
  }
}

// One cycle with the channels driving, plus extra need and abort bits.
CycleRecord step(ArbBench& bench, Channels& channels, uint32_t need = 0, uint32_t abort = 0,
                 bool cg_en = true) {
  PairInputs in = running(cg_en);
  channels.drive(bench.peek(), in, abort);
  in.need |= need;
  return bench.cycle(in);
}

void quiesce(ArbBench& bench, Channels& channels) {
  std::fill(channels.want.begin(), channels.want.end(), false);
  run_until(bench, channels, quiet, 4 * bench.figures().request_to_grant() + 200,
            "every requester idle and nothing pending");
}

void fresh_start(ArbBench& bench, Channels& channels) {
  channels.reset();
  bench.reset(2);
  channels.config = ChannelConfig();
  channels.config.p_need = 0.0;
  channels.config.tenure_min = bench.figures().tenure();
  channels.config.tenure_max = bench.figures().tenure();
}

// Waits for the coming cycle to have the given step-enable phase (cg_en high throughout).
void wait_phase(ArbBench& bench, Channels& channels, unsigned phase) {
  run_until(bench, channels, [&](const PairSignals&) { return bench.phase() == phase; },
            bench.gate_div() + 1, "phase " + std::to_string(phase));
}

// ---------------------------------------------------------------------------------------------
// Cycle diagrams of the specification, section "Cycle diagrams", typed in as expected values.

struct DiagramRow {
  std::string signal;
  std::string cells;
};

uint32_t parse_cell(ArbBench& bench, const std::string& signal, const std::string& cell) {
  static const std::map<std::string, uint32_t> names = {
      {".", 0},         {"^", 1},         {"1", 1},          {"IDLE", 0}, {"REQ", HS_REQ},
      {"WAIT", HS_WAIT}, {"OWN", HS_OWN}, {"SAMP", ARB_SAMPLE}, {"GRNT", ARB_GRANT}};
  if (signal == "gnt" && cell.size() == 2 && cell[0] == 'g') return 1u << (cell[1] - '0');
  const auto found = names.find(cell);
  if (found == names.end()) bench.fail("diagram cell '" + cell + "' not understood");
  return found->second;
}

uint32_t diagram_value(ArbBench& bench, const std::string& signal, const CycleRecord& rec) {
  if (signal == "step_en") return rec.dut.step_en;
  if (signal == "hs_state") return rec.dut.hs(0);
  if (signal == "hs1") return rec.dut.hs(1);
  if (signal == "pending") return bit(rec.dut.pending, 0);
  if (signal == "taken") return bit(rec.dut.taken, 0);
  if (signal == "cancel") return bit(rec.dut.cancel, 0);
  if (signal == "own[0]") return bit(rec.dut.own, 0);
  if (signal == "arb_state") return rec.dut.arb_state;
  if (signal == "gnt") return rec.dut.gnt;
  if (signal == "abort") return bit(rec.in.abort, 0);
  if (signal == "burst_end") return bit(rec.in.burst_end, 0);
  bench.fail("diagram row '" + signal + "' not understood");
}

void check_diagram(ArbBench& bench, const std::string& title, uint64_t base,
                   const std::vector<int>& columns, const std::vector<DiagramRow>& rows) {
  for (const DiagramRow& row : rows) {
    std::istringstream cells(row.cells);
    std::string cell;
    size_t column = 0;
    while (cells >> cell) {
      if (column >= columns.size()) bench.fail("diagram '" + title + "' row too long");
      const uint64_t when = base + columns[column];
      const auto& hist = bench.history();
      const auto rec = std::find_if(hist.begin(), hist.end(),
                                    [&](const CycleRecord& r) { return r.cycle == when; });
      if (rec == hist.end()) bench.fail("diagram '" + title + "': cycle not recorded");
      const uint32_t expected = parse_cell(bench, row.signal, cell);
      const uint32_t seen = diagram_value(bench, row.signal, *rec);
      if (expected != seen)
        bench.fail("cycle diagram \"" + title + "\" of the specification, row " + row.signal +
                   ", diagram cycle " + std::to_string(columns[column]) + ": expected " + cell +
                   " (" + std::to_string(expected) + "), DUT " + std::to_string(seen));
      ++column;
    }
    if (column != columns.size()) bench.fail("diagram '" + title + "' row too short");
  }
  std::printf("diagram \"%s\": %zu rows match\n", title.c_str(), rows.size());
}

// Drives a one-requester diagram from cycle 0 (the first cycle after reset) and checks it.
void run_diagram(TestContext& t, const std::string& title, unsigned need_cycle,
                 const std::vector<unsigned>& abort_cycles,
                 const std::vector<unsigned>& burst_end_cycles, int first, int last,
                 const std::vector<DiagramRow>& rows) {
  ArbBench& bench = t.bench;
  bench.reset(2);
  bench.clear_history();
  bench.keep_history(true);
  const uint64_t base = bench.now();
  for (int cycle = 0; cycle <= last; ++cycle) {
    PairInputs in = running();
    const auto has = [&](const std::vector<unsigned>& list) {
      return std::find(list.begin(), list.end(), static_cast<unsigned>(cycle)) != list.end();
    };
    if (static_cast<unsigned>(cycle) == need_cycle) in.need = 1;
    if (has(abort_cycles)) in.abort = 1;
    if (has(burst_end_cycles)) in.burst_end = 1;
    bench.cycle(in);
  }
  std::vector<int> columns;
  for (int cycle = first; cycle <= last; ++cycle) columns.push_back(cycle);
  check_diagram(bench, title, base, columns, rows);
  bench.keep_history(false);
}

void diagram_grant_d1(TestContext& t) {
  run_diagram(t, "A grant at GATE_DIV 1", 0, {}, {5}, 0, 5,
              {{"step_en", "^ ^ ^ ^ ^ ^"},
               {"hs_state", "IDLE REQ WAIT WAIT WAIT OWN"},
               {"pending", ". . 1 1 1 ."},
               {"arb_state", "IDLE IDLE IDLE SAMP GRNT IDLE"},
               {"taken", ". . . 1 1 ."},
               {"gnt", ". . . . 1 ."}});
}

void diagram_grant_d2(TestContext& t) {
  run_diagram(t, "A grant at GATE_DIV 2, request in an enabled cycle", 1, {}, {9}, 2, 9,
              {{"step_en", "^ . ^ . ^ . ^ ."},
               {"hs_state", "REQ WAIT WAIT WAIT WAIT WAIT WAIT OWN"},
               {"pending", ". 1 1 1 1 1 1 ."},
               {"arb_state", "IDLE IDLE IDLE SAMP SAMP GRNT GRNT IDLE"},
               {"gnt", ". . . . . . 1 ."}});
}

void diagram_abort_en_low(TestContext& t) {
  run_diagram(t, "An abort before the sample, in an enable-low cycle", 1, {3}, {}, 2, 5,
              {{"step_en", "^ . ^ ."},
               {"hs_state", "REQ WAIT IDLE IDLE"},
               {"abort", ". 1 . ."},
               {"cancel", ". 1 . ."},
               {"pending", ". 1 . ."},
               {"arb_state", "IDLE IDLE IDLE IDLE"}});
}

void diagram_abort_sample(TestContext& t) {
  run_diagram(t, "An abort in the sample cycle", 0, {2}, {}, 1, 7,
              {{"step_en", ". ^ . ^ . ^ ."},
               {"hs_state", "REQ WAIT IDLE IDLE IDLE IDLE IDLE"},
               {"abort", ". 1 . . . . ."},
               {"pending", ". 1 . . . . ."},
               {"arb_state", "IDLE IDLE SAMP SAMP GRNT GRNT IDLE"},
               {"taken", ". . 1 1 1 1 ."},
               {"gnt", ". . . . . 1 ."}});
}

void diagram_abort_after_sample(TestContext& t) {
  run_diagram(t, "An abort after the sample", 0, {3}, {7}, 1, 8,
              {{"step_en", ". ^ . ^ . ^ . ^"},
               {"hs_state", "REQ WAIT WAIT WAIT WAIT WAIT OWN IDLE"},
               {"abort", ". . 1 . . . . ."},
               {"arb_state", "IDLE IDLE SAMP SAMP GRNT GRNT IDLE IDLE"},
               {"taken", ". . 1 1 1 1 . ."},
               {"gnt", ". . . . . 1 . ."},
               {"burst_end", ". . . . . . 1 ."}});
}

// Channel 0 owns cycles 1 to 17 after a grant in cycle 0; channel 1 waits in GRANT for it.
void diagram_overlap(TestContext& t) {
  ArbBench& bench = t.bench;
  Channels channels(bench.nreq(), t.rng);
  fresh_start(bench, channels);
  bench.clear_history();
  bench.keep_history(true);
  step(bench, channels, 0x3);  // both request in the same cycle; the pointer is at 0
  run_until(bench, channels, [](const PairSignals& sig) { return bit(sig.grant_take, 0); }, 20,
            "the grant of channel 0");
  const uint64_t base = bench.now();
  for (int count = 0; count < 20; ++count) step(bench, channels);
  check_diagram(bench, "Arbitration overlapped with another tenure", base,
                {0, 1, 2, 3, 4, 5, 17, 18, 19},
                {{"step_en", "^ . ^ . ^ . . ^ ."},
                 {"own[0]", ". 1 1 1 1 1 1 . ."},
                 {"hs1", "WAIT WAIT WAIT WAIT WAIT WAIT WAIT WAIT OWN"},
                 {"arb_state", "GRNT IDLE IDLE SAMP SAMP GRNT GRNT GRNT IDLE"},
                 {"gnt", "g0 . . . . . . g1 ."}});
  bench.keep_history(false);
}

// ---------------------------------------------------------------------------------------------
// Grant order and latency.

// All requesters raise need together so that every REQ falls in a cycle of the given phase,
// starting from a quiet pair whose pointer is at first. Checks the order and each grant's cycle:
// sample at the first enabled cycle after the REQ, grant 2D later, then one grant per round P.
std::vector<int64_t> all_at_once(TestContext& t, Channels& channels, unsigned phase,
                                 unsigned first) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned div = bench.gate_div();
  const LatencyFigures& fig = bench.figures();
  quiesce(bench, channels);
  bench.check(bench.peek().pointer == first, "pointer not at the requester the test set up");
  wait_phase(bench, channels, (phase + div - 1) % div);
  step(bench, channels, bench.mask());
  const uint64_t req_cycle = bench.now();
  bench.check(bench.peek().req == bench.mask(), "not every requester in REQ together");
  const size_t grants_before = bench.grants.size();
  run_until(bench, channels,
            [&](const PairSignals&) { return bench.grants.size() - grants_before == nreq; },
            fig.request_to_grant() + 4 * fig.round(), "every requester granted");
  const unsigned sample_offset = phase == 0 ? div : div - phase;
  std::vector<int64_t> latencies;
  for (unsigned order = 0; order < nreq; ++order) {
    const GrantRecord& grant = bench.grants[grants_before + order];
    const unsigned expected_requester = (first + order) % nreq;
    const uint64_t expected_cycle =
        req_cycle + sample_offset + 2 * div + order * fig.steady_round();
    if (grant.requester != expected_requester)
      bench.fail("grant " + std::to_string(order) + " went to requester " +
                 std::to_string(grant.requester) + ", round robin from " + std::to_string(first) +
                 " gives " + std::to_string(expected_requester));
    if (grant.cycle != expected_cycle || grant.latency != int64_t(expected_cycle - req_cycle))
      bench.fail("grant " + std::to_string(order) + " to requester " +
                 std::to_string(grant.requester) + " after " + std::to_string(grant.latency) +
                 " cycles, the specification gives " +
                 std::to_string(expected_cycle - req_cycle));
    if (grant.latency > static_cast<int64_t>(fig.request_to_grant()))
      bench.fail("latency above L_RG in the all-at-once round");
    latencies.push_back(grant.latency);
  }
  return latencies;
}

// Moves the pointer to first by serving requester first-1 alone.
void set_pointer(TestContext& t, Channels& channels, unsigned first) {
  ArbBench& bench = t.bench;
  quiesce(bench, channels);
  if (bench.peek().pointer == first) return;
  channels.want[(first + bench.nreq() - 1) % bench.nreq()] = true;
  step(bench, channels);
  quiesce(bench, channels);
}

// The specification's scenario: channel N-1 takes a grant in cycle t-D; channel 1 is sampled in
// cycle t, in which channel 0 requests; channels 1 .. N-2 and N-1 again are served first. With
// cg_rise, cg_en is low up to the grant of channel N-1 (every cycle enabled) and high from the
// next cycle on, in which channel 1 is sampled and channel 0 requests.
int64_t overlap_scenario(TestContext& t, bool cg_rise = false) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned div = bench.gate_div();
  const unsigned last = nreq - 1;
  Channels channels(nreq, t.rng);
  fresh_start(bench, channels);
  channels.want[last] = true;
  bool others_asked = false;
  int64_t victim_need = -1;
  uint64_t last_grant = 0;
  const size_t grants_before = bench.grants.size();
  const uint64_t limit = bench.now() + 2 * bench.figures().request_to_grant() + 200;
  for (;;) {
    const PairSignals sig = bench.peek();
    if (!others_asked && sig.arb_state == ARB_SAMPLE && sig.winner == last) {
      for (unsigned idx = 1; idx < last; ++idx) channels.want[idx] = true;
      others_asked = true;
    }
    if (victim_need < 0 && bit(sig.grant_take, last)) {
      last_grant = bench.now();
      victim_need = static_cast<int64_t>(last_grant + (cg_rise ? 0 : div - 1));
      channels.want[last] = true;  // asks again after its first tenure
    }
    PairInputs in = running(!cg_rise || victim_need < 0 || bench.now() > last_grant);
    channels.drive(sig, in);
    if (static_cast<int64_t>(bench.now()) == victim_need) in.need |= 1;
    bench.cycle(in);
    const auto victim = std::find_if(bench.grants.begin() + grants_before, bench.grants.end(),
                                     [](const GrantRecord& g) { return g.requester == 0; });
    if (victim != bench.grants.end()) break;
    if (bench.now() > limit) bench.fail("overlap scenario: requester 0 never granted");
  }
  // The order the scenario relies on: N-1, then 1 .. N-2, then N-1 again, then 0.
  std::vector<unsigned> expected = {last};
  for (unsigned idx = 1; idx < last; ++idx) expected.push_back(idx);
  expected.push_back(last);
  expected.push_back(0);
  bench.check(bench.grants.size() - grants_before == expected.size(),
              "overlap scenario: unexpected number of grants");
  for (size_t pos = 0; pos < expected.size(); ++pos) {
    const GrantRecord& grant = bench.grants[grants_before + pos];
    if (grant.requester != expected[pos])
      bench.fail("overlap scenario: grant " + std::to_string(pos) + " to requester " +
                 std::to_string(grant.requester) + ", expected " + std::to_string(expected[pos]));
  }
  const GrantRecord& victim = bench.grants.back();
  bench.check(victim.latency >= 0 &&
                  victim.cycle - victim.latency == last_grant + (cg_rise ? 1 : div),
              "overlap scenario: requester 0 did not request in the cycle of the sample");
  return victim.latency;
}

// Random traffic with every tenure within T and cg_en high; the bench checks each grant against
// L_RG and keeps the worst.
void latency_search(TestContext& t, uint64_t cycles) {
  ArbBench& bench = t.bench;
  Channels channels(bench.nreq(), t.rng);
  fresh_start(bench, channels);
  const unsigned tenure = bench.figures().tenure();
  const uint64_t end = bench.now() + cycles;
  while (bench.now() < end) {
    const double needs[] = {0.02, 0.2, 1.0, 1.0};
    channels.config.p_need = needs[t.rng() % 4];
    channels.config.p_abort = (t.rng() % 4 == 0) ? 0.01 : 0.0;
    channels.config.hold_abort = t.rng() % 2;
    channels.config.tenure_min = (t.rng() % 3 == 0) ? 1 : tenure;
    channels.config.tenure_max = tenure;
    const uint64_t segment = 500 + t.rng() % 4000;
    for (uint64_t count = 0; count < segment; ++count) step(bench, channels);
  }
}

// ---------------------------------------------------------------------------------------------
// Tests.

void test_diagram_grant(TestContext& t) {
  ArbBench& bench = t.bench;
  bench.check(bench.nreq() == 1, "the grant diagrams are for one requester");
  if (bench.gate_div() == 1)
    diagram_grant_d1(t);
  else if (bench.gate_div() == 2)
    diagram_grant_d2(t);
  else
    bench.fail("the grant diagrams are for GATE_DIV 1 and 2");
}

void test_all_at_once(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned div = bench.gate_div();
  const LatencyFigures& fig = bench.figures();
  Channels channels(nreq, t.rng);
  fresh_start(bench, channels);
  // One round per phase of the REQ cycle, each from another pointer position.
  for (unsigned phase = 0; phase < div; ++phase) {
    const unsigned first = (phase * 7) % nreq;
    set_pointer(t, channels, first);
    const std::vector<int64_t> latencies = all_at_once(t, channels, phase, first);
    std::printf("all %u at once, REQ in phase %u, pointer %u, order from %u: latencies", nreq,
                phase, first, first);
    for (int64_t latency : latencies) std::printf(" %lld", static_cast<long long>(latency));
    std::printf("\n");
    if (phase == 0) {
      const int64_t last_formula = 3 * div + (nreq - 1) * fig.steady_round();
      std::printf("last requester: measured %lld, steady gating 3D + (N-1)P = %lld, steady "
                  "figure %u, L_RG %u\n",
                  static_cast<long long>(latencies.back()), static_cast<long long>(last_formula),
                  fig.steady_request_to_grant(), fig.request_to_grant());
      bench.check(latencies.back() == last_formula, "last latency differs from 3D + (N-1)P");
      if (nreq == 16 && div == 8)
        bench.check(latencies.back() == fig.steady_request_to_grant(),
                    "at NREQ 16, GATE_DIV 8 the last of all 16 must wait exactly the steady "
                    "figure");
    }
  }
}

// Steady gating: cg_en high throughout, the tighter figure of the specification reached by the
// all-at-once round and the overlap scenario; L_RG itself is checked on every grant by the bench.
void test_latency(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned div = bench.gate_div();
  const LatencyFigures& fig = bench.figures();
  const int64_t bound = fig.steady_request_to_grant();
  std::printf("steady-gating figure at NREQ %u, GATE_DIV %u, BURST_MAX %u: T = %u, P = %u, "
              "figure %lld (L_RG over every cg_en pattern %u)\n",
              nreq, div, fig.burst_max, fig.tenure(), fig.steady_round(),
              static_cast<long long>(bound), fig.request_to_grant());
  int64_t reached = -1;
  if (nreq == 1) {
    Channels channels(nreq, t.rng);
    fresh_start(bench, channels);
    for (unsigned phase = 0; phase < div; ++phase) {
      const std::vector<int64_t> latency = all_at_once(t, channels, phase, 0);
      const int64_t expected = (phase == 0 ? div : div - phase) + 2 * div;
      std::printf("REQ in phase %u: measured %lld, expected %lld\n", phase,
                  static_cast<long long>(latency[0]), static_cast<long long>(expected));
      reached = std::max(reached, latency[0]);
    }
  } else {
    Channels channels(nreq, t.rng);
    fresh_start(bench, channels);
    const std::vector<int64_t> together = all_at_once(t, channels, 0, 0);
    const int64_t together_formula = 3 * div + (nreq - 1) * fig.steady_round();
    std::printf("all at once in an enabled cycle: last measured %lld, 3D + (N-1)P = %lld\n",
                static_cast<long long>(together.back()), static_cast<long long>(together_formula));
    bench.check(together.back() == together_formula,
                "all-at-once latency differs from 3D + (N-1)P");
    reached = together.back();
    // Where F = max(3D, P - D), the overlap scenario gives P - D for the first round; elsewhere
    // all requesters at once reach the figure with F = 3D.
    if (fig.first_round_waits_for_owner()) {
      const int64_t overlap = overlap_scenario(t);
      const int64_t overlap_formula = nreq * fig.steady_round() - div;
      std::printf("overlap scenario: measured %lld, (N-1)P + P - D = %lld\n",
                  static_cast<long long>(overlap), static_cast<long long>(overlap_formula));
      bench.check(overlap == overlap_formula, "overlap scenario latency differs from (N-1)P + P-D");
      reached = std::max(reached, overlap);
    }
    if (div == 2) diagram_overlap(t);
  }
  std::printf("directed worst case with cg_en held high: measured %lld, formula %lld\n",
              static_cast<long long>(reached), static_cast<long long>(bound));
  bench.check(reached <= bound, "a directed scenario exceeds the steady-gating figure");
  bench.check(reached == bound, "the directed scenarios do not reach the steady-gating figure");
  // The random search reports its own worst case, apart from the directed scenarios.
  bench.worst_latency_checked = -1;
  bench.worst_latency_steady = -1;
  const uint64_t grants_before = bench.coverage.grants_taken;
  latency_search(t, t.cycles ? t.cycles : 100000);
  std::printf("random worst case (tenures <= T, cg_en high): measured %lld over %llu grants, "
              "formula %lld; L_RG %u\n",
              static_cast<long long>(bench.worst_latency_steady),
              static_cast<unsigned long long>(bench.coverage.grants_taken - grants_before),
              static_cast<long long>(bound), fig.request_to_grant());
  bench.check(bench.worst_latency_steady >= 0, "no grant measured in the latency search");
}

// The overlap scenario with cg_en rising in the cycle after the current owner's grant: that grant
// was given off the divider grid that starts with cg_en high, so the first grant after the request
// waits for the first enabled cycle at or after the release, D * ceil(T / D) after the request,
// instead of P - D. The exact figure follows from the tables of the request handshake. The request
// lies outside the premise of the steady-gating figure, and the bench holds it to L_RG.
void test_latency_cg_rise(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned div = bench.gate_div();
  const LatencyFigures& fig = bench.figures();
  bench.check(nreq >= 4, "the overlap scenario needs at least four requesters");
  const int64_t measured = overlap_scenario(t, true);
  const unsigned release = div * ((fig.tenure() + div - 1) / div);
  const int64_t expected = std::max(2 * div, release) + (nreq - 1) * fig.steady_round();
  std::printf("cg_en rising after the owner's grant: measured %lld, from the tables %lld, "
              "steady figure %u, L_RG %u\n",
              static_cast<long long>(measured), static_cast<long long>(expected),
              fig.steady_request_to_grant(), fig.request_to_grant());
  bench.check(measured == expected, "latency differs from the handshake tables");
  bench.check(measured <= static_cast<int64_t>(fig.request_to_grant()),
              "the wait exceeds L_RG");
}

// ---------------------------------------------------------------------------------------------
// The worst case over every cg_en pattern: cg_en switched by the adversary of the specification's
// derivation. Before the first grant it is low (every cycle enabled) up to cycle rise and high
// from it; from each grant taken in cycle g it is low in g .. g+T-1, so that the arbiter samples in
// g+1 and an enabled cycle falls in g+T while the owner still holds the bus, and high from g+T,
// so that the next enabled cycle, where the grant goes out, is g+T+D.
struct WorstGating {
  int64_t rise = std::numeric_limits<int64_t>::max();
  int64_t last_grant = -1;
  unsigned tenure = 0;
  bool cg_en(uint64_t now) const {
    const int64_t cycle = static_cast<int64_t>(now);
    return last_grant < 0 ? cycle >= rise : cycle - last_grant >= static_cast<int64_t>(tenure);
  }
};

// One cycle under the adversary's gating, the channels driving plus extra need and abort bits.
CycleRecord worst_step(ArbBench& bench, Channels& channels, WorstGating& gating,
                       uint32_t need = 0, uint32_t abort = 0) {
  const PairSignals sig = bench.peek();
  if (sig.grant_take != 0) gating.last_grant = static_cast<int64_t>(bench.now());
  PairInputs in = running(gating.cg_en(bench.now()));
  channels.drive(sig, in, abort);
  in.need |= need;
  return bench.cycle(in);
}

void print_reach(ArbBench& bench, const char* what, int64_t measured, int64_t formula) {
  std::printf("%s, cg_en switching: measured %lld, formula %lld\n", what,
              static_cast<long long>(measured), static_cast<long long>(formula));
  bench.check(measured <= formula, std::string(what) + " exceeds its formula");
  bench.check(measured == formula, std::string(what) + " does not reach its formula");
}

// Request-to-grant. Where the first round waits for a third channel (N >= 4, N = 3 with D >= 2):
// channel N-1 takes a grant in g, channels 1 .. N-2 are pending, channel 0 is in REQ in g+1 when
// channel 1 is sampled; then 1 .. N-2, N-1 again (it asks again after its tenure) and 0, each
// grant T+D after the one before: (T+D-1) + (N-1)(T+D). Elsewhere every channel is in REQ in one
// enabled cycle r with cg_en high from r: channel 0's grant is 3D later, each next one T+D later,
// channel N-1 last: 3D + (N-1)(T+D).
int64_t reach_request_to_grant(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned last = nreq - 1;
  const LatencyFigures& fig = bench.figures();
  Channels channels(nreq, t.rng);
  fresh_start(bench, channels);
  WorstGating gating;
  gating.tenure = fig.tenure();
  const size_t grants_before = bench.grants.size();
  const uint64_t limit = bench.now() + 2 * fig.request_to_grant() + 200;
  const bool third_channel = fig.first_round_waits_for_owner();
  unsigned victim = last;
  std::vector<unsigned> order;
  if (third_channel) {
    victim = 0;
    channels.want[last] = true;
    bool others_asked = false;
    bool victim_asked = false;
    for (;;) {
      const PairSignals sig = bench.peek();
      if (!others_asked && sig.arb_state == ARB_SAMPLE && sig.winner == last) {
        for (unsigned idx = 1; idx < last; ++idx) channels.want[idx] = true;
        others_asked = true;
      }
      uint32_t need = 0;
      if (!victim_asked && bit(sig.grant_take, last)) {
        need = 1;  // in REQ in g+1
        channels.want[last] = true;
        victim_asked = true;
      }
      worst_step(bench, channels, gating, need);
      if (bench.grants.size() > grants_before && bench.grants.back().requester == victim) break;
      if (bench.now() > limit) bench.fail("request-to-grant scenario: requester 0 never granted");
    }
    order.push_back(last);
    for (unsigned idx = 1; idx < last; ++idx) order.push_back(idx);
    order.push_back(last);
    order.push_back(0);
  } else {
    // Two cycles with cg_en low, the second with every need high: all in REQ in cycle r, which
    // is enabled, and cg_en high from r on.
    worst_step(bench, channels, gating);
    gating.rise = static_cast<int64_t>(bench.now()) + 1;
    worst_step(bench, channels, gating, bench.mask());
    while (bench.grants.size() - grants_before < nreq) {
      worst_step(bench, channels, gating);
      if (bench.now() > limit) bench.fail("request-to-grant scenario: not every requester granted");
    }
    for (unsigned idx = 0; idx < nreq; ++idx) order.push_back(idx);
  }
  bench.check(bench.grants.size() - grants_before == order.size(),
              "request-to-grant scenario: unexpected number of grants");
  for (size_t pos = 0; pos < order.size(); ++pos) {
    const GrantRecord& grant = bench.grants[grants_before + pos];
    if (grant.requester != order[pos])
      bench.fail("request-to-grant scenario: grant " + std::to_string(pos) + " to requester " +
                 std::to_string(grant.requester) + ", expected " + std::to_string(order[pos]));
  }
  const GrantRecord& grant = bench.grants.back();
  bench.check(grant.requester == victim && grant.latency >= 0 && grant.bound_applies,
              "request-to-grant scenario: the last grant is not a measured one");
  return grant.latency;
}

// Abort-to-idle. N >= 2: channel N-1 takes a grant in g, channel 0 (in REQ in g) is sampled in
// g+1 and aborts in g+2; its grant comes in g+T+D, is handed back in one OWN cycle, and it is IDLE
// in g+T+D+2: T+D. N = 1: the sample in an enabled cycle s, cg_en high from s, the abort in s+1,
// the grant in s+2D, IDLE in s+2D+2: 2D+1.
int64_t reach_abort_to_idle(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned last = nreq - 1;
  const LatencyFigures& fig = bench.figures();
  Channels channels(nreq, t.rng);
  fresh_start(bench, channels);
  WorstGating gating;
  gating.tenure = fig.tenure();
  const uint64_t limit = bench.now() + 4 * fig.request_to_grant() + 200;
  if (nreq == 1) {
    channels.want[0] = true;
  } else {
    channels.want[last] = true;
  }
  bool victim_asked = nreq == 1;
  bool aborted = false;
  const size_t aborts_before = bench.aborts.size();
  for (;;) {
    const PairSignals sig = bench.peek();
    if (!victim_asked && sig.arb_state == ARB_SAMPLE && sig.winner == last) {
      channels.want[0] = true;
      victim_asked = true;
    }
    // N = 1: the coming cycle is the sample (enabled, as cg_en was low): cg_en high from it.
    if (nreq == 1 && gating.rise == std::numeric_limits<int64_t>::max() &&
        sig.arb_state == ARB_IDLE && bit(sig.pending, 0))
      gating.rise = static_cast<int64_t>(bench.now());
    uint32_t abort = 0;
    // The coming cycle is the one after the sample of channel 0: abort in it.
    if (!aborted && sig.arb_state == ARB_SAMPLE && sig.winner == 0 && sig.hs(0) == HS_WAIT) {
      abort = 1;
      aborted = true;
    }
    worst_step(bench, channels, gating, 0, abort);
    if (bench.aborts.size() > aborts_before) break;
    if (bench.now() > limit) bench.fail("abort-to-idle scenario: the abort never ended");
  }
  const AbortRecord& record = bench.aborts.back();
  bench.check(record.requester == 0 && record.state == HS_WAIT && record.bound_applies,
              "abort-to-idle scenario: the abort measured is not the one after the sample");
  return record.latency;
}

void test_latency_any_cg(TestContext& t) {
  ArbBench& bench = t.bench;
  const LatencyFigures& fig = bench.figures();
  std::printf("NREQ %u, GATE_DIV %u, BURST_MAX %u: T = %u, P = %u, F = %u, L_RG = %u, "
              "L_AI = %u\n",
              bench.nreq(), bench.gate_div(), fig.burst_max, fig.tenure(), fig.round(),
              fig.first_round(), fig.request_to_grant(), fig.abort_to_idle());
  print_reach(bench, "L_RG", reach_request_to_grant(t), fig.request_to_grant());
  print_reach(bench, "L_AI", reach_abort_to_idle(t), fig.abort_to_idle());
}

// Aborts in a WAIT cycle with step_en low before the sample, and in REQ, in every phase.
void test_abort_en_low(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned div = bench.gate_div();
  if (nreq == 1 && div == 2) diagram_abort_en_low(t);
  bench.check(div > 1, "GATE_DIV 1 has no enable-low cycle");
  Channels channels(nreq, t.rng);
  fresh_start(bench, channels);
  unsigned scenarios = 0;
  for (unsigned idx = 0; idx < nreq; ++idx) {
    const std::string who = "requester " + std::to_string(idx);
    for (int with_owner = 0; with_owner < (nreq > 1 ? 2 : 1); ++with_owner) {
      const unsigned other = (idx + 1) % nreq;
      for (unsigned phase = 1; phase < div; ++phase) {
        quiesce(bench, channels);
        if (with_owner) {
          channels.want[other] = true;
          run_until(bench, channels, [&](const PairSignals& s) { return bit(s.grant_take, other); },
                    4 * div + 4, "the grant of the owner");
        }
        wait_phase(bench, channels, div - 1);
        step(bench, channels, 1u << idx);
        // REQ now, in phase 0; WAIT from phase 1 until the sample in the next phase 0.
        for (unsigned count = 0; count < phase; ++count) step(bench, channels);
        const PairSignals before = bench.peek();
        bench.check(before.hs(idx) == HS_WAIT && !before.step_en && !bit(before.taken, idx) &&
                        bit(before.pending, idx) && before.arb_state == ARB_IDLE,
                    who + ": not in WAIT, pending and unsampled in an enable-low cycle");
        const CycleRecord aborted = step(bench, channels, 0, 1u << idx);
        bench.check(bit(aborted.dut.cancel, idx), who + ": abort with step_en low gave no cancel");
        const PairSignals after = bench.peek();
        bench.check(after.hs(idx) == HS_IDLE && !bit(after.pending, idx),
                    who + ": cancel did not return the requester to IDLE and clear pending");
        for (unsigned count = 0; count < 3 * div + 2; ++count) {
          const CycleRecord rec = step(bench, channels);
          bench.check(!bit(rec.dut.taken, idx) && !bit(rec.dut.gnt, idx) &&
                          rec.dut.hs(idx) == HS_IDLE,
                      who + ": sampled or granted after its request was cancelled");
        }
        ++scenarios;
      }
    }
    for (unsigned phase = 0; phase < div; ++phase) {
      quiesce(bench, channels);
      wait_phase(bench, channels, (phase + div - 1) % div);
      step(bench, channels, 1u << idx);
      const CycleRecord aborted = step(bench, channels, 0, 1u << idx);
      bench.check(aborted.dut.hs(idx) == HS_REQ && bit(aborted.dut.cancel, idx),
                  who + ": abort in REQ gave no cancel");
      for (unsigned count = 0; count < 3 * div + 2; ++count) {
        const CycleRecord rec = step(bench, channels);
        bench.check(rec.dut.hs(idx) == HS_IDLE && !bit(rec.dut.pending, idx) &&
                        !bit(rec.dut.taken, idx) && !bit(rec.dut.gnt, idx),
                    who + ": request aborted in REQ still pending, sampled or granted");
      }
      ++scenarios;
    }
    // The requester is served normally afterwards.
    quiesce(bench, channels);
    channels.want[idx] = true;
    run_until(bench, channels, [&](const PairSignals& s) { return bit(s.grant_take, idx); },
              bench.figures().request_to_grant() + 2, who + ": a grant after the aborts");
  }
  std::printf("aborts before the sample checked: %u\n", scenarios);
}

// Sets up requester idx pending with nobody else pending; with_owner first lets another
// requester take a grant and own the bus for T cycles. Returns with the sample cycle coming.
void up_to_sample(TestContext& t, Channels& channels, unsigned idx, bool with_owner) {
  ArbBench& bench = t.bench;
  const unsigned other = (idx + 1) % bench.nreq();
  quiesce(bench, channels);
  if (with_owner) {
    channels.want[other] = true;
    run_until(bench, channels, [&](const PairSignals& s) { return bit(s.grant_take, other); },
              4 * bench.gate_div() + 4, "the grant of the owner");
  }
  // A random phase for the REQ.
  const unsigned wait = t.rng() % bench.gate_div();
  for (unsigned count = 0; count < wait; ++count) step(bench, channels);
  channels.want[idx] = true;
  run_until(bench, channels,
            [&](const PairSignals& s) {
              return s.arb_state == ARB_IDLE && s.step_en && bit(s.pending, idx) &&
                     s.hs(idx) == HS_WAIT;
            },
            4 * bench.gate_div() + bench.figures().tenure() + 4, "the sample cycle");
}

void test_abort_sample(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  if (nreq == 1 && bench.gate_div() == 2) diagram_abort_sample(t);
  Channels channels(nreq, t.rng);
  fresh_start(bench, channels);
  unsigned scenarios = 0;
  for (unsigned idx = 0; idx < nreq; ++idx) {
    const std::string who = "requester " + std::to_string(idx);
    for (int with_owner = 0; with_owner < (nreq > 1 ? 2 : 1); ++with_owner) {
      up_to_sample(t, channels, idx, with_owner);
      const uint64_t dropped_before = bench.coverage.grants_dropped;
      const CycleRecord aborted = step(bench, channels, 0, 1u << idx);
      bench.check(bit(aborted.dut.cancel, idx) && aborted.dut.step_en,
                  who + ": abort in the sample cycle gave no cancel");
      const PairSignals sampled = bench.peek();
      bench.check(sampled.arb_state == ARB_SAMPLE && sampled.winner == idx &&
                      sampled.hs(idx) == HS_IDLE && !bit(sampled.pending, idx),
                  who + ": after an abort in the sample cycle expected SAMPLE of it, requester "
                        "IDLE, pending clear");
      unsigned pulses = 0;
      for (uint64_t count = 0; bench.peek().arb_state != ARB_IDLE; ++count) {
        bench.check(count < 4 * bench.gate_div() + bench.figures().tenure() + 4,
                    who + ": the arbiter did not return to IDLE after the dropped grant");
        const CycleRecord rec = step(bench, channels);
        bench.check(!bit(rec.dut.grant_take, idx) && !bit(rec.dut.own, idx),
                    who + ": a dropped grant was taken");
        if (bit(rec.dut.gnt, idx)) ++pulses;
      }
      bench.check(pulses == 1 && bench.coverage.grants_dropped == dropped_before + 1,
                  who + ": expected exactly one dropped grant");
      // No hang: the next request is served.
      channels.want[idx] = true;
      run_until(bench, channels, [&](const PairSignals& s) { return bit(s.grant_take, idx); },
                bench.figures().request_to_grant() + 2, who + ": a grant after the dropped one");
      ++scenarios;
    }
  }
  std::printf("aborts in the sample cycle checked: %u, grants dropped: %llu\n", scenarios,
              static_cast<unsigned long long>(bench.coverage.grants_dropped));
}

void test_abort_after_sample(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  if (nreq == 1 && bench.gate_div() == 2) diagram_abort_after_sample(t);
  Channels channels(nreq, t.rng);
  fresh_start(bench, channels);
  unsigned scenarios = 0;
  for (unsigned idx = 0; idx < nreq; ++idx) {
    const std::string who = "requester " + std::to_string(idx);
    for (int with_owner = 0; with_owner < (nreq > 1 ? 2 : 1); ++with_owner) {
      for (int hold = 0; hold < 2; ++hold) {
        channels.config.hold_abort = hold;
        // Abort k cycles after the sample, up to and including the grant cycle.
        for (unsigned offset = 1;; ++offset) {
          up_to_sample(t, channels, idx, with_owner);
          step(bench, channels);
          bool granted_early = false;
          for (unsigned count = 1; count < offset; ++count) {
            if (bit(bench.peek().grant_take, idx)) {
              granted_early = true;
              break;
            }
            step(bench, channels);
          }
          const PairSignals before = bench.peek();
          if (granted_early) {
            // Offsets beyond the grant cycle: let the tenure run out and stop.
            run_until(bench, channels, quiet, 4 * bench.figures().tenure(), "quiet");
            break;
          }
          bench.check(before.hs(idx) == HS_WAIT && bit(before.taken, idx),
                      who + ": not in WAIT and taken after the sample");
          const CycleRecord aborted = step(bench, channels, 0, 1u << idx);
          bench.check(!bit(aborted.dut.cancel, idx), who + ": cancel while taken");
          bool taken_grant = bit(aborted.dut.grant_take, idx);
          for (uint64_t count = 0; !taken_grant; ++count) {
            bench.check(count < bench.figures().request_to_grant(),
                        who + ": the grant after an abort while taken never came");
            const CycleRecord rec = step(bench, channels);
            bench.check(rec.dut.hs(idx) == HS_WAIT, who + ": left WAIT before the grant");
            taken_grant = bit(rec.dut.grant_take, idx);
          }
          // Handed back at once: OWN for exactly one cycle, with burst_end, then IDLE.
          const CycleRecord owned = step(bench, channels);
          bench.check(owned.dut.hs(idx) == HS_OWN && bit(owned.in.burst_end, idx),
                      who + ": the remembered abort did not end the tenure in its first cycle");
          const PairSignals after = bench.peek();
          bench.check(after.hs(idx) == HS_IDLE && !bit(after.pending, idx),
                      who + ": not IDLE with pending clear after the handed-back tenure");
          ++scenarios;
        }
      }
    }
  }
  std::printf("aborts after the sample checked: %u, grants handed back: %llu\n", scenarios,
              static_cast<unsigned long long>(channels.handed_back));
  bench.check(scenarios > 0, "no abort after the sample was exercised");
}

// Random channel traffic with cg_en toggling at several rates, plus cg_en dropped for one cycle
// in every phase with requests outstanding.
void test_cg_toggle(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned div = bench.gate_div();
  Channels channels(bench.nreq(), t.rng);
  fresh_start(bench, channels);
  bool cg_en = true;
  const uint64_t cycles = t.cycles ? t.cycles : 50000;
  const double rates[] = {0.5, 0.2, 0.05, 0.01};
  while (bench.now() < cycles) {
    channels.config.p_need = (t.rng() % 2) ? 0.3 : 0.05;
    channels.config.p_abort = (t.rng() % 2) ? 0.05 : 0.0;
    channels.config.hold_abort = t.rng() % 2;
    channels.config.tenure_min = 1;
    channels.config.tenure_max = bench.figures().tenure();
    const double rate = rates[t.rng() % 4];
    for (unsigned count = 0; count < 2000; ++count) {
      if (std::uniform_real_distribution<double>(0, 1)(t.rng) < rate) cg_en = !cg_en;
      PairInputs in = running(cg_en);
      channels.drive(bench.peek(), in);
      bench.cycle(in);
    }
    // cg_en low for one cycle in each phase, with requests outstanding.
    for (unsigned phase = 0; phase < div; ++phase) {
      channels.want.assign(bench.nreq(), true);
      for (unsigned count = 0; count < 3; ++count) step(bench, channels);
      wait_phase(bench, channels, phase);
      step(bench, channels, 0, 0, false);
      bench.check(bench.peek().step_en == 1, "step_en low after a cycle with cg_en low");
    }
    // With cg_en low every cycle is enabled.
    for (unsigned count = 0; count < 4 * div; ++count) {
      const CycleRecord rec = step(bench, channels, 0, 0, false);
      bench.check(rec.dut.step_en == 1, "step_en low while cg_en is low");
    }
    cg_en = true;
  }
  for (unsigned phase = 0; phase < div; ++phase)
    bench.check(bench.coverage.cg_en_falls_by_phase[phase] > 0,
                "cg_en never fell in phase " + std::to_string(phase));
  bench.check(bench.coverage.grants_taken > 0 && bench.coverage.cancels_in_wait > 0,
              "no grant or no cancel while cg_en toggled");
  std::printf("cg_en falls %llu, grants %llu, cancels in WAIT %llu\n",
              static_cast<unsigned long long>(bench.coverage.cg_en_falls),
              static_cast<unsigned long long>(bench.coverage.grants_taken),
              static_cast<unsigned long long>(bench.coverage.cancels_in_wait));
  // Every grant and abort was held to L_RG and L_AI by the bench, cg_en toggling.
  std::printf("with cg_en toggling: request-to-grant worst %lld, L_RG %u; abort-to-idle worst "
              "%lld over %zu aborts, L_AI %u\n",
              static_cast<long long>(bench.worst_latency_checked),
              bench.figures().request_to_grant(),
              static_cast<long long>(bench.worst_abort_checked), bench.aborts.size(),
              bench.figures().abort_to_idle());
  bench.check(bench.worst_latency_checked >= 0 && bench.worst_abort_checked >= 0,
              "no grant or no abort held to its bound");
}

// Random traffic on a fixed seed: channel-like segments with cg_en steady or toggling, free
// random pins, and resets in operation with random pins during reset.
void test_random(TestContext& t) {
  ArbBench& bench = t.bench;
  const unsigned nreq = bench.nreq();
  const unsigned div = bench.gate_div();
  const unsigned tenure = bench.figures().tenure();
  Channels channels(nreq, t.rng);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const auto random_pins = [&](PairInputs& in) {
    in.cg_en = t.rng() % 2;
    in.need = static_cast<uint32_t>(t.rng());
    in.abort = static_cast<uint32_t>(t.rng());
    in.burst_end = static_cast<uint32_t>(t.rng());
  };
  PairInputs during;
  random_pins(during);
  bench.reset(1 + t.rng() % 4, during);
  const uint64_t cycles = t.cycles ? t.cycles : 100000;
  bool cg_en = true;
  unsigned reset_left = 0;
  while (bench.now() < cycles) {
    const unsigned mode = t.rng() % 20;  // 0-7 steady, 8-14 toggling, 15-19 free pins
    ChannelConfig& cfg = channels.config;
    const double needs[] = {0.01, 0.1, 0.5, 1.0};
    const double aborts[] = {0.0, 0.01, 0.05, 0.2};
    const unsigned tenures[] = {1, 4, tenure, tenure};
    cfg.p_need = needs[t.rng() % 4];
    cfg.p_abort = aborts[t.rng() % 4];
    cfg.hold_abort = t.rng() % 2;
    cfg.tenure_max = tenures[t.rng() % 4];
    cfg.tenure_min = (t.rng() % 3 == 0) ? cfg.tenure_max : 1;
    cfg.wild = mode >= 15;
    cfg.p_wild_need = unit(t.rng);
    cfg.p_wild_abort = unit(t.rng) * 0.3;
    cfg.p_wild_end = unit(t.rng) * 0.5;
    const double toggle = mode >= 8 ? (t.rng() % 2 ? 0.3 : 0.03) : 0.0;
    if (mode < 8) cg_en = true;
    const uint64_t segment = 300 + t.rng() % 3000;
    for (uint64_t count = 0; count < segment; ++count) {
      PairInputs in = running(cg_en);
      if (toggle > 0.0 && unit(t.rng) < toggle) cg_en = !cg_en;
      in.cg_en = cg_en;
      if (reset_left == 0 && unit(t.rng) < 1.0 / 4000) reset_left = 1 + t.rng() % 3;
      if (reset_left > 0) {
        random_pins(in);
        in.rst_n = false;
        --reset_left;
        bench.cycle(in);
        channels.reset();
        continue;
      }
      channels.drive(bench.peek(), in);
      bench.cycle(in);
    }
  }
  const BenchCoverage& cov = bench.coverage;
  std::printf("cycles %llu: grants %llu, dropped %llu, handed back %llu, cancels in WAIT %llu, "
              "in REQ %llu, aborts while taken %llu, resets %llu, cg_en falls %llu, all pending "
              "%llu, grants waiting for the owner %llu\n",
              static_cast<unsigned long long>(bench.now()),
              static_cast<unsigned long long>(cov.grants_taken),
              static_cast<unsigned long long>(cov.grants_dropped),
              static_cast<unsigned long long>(channels.handed_back),
              static_cast<unsigned long long>(cov.cancels_in_wait),
              static_cast<unsigned long long>(cov.cancels_in_req),
              static_cast<unsigned long long>(cov.aborts_while_taken),
              static_cast<unsigned long long>(cov.resets_in_operation),
              static_cast<unsigned long long>(cov.cg_en_falls),
              static_cast<unsigned long long>(cov.all_pending),
              static_cast<unsigned long long>(cov.grants_waiting_for_owner));
  std::printf("pending bit of a requester in REQ with the arbiter IDLE and nobody in WAIT: %llu\n",
              static_cast<unsigned long long>(cov.pending_left_in_req));
  // The bench holds every grant to L_RG and every abort to L_AI, cg_en toggling or not.
  std::printf("request-to-grant: worst %lld where L_RG applies (any cg_en), L_RG %u; worst %lld "
              "with cg_en held high, steady figure %u\n",
              static_cast<long long>(bench.worst_latency_checked),
              bench.figures().request_to_grant(),
              static_cast<long long>(bench.worst_latency_steady),
              bench.figures().steady_request_to_grant());
  std::printf("abort-to-idle: worst %lld over %zu aborts, L_AI %u\n",
              static_cast<long long>(bench.worst_abort_checked), bench.aborts.size(),
              bench.figures().abort_to_idle());
  bench.check(cov.grants_taken > 0, "no grant taken");
  bench.check(cov.grants_dropped > 0, "no dropped grant");
  bench.check(channels.handed_back > 0, "no grant handed back");
  bench.check(cov.cancels_in_wait > 0 && cov.cancels_in_req > 0, "no cancel in WAIT or in REQ");
  bench.check(cov.aborts_while_taken > 0, "no abort while taken");
  bench.check(cov.resets_in_operation > 0, "no reset in operation");
  bench.check(cov.cg_en_falls > 0, "cg_en never fell");
  bench.check(cov.all_pending > 0, "never every requester pending at once");
  if (nreq > 1) bench.check(cov.grants_waiting_for_owner > 0, "no grant waited for an owner");
  for (unsigned phase = 0; phase < div; ++phase)
    bench.check(cov.cancels_in_wait_by_phase[phase] > 0,
                "no cancel in WAIT in phase " + std::to_string(phase));
  bench.check(bench.worst_latency_checked >= 0, "no grant where the latency bound applies");
  bench.check(bench.worst_abort_checked >= 0, "no abort where the abort bound applies");
}

const std::map<std::string, std::function<void(TestContext&)>>& tests() {
  static const std::map<std::string, std::function<void(TestContext&)>> table = {
      {"random", test_random},
      {"cg_toggle", test_cg_toggle},
      {"all_at_once", test_all_at_once},
      {"latency", test_latency},
      {"latency_cg_rise", test_latency_cg_rise},
      {"latency_any_cg", test_latency_any_cg},
      {"abort_en_low", test_abort_en_low},
      {"abort_sample", test_abort_sample},
      {"abort_after_sample", test_abort_after_sample},
      {"diagram_grant", test_diagram_grant},
  };
  return table;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  std::string test;
  uint64_t seed = 1;
  uint64_t cycles = 0;
  for (int arg = 1; arg + 1 < argc; ++arg) {
    const std::string key = argv[arg];
    if (key == "--name") name = argv[++arg];
    else if (key == "--test") test = argv[++arg];
    else if (key == "--seed") seed = std::strtoull(argv[++arg], nullptr, 0);
    else if (key == "--cycles") cycles = std::strtoull(argv[++arg], nullptr, 0);
  }
  const auto found = tests().find(test);
  if (name.empty() || found == tests().end()) {
    std::printf("FAIL %s: unknown test '%s'\n", name.c_str(), test.c_str());
    return 2;
  }
  try {
    ArbBench bench(argc, argv, name, kBurstMax);
    TestContext context{bench, std::mt19937_64(seed), cycles};
    std::printf("%s: test %s, NREQ %u, GATE_DIV %u, seed %llu\n", name.c_str(), test.c_str(),
                bench.nreq(), bench.gate_div(), static_cast<unsigned long long>(seed));
    found->second(context);
  } catch (const TestFailure&) {
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
