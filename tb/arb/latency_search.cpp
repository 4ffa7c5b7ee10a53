// Exhaustive latency check: the worst request-to-grant and abort-to-idle waits of the reference
// model over every state reachable from reset, against the formulas of the specification's section
// "Latency", which this check requires to be both never exceeded and reached.
#include "latency_search.h"

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <sstream>
#include <vector>

#include "arb_bench.h"
#include "arb_model.h"

namespace {

constexpr unsigned kMaxNreq = 8;
constexpr unsigned kMaxGateDiv = 15;
constexpr unsigned kMaxTenure = 31;  // own_before takes five bits
constexpr uint64_t kValid = 1ull << 63;  // no packed state is zero, the hash table's empty slot
constexpr int32_t kUnset = -3;
constexpr int32_t kOnPath = -2;
constexpr int32_t kNever = -1;
constexpr unsigned kMaxDepth = 100000;

bool bit(uint32_t vector, unsigned idx) { return (vector >> idx) & 1u; }

// The pair's registers plus the channel side: how many OWN cycles the owner has had before this
// one, whether its tenure is a grant handed back after an abort, and which waiting requesters had
// an abort while taken (the channel remembers it and hands the grant back).
struct SearchState {
  PairRegisters regs;
  unsigned own_before = 0;
  bool handback = false;
  uint32_t remembered = 0;
};

uint64_t pack(const SearchState& s) {
  uint64_t key = s.regs.phase;
  key |= uint64_t(s.regs.state) << 4;
  key |= uint64_t(s.regs.winner) << 6;
  key |= uint64_t(s.regs.pointer) << 10;
  key |= uint64_t(s.regs.pending) << 14;
  key |= uint64_t(s.regs.hs_state) << 22;
  key |= uint64_t(s.own_before) << 38;
  key |= uint64_t(s.handback) << 43;
  key |= uint64_t(s.remembered) << 44;
  return key | kValid;
}

SearchState unpack(uint64_t key) {
  SearchState s;
  s.regs.phase = key & 15u;
  s.regs.state = (key >> 4) & 3u;
  s.regs.winner = (key >> 6) & 15u;
  s.regs.pointer = (key >> 10) & 15u;
  s.regs.pending = (key >> 14) & 255u;
  s.regs.hs_state = (key >> 22) & 65535u;
  s.own_before = (key >> 38) & 31u;
  s.handback = (key >> 43) & 1u;
  s.remembered = (key >> 44) & 255u;
  return s;
}

unsigned hs_of(uint64_t key, unsigned idx) { return (key >> (22 + 2 * idx)) & 3u; }

// Open-addressing map from packed state to its index in discovery order.
class StateTable {
 public:
  StateTable() : slots_(1u << 16, 0), ids_(1u << 16, 0) {}
  // Returns the index of key, adding it with index next_id if new; sets added.
  uint32_t insert(uint64_t key, uint32_t next_id, bool& added) {
    if (2 * (count_ + 1) > slots_.size()) grow();
    size_t pos = locate(key);
    added = slots_[pos] == 0;
    if (added) {
      slots_[pos] = key;
      ids_[pos] = next_id;
      ++count_;
    }
    return ids_[pos];
  }
  bool find(uint64_t key, uint32_t& id) const {
    const size_t pos = locate(key);
    if (slots_[pos] == 0) return false;
    id = ids_[pos];
    return true;
  }

 private:
  size_t locate(uint64_t key) const {
    const size_t mask = slots_.size() - 1;
    size_t pos = (key * 0x9E3779B97F4A7C15ull) >> 20 & mask;
    while (slots_[pos] != 0 && slots_[pos] != key) pos = (pos + 1) & mask;
    return pos;
  }
  void grow() {
    std::vector<uint64_t> old_slots;
    std::vector<uint32_t> old_ids;
    old_slots.swap(slots_);
    old_ids.swap(ids_);
    slots_.assign(old_slots.size() * 2, 0);
    ids_.assign(old_slots.size() * 2, 0);
    for (size_t pos = 0; pos < old_slots.size(); ++pos) {
      if (old_slots[pos] == 0) continue;
      const size_t fresh = locate(old_slots[pos]);
      slots_[fresh] = old_slots[pos];
      ids_[fresh] = old_ids[pos];
    }
  }
  std::vector<uint64_t> slots_;
  std::vector<uint32_t> ids_;
  size_t count_ = 0;
};

struct ChannelChoice {
  bool need;
  bool abort;
  bool burst_end;
};

class Search {
 public:
  Search(const SearchCorner& corner, uint64_t max_states)
      : corner_(corner), max_states_(max_states), model_(corner.nreq, corner.gate_div),
        figures_{corner.nreq, corner.gate_div, corner.burst_max, corner.wait_states} {}

  SearchResult run();

 private:
  PairSignals signals(uint64_t key);
  // Every next state from key, one per input choice of the channels (duplicates included);
  // requesters in force_abort hold abort high where they have a choice.
  void successors(uint64_t key, uint32_t force_abort, std::vector<uint64_t>& out);
  bool explore();
  int32_t wait_to_grant(uint32_t id, unsigned idx, unsigned depth);
  int32_t taken_to_idle(uint32_t id, unsigned idx, unsigned depth);
  bool fail(const std::string& why) {
    if (result_.failure.empty()) result_.failure = why;
    return false;
  }
  bool failed() const { return !result_.failure.empty(); }

  SearchCorner corner_;
  uint64_t max_states_;
  ArbPairModel model_;
  LatencyFigures figures_;
  SearchResult result_;
  StateTable table_;
  std::vector<uint64_t> keys_;
  std::vector<uint64_t> first_edge_;
  std::vector<uint32_t> edges_;
  std::vector<int32_t> memo_;
};

PairSignals Search::signals(uint64_t key) {
  model_.load(unpack(key).regs);
  PairInputs quiet;
  quiet.rst_n = true;
  quiet.cg_en = true;
  return model_.outputs(quiet);
}

// cg_en is free in every cycle (any gating pattern, no premise on its history), or high in every
// cycle from reset on for the steady-gating figures. The channel side, as the specification has a
// channel behave: need and abort free while the requester is IDLE, REQ or WAIT; a tenure of
// 2 to T = BURST_MAX + 1 + W cycles (n beats and the last data phase, plus up to W wait states),
// so burst_end free from the second OWN cycle and forced in cycle T; a grant taken after an abort
// while taken is handed back in its first OWN cycle. An abort in OWN is not driven: it only ends
// the tenure early, which the free burst_end already covers, and in OWN the pair ignores it
// (cancel finds no pending bit).
void Search::successors(uint64_t key, uint32_t force_abort, std::vector<uint64_t>& out) {
  const SearchState now = unpack(key);
  const unsigned nreq = corner_.nreq;
  model_.load(now.regs);
  PairInputs quiet;
  quiet.rst_n = true;
  quiet.cg_en = true;
  const PairSignals sig = model_.outputs(quiet);

  std::vector<std::vector<ChannelChoice>> choices(nreq);
  for (unsigned idx = 0; idx < nreq; ++idx) {
    std::vector<ChannelChoice>& list = choices[idx];
    const bool forced = bit(force_abort, idx);
    switch (sig.hs(idx)) {
      case HS_IDLE:
        for (int need = 0; need < 2; ++need)
          for (int abort = forced ? 1 : 0; abort < 2; ++abort)
            list.push_back({bool(need), bool(abort), false});
        break;
      case HS_REQ:
      case HS_WAIT:
        for (int abort = forced ? 1 : 0; abort < 2; ++abort)
          list.push_back({false, bool(abort), false});
        break;
      default: {
        const unsigned cycle = now.own_before + 1;
        if (now.handback || cycle >= figures_.tenure())
          list.push_back({false, false, true});
        else if (cycle == 1)
          list.push_back({false, false, false});
        else {
          list.push_back({false, false, false});
          list.push_back({false, false, true});
        }
        break;
      }
    }
  }

  // cg_en is a free input every cycle unless the corner holds it high; at GATE_DIV 1 it has no
  // effect, so one value covers both.
  const int cg_first = (corner_.cg_free && corner_.gate_div > 1) ? 0 : 1;
  std::vector<unsigned> digit(nreq, 0);
  for (int cg_en = cg_first;;) {
    PairInputs in = quiet;
    in.cg_en = cg_en != 0;
    for (unsigned idx = 0; idx < nreq; ++idx) {
      const ChannelChoice& choice = choices[idx][digit[idx]];
      if (choice.need) in.need |= 1u << idx;
      if (choice.abort) in.abort |= 1u << idx;
      if (choice.burst_end) in.burst_end |= 1u << idx;
    }
    SearchState next;
    model_.load(now.regs);
    model_.step(in);
    next.regs = model_.registers();
    for (unsigned idx = 0; idx < nreq; ++idx) {
      const unsigned hs = sig.hs(idx);
      const bool abort = bit(in.abort, idx);
      if (bit(sig.grant_take, idx)) {
        next.own_before = 0;
        next.handback = bit(now.remembered, idx) || abort;
      } else if (hs == HS_OWN && !bit(in.burst_end, idx)) {
        next.own_before = now.own_before + 1;
        next.handback = now.handback;
      } else if (hs == HS_WAIT && bit(sig.taken, idx) && (abort || bit(now.remembered, idx))) {
        next.remembered |= 1u << idx;
      }
    }
    out.push_back(pack(next));
    unsigned pos = 0;
    while (pos < nreq && ++digit[pos] == choices[pos].size()) digit[pos++] = 0;
    if (pos == nreq && ++cg_en > 1) break;
  }
}

// Breadth-first walk from reset; keeps each state's distinct successors.
bool Search::explore() {
  const unsigned nreq = corner_.nreq;
  SearchState start;
  start.regs = model_.registers();  // the model is fresh from reset
  bool added = false;
  table_.insert(pack(start), 0, added);
  keys_.push_back(pack(start));
  first_edge_.push_back(0);
  std::vector<uint64_t> next;
  for (size_t id = 0; id < keys_.size(); ++id) {
    const uint64_t key = keys_[id];
    const PairSignals sig = signals(key);
    // Properties of the handshake specification the walk sees anyway.
    for (unsigned idx = 0; idx < nreq; ++idx)
      if (sig.hs(idx) == HS_WAIT && !bit(sig.pending, idx) && !bit(sig.taken, idx))
        return fail("stuck: requester " + std::to_string(idx) +
                    " waits, neither pending nor taken");
    if (__builtin_popcount(sig.own) > 1) return fail("invariant I3: more than one owner");
    if ((sig.own & sig.pending) != 0) return fail("invariant I2: a pending bit of an owner");
    if (sig.own != 0 && unpack(key).own_before >= figures_.tenure())
      return fail("a tenure longer than T cycles");

    next.clear();
    successors(key, 0, next);
    std::sort(next.begin(), next.end());
    next.erase(std::unique(next.begin(), next.end()), next.end());
    for (uint64_t succ : next) {
      const uint32_t succ_id = table_.insert(succ, static_cast<uint32_t>(keys_.size()), added);
      if (added) {
        keys_.push_back(succ);
        if (keys_.size() > max_states_)
          return fail("state cap of " + std::to_string(max_states_) + " reached: undecided");
      }
      edges_.push_back(succ_id);
    }
    first_edge_.push_back(edges_.size());
  }
  return true;
}

// Longest wait, in cycles, from state id (requester idx in REQ or WAIT) to the cycle in which it
// takes a grant, over the paths on which it never leaves; kNever if no such path ends in a grant.
int32_t Search::wait_to_grant(uint32_t id, unsigned idx, unsigned depth) {
  int32_t& memo = memo_[id];
  if (memo == kOnPath) {
    fail("requester " + std::to_string(idx) + " can wait forever (a cycle of waiting states)");
    return kNever;
  }
  if (memo != kUnset) return memo;
  if (depth > kMaxDepth) {
    fail("wait deeper than " + std::to_string(kMaxDepth) + " cycles: undecided");
    return kNever;
  }
  if (bit(signals(keys_[id]).grant_take, idx)) return memo = 0;
  memo = kOnPath;
  int32_t best = kNever;
  for (uint64_t edge = first_edge_[id]; edge < first_edge_[id + 1]; ++edge) {
    const uint32_t succ = edges_[edge];
    if (hs_of(keys_[succ], idx) != HS_WAIT) continue;
    const int32_t rest = wait_to_grant(succ, idx, depth + 1);
    if (failed()) return memo_[id] = kNever;
    if (rest >= 0) best = std::max(best, rest + 1);
  }
  return memo_[id] = best;
}

// Cycles from state id (requester idx waiting and taken, an abort remembered) to the first cycle
// with busy low: the grant, one handed-back OWN cycle, then busy falls.
int32_t Search::taken_to_idle(uint32_t id, unsigned idx, unsigned depth) {
  int32_t& memo = memo_[id];
  if (memo == kOnPath) {
    fail("requester " + std::to_string(idx) + " can stay taken forever");
    return kNever;
  }
  if (memo != kUnset) return memo;
  if (depth > kMaxDepth) {
    fail("taken wait deeper than " + std::to_string(kMaxDepth) + " cycles: undecided");
    return kNever;
  }
  if (bit(signals(keys_[id]).grant_take, idx)) return memo = 2;
  memo = kOnPath;
  int32_t best = kNever;
  for (uint64_t edge = first_edge_[id]; edge < first_edge_[id + 1]; ++edge) {
    const uint32_t succ = edges_[edge];
    const PairSignals sig = signals(keys_[succ]);
    if (sig.hs(idx) != HS_WAIT || !bit(sig.taken, idx)) {
      fail("requester " + std::to_string(idx) + " stopped being taken without its grant");
      return memo_[id] = kNever;
    }
    const int32_t rest = taken_to_idle(succ, idx, depth + 1);
    if (failed()) return memo_[id] = kNever;
    best = std::max(best, rest + 1);
  }
  return memo_[id] = best;
}

SearchResult Search::run() {
  if (corner_.nreq < 1 || corner_.nreq > kMaxNreq || corner_.gate_div < 1 ||
      corner_.gate_div > kMaxGateDiv || corner_.burst_max < 1 ||
      figures_.tenure() > kMaxTenure) {
    fail("corner outside what the state packing holds");
    return result_;
  }
  const unsigned nreq = corner_.nreq;
  const bool walked = explore();
  result_.states = keys_.size();
  result_.edges = edges_.size();
  if (!walked) return result_;

  // Request-to-grant: from the REQ cycle to the grant taken, the worst over every reachable REQ.
  for (unsigned idx = 0; idx < nreq && !failed(); ++idx) {
    memo_.assign(keys_.size(), kUnset);
    for (uint32_t id = 0; id < keys_.size() && !failed(); ++id) {
      const unsigned hs = hs_of(keys_[id], idx);
      if (hs != HS_REQ && hs != HS_WAIT) continue;
      const int32_t wait = wait_to_grant(id, idx, 0);
      if (failed()) break;
      if (wait == kNever) {
        fail("requester " + std::to_string(idx) + " in a reachable state can never be granted");
        break;
      }
      if (hs == HS_REQ && wait > result_.request_to_grant) {
        result_.request_to_grant = wait;
        result_.request_to_grant_requester = idx;
      }
    }
  }

  // Abort-to-idle, at the pair level, from a cycle with abort high to the first cycle with busy
  // low. The requester leaves for IDLE in the abort cycle itself when the abort cancels (IDLE,
  // REQ, or WAIT before the sample), or an abort in REQ while a stale sample of it is taken sends
  // it to IDLE too; the channel drops busy in the next cycle: 1. An abort in WAIT while taken is
  // remembered; the grant is taken, handed back in one OWN cycle, and busy falls in the cycle
  // after: from the abort cycle to that OWN cycle, plus one. An abort in OWN is the channel's
  // (1 or 2 cycles at a zero-wait slave, the section "Abort-to-idle") and never the worst case.
  std::vector<uint64_t> forced;
  for (unsigned idx = 0; idx < nreq && !failed(); ++idx) {
    memo_.assign(keys_.size(), kUnset);
    for (uint32_t id = 0; id < keys_.size() && !failed(); ++id) {
      const unsigned hs = hs_of(keys_[id], idx);
      if (hs != HS_REQ && hs != HS_WAIT) continue;
      const PairSignals sig = signals(keys_[id]);
      int32_t latency = 1;
      if (hs == HS_WAIT && bit(sig.taken, idx)) {
        if (bit(sig.grant_take, idx)) {
          latency = 2;
        } else {
          forced.clear();
          successors(keys_[id], 1u << idx, forced);
          int32_t best = kNever;
          for (uint64_t succ : forced) {
            uint32_t succ_id = 0;
            if (!table_.find(succ, succ_id)) {
              fail("a state after an abort is missing from the walk");
              break;
            }
            const int32_t rest = taken_to_idle(succ_id, idx, 0);
            if (failed()) break;
            best = std::max(best, rest + 1);
          }
          latency = best;
        }
      }
      if (latency > result_.abort_to_idle) {
        result_.abort_to_idle = latency;
        result_.abort_to_idle_requester = idx;
      }
    }
  }
  result_.decided = !failed();
  return result_;
}

bool parse_list(const std::string& text, std::vector<unsigned>& values) {
  std::istringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    char* end = nullptr;
    const unsigned long value = std::strtoul(item.c_str(), &end, 10);
    if (item.empty() || *end != '\0') return false;
    values.push_back(static_cast<unsigned>(value));
  }
  return !values.empty();
}

const char* verdict(int64_t measured, int64_t formula) {
  if (measured == formula) return "exact: never exceeded, and reached";
  return measured > formula ? "FAIL above the formula" : "FAIL formula not reached";
}

}  // namespace

SearchResult search_latency(const SearchCorner& corner, uint64_t max_states) {
  return Search(corner, max_states).run();
}

int main(int argc, char** argv) {
  std::string name;
  std::vector<unsigned> nreqs, gate_divs, bursts, waits = {0};
  std::string cg_mode = "free";
  uint64_t max_states = 0;
  bool args_ok = true;
  for (int arg = 1; arg < argc; ++arg) {
    const std::string key = argv[arg];
    if (arg + 1 >= argc) {
      args_ok = false;
      break;
    }
    const std::string value = argv[++arg];
    if (key == "--name") name = value;
    else if (key == "--nreq") args_ok = args_ok && parse_list(value, nreqs);
    else if (key == "--gate-div") args_ok = args_ok && parse_list(value, gate_divs);
    else if (key == "--burst-max") args_ok = args_ok && parse_list(value, bursts);
    else if (key == "--wait-states") {
      waits.clear();
      args_ok = args_ok && parse_list(value, waits);
    } else if (key == "--cg-en") cg_mode = value;
    else if (key == "--max-states") max_states = std::strtoull(value.c_str(), nullptr, 10);
    else args_ok = false;
  }
  if (!args_ok || name.empty() || nreqs.empty() || gate_divs.empty() || bursts.empty() ||
      waits.empty() || max_states == 0 || (cg_mode != "free" && cg_mode != "high")) {
    std::printf("FAIL %s: arguments not understood\n", name.c_str());
    return 2;
  }
  const bool cg_free = cg_mode == "free";
  std::printf("%s: cg_en %s\n", name.c_str(),
              cg_free ? "free in every cycle, the bounds L_RG and L_AI"
                      : "high from reset on, the steady-gating figures");
  bool all_ok = true;
  try {
    for (unsigned nreq : nreqs) {
      for (unsigned gate_div : gate_divs) {
        for (unsigned burst : bursts) {
          for (unsigned wait : waits) {
            const SearchCorner corner{nreq, gate_div, burst, wait, cg_free};
            const auto start = std::chrono::steady_clock::now();
            const SearchResult result = search_latency(corner, max_states);
            const double seconds =
                std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
            const LatencyFigures figures{nreq, gate_div, burst, wait};
            std::printf("NREQ %u, GATE_DIV %u, BURST_MAX %u, W %u: %llu states, %llu "
                        "transitions, %.2f s\n",
                        nreq, gate_div, burst, wait,
                        static_cast<unsigned long long>(result.states),
                        static_cast<unsigned long long>(result.edges), seconds);
            if (!result.decided) {
              std::printf("  FAIL search undecided or property broken: %s\n",
                          result.failure.c_str());
              all_ok = false;
              continue;
            }
            const int64_t rg_formula =
                cg_free ? figures.request_to_grant() : figures.steady_request_to_grant();
            const int64_t ai_formula =
                cg_free ? figures.abort_to_idle() : figures.steady_abort_to_idle();
            std::printf("  L_RG measured %lld (requester %u), formula %lld: %s\n",
                        static_cast<long long>(result.request_to_grant),
                        result.request_to_grant_requester, static_cast<long long>(rg_formula),
                        verdict(result.request_to_grant, rg_formula));
            std::printf("  L_AI measured %lld (requester %u), formula %lld: %s\n",
                        static_cast<long long>(result.abort_to_idle),
                        result.abort_to_idle_requester, static_cast<long long>(ai_formula),
                        verdict(result.abort_to_idle, ai_formula));
            all_ok = all_ok && result.request_to_grant == rg_formula &&
                     result.abort_to_idle == ai_formula;
          }
        }
      }
    }
  } catch (const std::exception& error) {
    std::printf("FAIL %s: %s\n", name.c_str(), error.what());
    return 1;
  }
  if (!all_ok) {
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
