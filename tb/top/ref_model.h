// Reference models from the specification: start validation, chunk plan and memory image of a copy,
// the arbiter's divider phase, pending bits, states and round-robin grant order, and the latency
// formulas.
#pragma once

#include <algorithm>
#include <cstdint>
#include <unordered_map>
#include <vector>

#include "ahb_slave.h"

namespace zdma_tb {

enum StatusCode : unsigned {
  kStNone = 0,
  kStOk = 1,
  kStZero = 2,
  kStAborted = 3,
  kStMisaligned = 4,
  kStRange = 5,
  kStBusError = 6,
};

inline bool status_is_error(unsigned status) { return status >= kStMisaligned; }

inline const char* status_name(unsigned status) {
  static const char* const kNames[] = {"NONE",       "OK",    "ZERO",      "ABORTED",
                                       "MISALIGNED", "RANGE", "BUS_ERROR", "code7"};
  return kNames[status & 7];
}

// Control state of a channel in its validation cycle (interfaces spec, Shared definitions).
constexpr unsigned kCtlIdle = 0;
constexpr unsigned kCtlCheck = 5;

// Validation of the registered command in the CHECK cycle, first match wins; `abort` is an abort
// in the start cycle or in the CHECK cycle. kStNone means the copy runs.
inline unsigned validate_start(uint32_t src, uint32_t dst, uint64_t count, bool abort,
                               unsigned word_bytes) {
  const uint64_t space = 1ULL << 32;
  if (src % word_bytes || dst % word_bytes) return kStMisaligned;
  if (count == 0) return kStZero;
  if (src + count * word_bytes > space || dst + count * word_bytes > space) return kStRange;
  if (abort) return kStAborted;
  return kStNone;
}

inline unsigned hburst_for_beats(unsigned beats) {
  switch (beats) {
    case 1: return kHburstSingle;
    case 4: return kHburstIncr4;
    case 8: return kHburstIncr8;
    case 16: return kHburstIncr16;
    default: return kHburstIncr;
  }
}

struct Chunk {
  uint32_t src = 0;
  uint32_t dst = 0;
  unsigned beats = 0;
  unsigned hburst = 0;
};

// N = min(left, BURST_MAX, words to the next 1 KB boundary of src, and of dst).
inline std::vector<Chunk> chunk_plan(uint32_t src, uint32_t dst, uint64_t count,
                                     unsigned word_bytes, unsigned burst_max) {
  std::vector<Chunk> plan;
  uint64_t src_next = src;
  uint64_t dst_next = dst;
  uint64_t left = count;
  while (left > 0) {
    uint64_t beats = std::min<uint64_t>(left, burst_max);
    beats = std::min<uint64_t>(beats, (kKbBytes - src_next % kKbBytes) / word_bytes);
    beats = std::min<uint64_t>(beats, (kKbBytes - dst_next % kKbBytes) / word_bytes);
    Chunk chunk;
    chunk.src = static_cast<uint32_t>(src_next);
    chunk.dst = static_cast<uint32_t>(dst_next);
    chunk.beats = static_cast<unsigned>(beats);
    chunk.hburst = hburst_for_beats(chunk.beats);
    plan.push_back(chunk);
    src_next += beats * word_bytes;
    dst_next += beats * word_bytes;
    left -= beats;
  }
  return plan;
}

// Destination words after the whole copy: chunk k is read, then written, for k = 0, 1, ...
inline std::vector<uint64_t> copy_image(const SparseMem& mem, const std::vector<Chunk>& plan,
                                        unsigned word_bytes) {
  std::unordered_map<uint32_t, uint64_t> overlay;
  std::vector<uint64_t> image;
  auto read = [&](uint32_t addr) {
    auto found = overlay.find(addr);
    return found == overlay.end() ? mem.read(addr) : found->second;
  };
  std::vector<uint64_t> buffer;
  for (const Chunk& chunk : plan) {
    buffer.clear();
    for (unsigned beat = 0; beat < chunk.beats; beat++)
      buffer.push_back(read(chunk.src + beat * word_bytes));
    for (unsigned beat = 0; beat < chunk.beats; beat++) {
      overlay[chunk.dst + beat * word_bytes] = buffer[beat];
      image.push_back(buffer[beat]);
    }
  }
  return image;
}

enum ArbStateCode : unsigned { kArbIdle = 0, kArbSample = 1, kArbGrant = 2 };

// The arbiter of the specification: pending bits every cycle, state, winner and pointer only
// with the step enable. Pointer and winner start at 0; the checker loads the values seen after a
// reset, which the specification leaves open.
class ArbModel {
 public:
  ArbModel(unsigned nreq, unsigned gate_div) : nreq_(nreq), gate_div_(gate_div) { reset(); }
  void reset() {
    phase = 0;
    state = kArbIdle;
    winner = 0;
    pointer = 0;
    pending = 0;
  }
  bool step_en() const { return phase == 0; }
  bool taken(unsigned idx) const { return state != kArbIdle && winner == idx; }
  // Index granted in this cycle, or -1.
  int grant(uint32_t own_mask) const {
    return (step_en() && state == kArbGrant && own_mask == 0) ? static_cast<int>(winner) : -1;
  }
  bool sampling() const { return step_en() && state == kArbIdle && pending != 0; }
  // First pending requester at or after the pointer, cyclically.
  unsigned pick() const {
    for (unsigned offset = 0; offset < nreq_; offset++) {
      unsigned idx = (pointer + offset) % nreq_;
      if ((pending >> idx) & 1u) return idx;
    }
    return pointer;
  }
  void step(uint32_t req_mask, uint32_t cancel_mask, uint32_t own_mask, bool cg_en) {
    const int granted = grant(own_mask);
    uint32_t next_pending = pending;
    for (unsigned idx = 0; idx < nreq_; idx++) {
      const uint32_t bit = 1u << idx;
      if (cancel_mask & bit)
        next_pending &= ~bit;
      else if (req_mask & bit)
        next_pending |= bit;
      else if (granted == static_cast<int>(idx))
        next_pending &= ~bit;
    }
    if (step_en()) {
      if (state == kArbIdle) {
        if (pending != 0) {
          winner = pick();
          pointer = (winner + 1) % nreq_;
          state = kArbSample;
        }
      } else if (state == kArbSample) {
        state = kArbGrant;
      } else if (state == kArbGrant) {
        if (own_mask == 0) state = kArbIdle;
      }
    }
    phase = cg_en ? (phase + 1) % gate_div_ : 0;
    pending = next_pending;
  }

  unsigned phase = 0;
  unsigned state = kArbIdle;
  unsigned winner = 0;
  unsigned pointer = 0;
  uint32_t pending = 0;

 private:
  unsigned nreq_;
  unsigned gate_div_;
};

// Latency bounds ("Latency"), for every pattern of cg_en. The only premise is the tenure length:
// T = B + 1 + W with at most W wait states in any one tenure (W = 0 at a zero-wait slave).
// P = max(3D, T + D): sample, GRANT and pulse, or the owner's release at g + T + 1 missed by an
// enabled cycle at g + T, the next one D later. F = max(3D, T + D - 1) where a third channel can
// be the previous owner (NREQ 4 and up, or 3 with GATE_DIV 2 and up), else 3D.
inline unsigned latency_round(unsigned gate_div, unsigned burst_max, unsigned waits) {
  const unsigned tenure = burst_max + 1 + waits;
  return std::max(3 * gate_div, tenure + gate_div);
}

inline bool first_round_waits_owner(unsigned nreq, unsigned gate_div) {
  return nreq >= 4 || (nreq == 3 && gate_div >= 2);
}

inline unsigned latency_rg(unsigned nreq, unsigned gate_div, unsigned burst_max, unsigned waits) {
  const unsigned tenure = burst_max + 1 + waits;
  const unsigned first_round = first_round_waits_owner(nreq, gate_div)
                                   ? std::max(3 * gate_div, tenure + gate_div - 1)
                                   : 3 * gate_div;
  return (nreq - 1) * latency_round(gate_div, burst_max, waits) + first_round;
}

inline unsigned latency_ai(unsigned nreq, unsigned gate_div, unsigned burst_max, unsigned waits) {
  // An abort in OWN: the data phases it lets complete, with their wait states, and one cycle.
  const unsigned own_case = 2 + waits;
  const unsigned tenure = burst_max + 1 + waits;
  if (nreq == 1) return std::max(2 * gate_div + 1, own_case);
  return std::max(2 * gate_div + 1, tenure + gate_div);
}

// Steady-gating figures: cg_en high from T + D cycles before the request (or the abort), so every
// enabled cycle lies on one grid of D and P = D * max(3, ceil((T + 1) / D)).
inline unsigned steady_round(unsigned gate_div, unsigned burst_max, unsigned waits) {
  const unsigned steps = (burst_max + 2 + waits + gate_div - 1) / gate_div;
  return gate_div * std::max(3u, steps);
}

inline unsigned steady_latency_rg(unsigned nreq, unsigned gate_div, unsigned burst_max,
                                  unsigned waits) {
  const unsigned period = steady_round(gate_div, burst_max, waits);
  const unsigned first_round = first_round_waits_owner(nreq, gate_div)
                                   ? std::max(3 * gate_div, period - gate_div)
                                   : 3 * gate_div;
  return (nreq - 1) * period + first_round;
}

inline unsigned steady_latency_ai(unsigned nreq, unsigned gate_div, unsigned burst_max,
                                  unsigned waits) {
  const unsigned own_case = 2 + waits;
  if (nreq == 1) return std::max(2 * gate_div + 1, own_case);
  return std::max(steady_round(gate_div, burst_max, waits) - gate_div + 1, own_case);
}

}  // namespace zdma_tb
