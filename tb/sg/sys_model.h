// Models of the scatter-gather system test, from the specifications: the walk of zdma_sg (its
// state table, job queue, write-backs, endings, completed and irq, restart latency), the channels'
// copies against the chunk plan, and the arbiter's grant order with the latency bounds.
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <limits>
#include <string>
#include <vector>

#include "../top/ahb_slave.h"
#include "../top/ref_model.h"

namespace zdma_sg_sys {

using zdma_tb::AhbMasterSignals;
using zdma_tb::AhbSlave;
using zdma_tb::AhbSlaveSignals;
using zdma_tb::SparseMem;

constexpr unsigned kNreq = 4;
constexpr unsigned kFetcher = 0;
constexpr unsigned kSgChan = 1;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();
constexpr uint32_t kDescBytes = 32;

enum SgStatus : unsigned {
  kSgNone = 0,
  kSgOk = 1,
  kSgZero = 2,
  kSgAborted = 3,
  kSgMisaligned = 4,
  kSgRange = 5,
  kSgBusError = 6,
  kSgFetchError = 7,
  kSgWbError = 8,
  kSgDescMisaligned = 9,
};

inline const char* sg_status_name(unsigned code) {
  static const char* const kNames[] = {"NONE",      "OK",        "ZERO",        "ABORTED",
                                       "MISALIGNED", "RANGE",     "BUS_ERROR",   "FETCH_ERROR",
                                       "WB_ERROR",   "DESC_MISALIGNED"};
  return code < 10 ? kNames[code] : "code?";
}

enum SgState : unsigned {
  kSIdle = 0,
  kSCheck = 1,
  kSFetch = 2,
  kSStart = 3,
  kSCopy = 4,
  kSWait = 5,
  kSLast = 6,
  kSStop = 7,
};

inline const char* sg_state_name(unsigned state) {
  static const char* const kNames[] = {"IDLE", "CHECK", "FETCH", "START",
                                       "COPY", "WAIT",  "LAST",  "STOP"};
  return kNames[state & 7];
}

enum HsCode : unsigned { kHsIdle = 0, kHsReq = 1, kHsWait = 2, kHsOwn = 3 };

struct SysParams {
  unsigned hdata_w = 32;
  unsigned gate_div = 2;
  unsigned burst_max = 16;
  unsigned completed_w = 16;
  unsigned wb() const { return hdata_w / 8; }
  unsigned fetch_beats() const { return hdata_w == 64 ? 2 : 4; }
};

struct ChanPins {
  bool start = false;
  bool abort = false;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t count = 0;
  bool busy = false;
  bool done = false;
  bool error = false;
  bool start_ignored = false;
  unsigned status = 0;
};

// One cycle of the system: inputs as driven, outputs as read before the clock edge.
struct SysRec {
  uint64_t cycle = 0;
  bool rst_n = false;
  bool cg_en = false;
  bool sg_start = false;
  bool sg_abort = false;
  uint32_t head = 0;
  bool busy = false;
  bool done = false;
  bool error = false;
  bool start_ignored = false;
  bool irq = false;
  unsigned status = 0;
  uint32_t completed = 0;
  uint32_t desc_addr = 0;
  unsigned sg_state = 0;
  unsigned sg_hprot = 0;
  ChanPins ch[kNreq];  // 1 is the fetcher's channel (inputs from chan_*), 2 and 3 the plain ones
  unsigned hs[kNreq] = {};
  uint32_t req = 0;
  uint32_t cancel = 0;
  uint32_t own = 0;
  uint32_t gnt = 0;
  uint32_t taken = 0;
  uint32_t pending = 0;
  unsigned arb_state = 0;
  unsigned winner = 0;
  unsigned pointer = 0;
  unsigned phase = 0;
  bool step_en = false;
  AhbMasterSignals bus;
  AhbSlaveSignals resp;
};

// A descriptor as the test wrote it.
struct Desc {
  uint32_t addr = 0;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t ctrl = 0;
  uint32_t next = 0;
  unsigned count() const { return ctrl & 0xffffu; }
  bool last() const { return (ctrl >> 16) & 1u; }
  bool irq() const { return (ctrl >> 17) & 1u; }
};

// Reads a 32-bit field of memory at a 4-aligned byte address, for either word size.
inline uint32_t mem_word32(const SparseMem& mem, uint32_t addr) {
  if (mem.word_bytes() == 8) {
    const uint64_t word = mem.read(addr & ~7u);
    return static_cast<uint32_t>((addr & 4u) ? word >> 32 : word);
  }
  return static_cast<uint32_t>(mem.read(addr));
}
inline void mem_write32(SparseMem& mem, uint32_t addr, uint32_t value) {
  if (mem.word_bytes() == 8) {
    uint64_t word = mem.read(addr & ~7u);
    if (addr & 4u)
      word = (word & 0xffffffffULL) | (static_cast<uint64_t>(value) << 32);
    else
      word = (word & ~0xffffffffULL) | value;
    mem.write(addr & ~7u, word);
  } else {
    mem.write(addr, value);
  }
}
inline Desc read_desc(const SparseMem& mem, uint32_t addr) {
  Desc desc;
  desc.addr = addr;
  desc.src = mem_word32(mem, addr + 0x00);
  desc.dst = mem_word32(mem, addr + 0x04);
  desc.ctrl = mem_word32(mem, addr + 0x08);
  desc.next = mem_word32(mem, addr + 0x0c);
  return desc;
}

struct Failures {
  std::vector<std::string> list;
  uint64_t first_cycle = 0;
  void fail(uint64_t cycle, const std::string& what) {
    if (list.empty()) first_cycle = cycle;
    if (list.size() < 48) list.push_back("cycle " + std::to_string(cycle) + ": " + what);
  }
  bool any() const { return !list.empty(); }
};

// Tenure lengths, for the T of each latency window: T = B + 1 + W with W the extra cycles.
struct TenureLog {
  struct Entry {
    uint64_t end;
    unsigned extra;
  };
  std::vector<Entry> entries;
  void add(uint64_t end, unsigned extra) {
    if (entries.size() >= 8192) entries.erase(entries.begin(), entries.begin() + 4096);
    entries.push_back(Entry{end, extra});
  }
  // The longest extra of the tenures that ended at or after `from` (every tenure that overlaps
  // a window has ended by the grant or by the fall of busy).
  unsigned window_waits(uint64_t from) const {
    unsigned extra = 0;
    for (auto entry = entries.rbegin(); entry != entries.rend() && entry->end >= from; ++entry)
      extra = std::max(extra, entry->extra);
    return extra;
  }
  void clear() { entries.clear(); }
};

// Bus activity of one cycle, attributed to the owner.
struct BusCycle {
  int owner = -1;
  bool first_own = false;  // first OWN cycle of the owner's tenure
  bool last_own = false;   // last OWN cycle (burst_end): the owner is not OWN in the next cycle
  bool reset_next = false; // the next cycle is in reset: a tenure cut there is no ending
  bool fresh = false;      // an address phase presented for the first time in this cycle
  bool dp_active = false;  // a data phase runs in this cycle
  bool dp_done = false;    // ... and completes (HREADY high)
  bool dp_error = false;   // ... with ERROR
  bool dp_wait = false;    // ... or waits (HREADY low, the first ERROR cycle included)
  uint32_t dp_addr = 0;
  bool dp_write = false;
  uint64_t hwdata = 0;
  uint64_t hrdata = 0;
};

class BusTracker {
 public:
  void reset() {
    prev_valid_ = false;
    dp_active_ = false;
  }
  BusCycle step(const SysRec& rec, const SysRec& next) {
    BusCycle out;
    for (unsigned idx = 0; idx < kNreq; idx++)
      if ((rec.own >> idx) & 1u) out.owner = static_cast<int>(idx);
    if (out.owner >= 0) {
      const uint32_t bit = 1u << out.owner;
      out.first_own = !prev_valid_ || !(prev_own_ & bit);
      out.last_own = !next.rst_n || !(next.own & bit);
    }
    out.reset_next = !next.rst_n;
    const bool held = prev_valid_ && prev_htrans_ != zdma_tb::kHtransIdle && !prev_hready_;
    out.fresh = rec.bus.htrans != zdma_tb::kHtransIdle && !held;
    if (dp_active_) {
      out.dp_active = true;
      out.dp_addr = dp_addr_;
      out.dp_write = dp_write_;
      out.hwdata = rec.bus.hwdata;
      out.hrdata = rec.resp.hrdata;
      if (rec.resp.hready) {
        out.dp_done = true;
        out.dp_error = rec.resp.hresp;
        dp_active_ = false;
      } else {
        out.dp_wait = true;
      }
    }
    if (rec.bus.htrans != zdma_tb::kHtransIdle && rec.resp.hready) {
      dp_active_ = true;
      dp_addr_ = rec.bus.haddr;
      dp_write_ = rec.bus.hwrite;
    }
    prev_valid_ = true;
    prev_own_ = rec.own;
    prev_htrans_ = rec.bus.htrans;
    prev_hready_ = rec.resp.hready;
    return out;
  }

 private:
  bool prev_valid_ = false;
  uint32_t prev_own_ = 0;
  unsigned prev_htrans_ = 0;
  bool prev_hready_ = true;
  bool dp_active_ = false;
  uint32_t dp_addr_ = 0;
  bool dp_write_ = false;
};

// The arbiter of the handshake specification fed with the observed request, cancel and own
// vectors and cg_en: its state, pending bits, pointer, winner, phase and grant pulse are compared
// every cycle; no requester may be stuck; every grant is held to L_RG.
class ArbChecker {
 public:
  ArbChecker(const SysParams& params, Failures& failures, const TenureLog& tenures)
      : params_(params), failures_(failures), tenures_(tenures), model_(kNreq, params.gate_div) {}

  struct Stats {
    uint64_t cycles = 0;
    uint64_t grants[kNreq] = {};
    uint64_t dropped = 0;
    uint64_t cancel_step_low[kNreq] = {};  // a waiting requester cancelled with step_en low
    uint64_t lrg_count[kNreq] = {};
    uint64_t lrg_max[kNreq] = {};     // over windows whose tenures were all zero-wait
    uint64_t lrg_waits[kNreq] = {};   // grants whose window held a longer tenure
    unsigned lrg_bound_max = 0;
  };
  const Stats& stats() const { return stats_; }

  void reset() {
    model_.reset();
    for (unsigned idx = 0; idx < kNreq; idx++) req_cycle_[idx] = kNever;
  }

  void step(const SysRec& rec) {
    const uint64_t cyc = rec.cycle;
    char text[256];
    if (rec.arb_state != model_.state || rec.pending != model_.pending ||
        rec.pointer != model_.pointer || rec.winner != model_.winner ||
        rec.phase != model_.phase || rec.step_en != model_.step_en()) {
      std::snprintf(text, sizeof text,
                    "arbiter state/pending/pointer/winner/phase/step_en %u/0x%x/%u/%u/%u/%d, "
                    "ArbModel %u/0x%x/%u/%u/%u/%d [handshake spec, Step enable; Arbiter]",
                    rec.arb_state, rec.pending, rec.pointer, rec.winner, rec.phase, rec.step_en,
                    model_.state, model_.pending, model_.pointer, model_.winner, model_.phase,
                    model_.step_en());
      failures_.fail(cyc, text);
    }
    const int granted = model_.grant(rec.own);
    const uint32_t gnt_model = granted >= 0 ? 1u << granted : 0u;
    uint32_t taken_model = 0;
    for (unsigned idx = 0; idx < kNreq; idx++)
      if (model_.taken(idx)) taken_model |= 1u << idx;
    if (rec.gnt != gnt_model || rec.taken != taken_model) {
      std::snprintf(text, sizeof text,
                    "gnt 0x%x taken 0x%x, ArbModel gnt 0x%x taken 0x%x (own 0x%x) [handshake "
                    "spec, Arbiter: grant order]",
                    rec.gnt, rec.taken, gnt_model, taken_model, rec.own);
      failures_.fail(cyc, text);
    }
    uint32_t req_hs = 0;
    uint32_t own_hs = 0;
    for (unsigned idx = 0; idx < kNreq; idx++) {
      if (rec.hs[idx] == kHsReq) req_hs |= 1u << idx;
      if (rec.hs[idx] == kHsOwn) own_hs |= 1u << idx;
    }
    if (rec.req != req_hs || rec.own != own_hs)
      failures_.fail(cyc, "req or own vector disagrees with the requesters' states [handshake "
                          "spec, Requester]");
    if (rec.own & (rec.own - 1))
      failures_.fail(cyc, "more than one requester owns the bus [handshake spec, Ownership]");
    for (unsigned idx = 0; idx < kNreq; idx++) {
      if (rec.hs[idx] == kHsWait && !((model_.pending >> idx) & 1u) && !model_.taken(idx)) {
        std::snprintf(text, sizeof text,
                      "requester %u stuck: WAIT with no pending bit and not taken [handshake "
                      "spec, stuck]",
                      idx);
        failures_.fail(cyc, text);
      }
      if (rec.hs[idx] == kHsReq) req_cycle_[idx] = cyc;
      if (rec.hs[idx] == kHsWait && ((rec.cancel >> idx) & 1u) && !model_.step_en())
        stats_.cancel_step_low[idx]++;
    }
    if (granted >= 0) {
      const unsigned idx = static_cast<unsigned>(granted);
      if (rec.hs[idx] != kHsWait) {
        stats_.dropped++;
      } else {
        stats_.grants[idx]++;
        if (req_cycle_[idx] != kNever) {
          const uint64_t value = cyc - req_cycle_[idx];
          const unsigned waits = tenures_.window_waits(req_cycle_[idx]);
          const unsigned bound =
              zdma_tb::latency_rg(kNreq, params_.gate_div, params_.burst_max, waits);
          stats_.lrg_count[idx]++;
          if (waits == 0)
            stats_.lrg_max[idx] = std::max(stats_.lrg_max[idx], value);
          else
            stats_.lrg_waits[idx]++;
          stats_.lrg_bound_max = std::max(stats_.lrg_bound_max, bound);
          if (value > bound) {
            std::snprintf(text, sizeof text,
                          "requester %u: request-to-grant %llu cycles exceeds L_RG %u (T = B + 1 "
                          "+ %u) [latency spec, Request-to-grant]",
                          idx, static_cast<unsigned long long>(value), bound, waits);
            failures_.fail(cyc, text);
          }
        }
        req_cycle_[idx] = kNever;
      }
    }
    model_.step(rec.req, rec.cancel, rec.own, rec.cg_en);
    stats_.cycles++;
  }

 private:
  SysParams params_;
  Failures& failures_;
  const TenureLog& tenures_;
  zdma_tb::ArbModel model_;
  uint64_t req_cycle_[kNreq] = {kNever, kNever, kNever, kNever};
  Stats stats_;
};

// One channel (requester 1, 2 or 3) against the channel specification: validation, the chunk
// plan of every tenure, the data of every beat against the copy image, endings, status levels
// and abort-to-idle within L_AI.
class ChanTracker {
 public:
  struct Stats {
    uint64_t starts = 0;
    uint64_t endings[8] = {};
    uint64_t words_written = 0;
    uint64_t words_read = 0;
    uint64_t tenures = 0;
    uint64_t handbacks = 0;
    uint64_t kb_splits = 0;
    uint64_t bursts[8] = {};
    uint64_t lai_count = 0;
    uint64_t lai_max = 0;
  };

  ChanTracker(unsigned index, const SysParams& params, Failures& failures, SparseMem& ref,
              const TenureLog& tenures)
      : index_(index), params_(params), failures_(failures), ref_(ref), tenures_(tenures) {}

  const Stats& stats() const { return stats_; }
  bool active() const { return active_; }
  bool aborted() const { return active_ && abort_cycle_ != kNever; }

  void reset() {
    active_ = false;
    done_ = error_ = si_ = false;
    status_ = 0;
    in_tenure_ = false;
    ai_start_ = kNever;
    post_reset_ = true;
  }

  void step(const SysRec& rec, const SysRec& next, const BusCycle& bus) {
    const uint64_t cyc = rec.cycle;
    const ChanPins& pins = rec.ch[index_];
    if (post_reset_) {
      post_reset_ = false;
      if (pins.busy || pins.done || pins.error || pins.start_ignored || pins.status != 0)
        fail(cyc, "status pins not cleared after reset [channel spec, Error table: reset]");
    }
    // Levels: busy until the ending, then the ending's levels until the next accepted start.
    bool ending_now = false;
    if (active_ && cyc > accept_) {
      if (!pins.busy) {
        ending_now = true;
      } else if (expect_end_ != kNever && cyc >= expect_end_) {
        fail(cyc, "busy still high in the cycle its ending was due [channel spec, Error table]");
        expect_end_ = kNever;
      }
    } else if (!active_ && pins.busy) {
      fail(cyc, "busy with no accepted start [channel spec, Pins and endings]");
    }
    if (ending_now) end_transfer(rec);
    if (!active_ || ending_now) {
      if (pins.done != done_ || pins.error != error_ || pins.status != status_)
        fail(cyc, level_text(pins) + " [channel spec, Pins and endings: levels hold]");
    } else if (cyc > accept_ && (pins.done || pins.error || pins.status != 0)) {
      fail(cyc, "done, error or status not cleared while busy [channel spec, Pins and endings]");
    }
    if (pins.start_ignored != si_)
      fail(cyc, std::string("start_ignored ") + (pins.start_ignored ? "high" : "low") +
                    ", the model has it " + (si_ ? "high" : "low") +
                    " [channel spec, Pins and endings]");
    const bool busy_now = active_ && cyc > accept_;
    // Abort-to-idle, from the first cycle with abort and busy high.
    if (pins.abort && pins.busy && ai_start_ == kNever) ai_start_ = cyc;
    if (ai_start_ != kNever && !pins.busy) {
      const uint64_t value = cyc - ai_start_;
      const unsigned waits = tenures_.window_waits(ai_start_);
      const unsigned bound = zdma_tb::latency_ai(kNreq, params_.gate_div, params_.burst_max, waits);
      stats_.lai_count++;
      if (waits == 0) stats_.lai_max = std::max(stats_.lai_max, value);
      if (value > bound)
        fail(cyc, "abort-to-idle " + std::to_string(value) + " cycles exceeds L_AI " +
                      std::to_string(bound) + " [latency spec, Abort-to-idle]");
      ai_start_ = kNever;
    }
    if (busy_now && pins.abort && abort_cycle_ == kNever) abort_cycle_ = cyc;

    if (bus.owner == static_cast<int>(index_)) on_bus(rec, bus);

    // Start: accepted with busy low, else ignored and flagged from the next cycle.
    if (pins.start) {
      if (!pins.busy) {
        accept(rec, next);
      } else {
        si_ = true;
      }
    }
  }

 private:
  std::string name() const { return "channel " + std::to_string(index_) + ": "; }
  void fail(uint64_t cyc, const std::string& what) { failures_.fail(cyc, name() + what); }
  std::string level_text(const ChanPins& pins) const {
    char text[160];
    std::snprintf(text, sizeof text, "done/error/status %d/%d/%s, the model has %d/%d/%s",
                  pins.done, pins.error, zdma_tb::status_name(pins.status), done_, error_,
                  zdma_tb::status_name(status_));
    return text;
  }

  void accept(const SysRec& rec, const SysRec& next) {
    const ChanPins& pins = rec.ch[index_];
    const uint64_t cyc = rec.cycle;
    stats_.starts++;
    active_ = true;
    accept_ = cyc;
    src_ = pins.src;
    dst_ = pins.dst;
    count_ = pins.count;
    done_ = error_ = si_ = false;
    status_ = 0;
    abort_cycle_ = kNever;
    error_seen_ = false;
    tenures_done_ = 0;
    in_tenure_ = false;
    const bool abort = pins.abort || (next.rst_n && next.ch[index_].abort);
    const unsigned code = zdma_tb::validate_start(src_, dst_, count_, abort, params_.wb());
    plan_.clear();
    image_.clear();
    chunk_base_.clear();
    if (code != zdma_tb::kStNone) {
      expect_end_ = cyc + 2;
      expect_status_ = code;
      return;
    }
    expect_end_ = kNever;
    expect_status_ = zdma_tb::kStOk;
    plan_ = zdma_tb::chunk_plan(src_, dst_, count_, params_.wb(), params_.burst_max);
    image_ = zdma_tb::copy_image(ref_, plan_, params_.wb());
    uint64_t base = 0;
    for (const zdma_tb::Chunk& chunk : plan_) {
      chunk_base_.push_back(base);
      base += chunk.beats;
    }
    if (plan_.size() > 1) {
      for (size_t idx = 1; idx < plan_.size(); idx++)
        if (plan_[idx].src % zdma_tb::kKbBytes == 0 || plan_[idx].dst % zdma_tb::kKbBytes == 0)
          stats_.kb_splits++;
    }
  }

  void on_bus(const SysRec& rec, const BusCycle& bus) {
    const uint64_t cyc = rec.cycle;
    char text[240];
    if (bus.first_own) {
      in_tenure_ = true;
      ten_first_ = cyc;
      ten_presented_ = 0;
      ten_completed_ = 0;
      ten_dp_count_ = 0;
      ten_error_ = false;
      ten_err_cycle_ = kNever;
      const uint64_t grant = cyc - 1;
      ten_handback_ = abort_cycle_ != kNever && abort_cycle_ < grant;
      ten_ambiguous_ = abort_cycle_ == grant;
      if (!active_ || tenures_done_ >= 2 * plan_.size()) {
        fail(cyc, "owns the bus with no tenure to do [handshake spec, Requester]");
        ten_handback_ = true;
      } else if (!ten_handback_) {
        ten_chunk_ = tenures_done_ / 2;
        ten_write_ = tenures_done_ % 2;
      }
    }
    if (!in_tenure_) return;
    const zdma_tb::Chunk* chunk = ten_handback_ ? nullptr : &plan_[ten_chunk_];
    if (bus.fresh) {
      const bool cut = abort_cycle_ != kNever && abort_cycle_ < cyc &&
                       !(ten_ambiguous_ && cyc == ten_first_ && ten_presented_ == 0);
      if (ten_handback_) {
        fail(cyc, "beat on a grant that must be handed back [channel spec, Error table]");
      } else if (cut) {
        fail(cyc, "new address phase after the abort cycle [channel spec, Error table]");
      } else if (ten_err_cycle_ < cyc) {
        fail(cyc, "new address phase after the ERROR response [channel spec, Error table]");
      } else if (ten_presented_ >= chunk->beats) {
        fail(cyc, "more beats than the chunk plan [channel spec, Copy and chunk plan]");
      } else {
        const uint32_t base = ten_write_ ? chunk->dst : chunk->src;
        const uint32_t addr = base + ten_presented_ * params_.wb();
        const unsigned htrans = ten_presented_ == 0 ? zdma_tb::kHtransNonseq : zdma_tb::kHtransSeq;
        const unsigned hsize = params_.hdata_w == 64 ? zdma_tb::kHsize64 : zdma_tb::kHsize32;
        if (rec.bus.htrans != htrans || rec.bus.haddr != addr || rec.bus.hwrite != ten_write_ ||
            rec.bus.hburst != chunk->hburst || rec.bus.hsize != hsize) {
          std::snprintf(text, sizeof text,
                        "beat %u: HTRANS %u HADDR 0x%08x HWRITE %u HBURST %s, the chunk plan "
                        "gives %u 0x%08x %u %s [channel spec, Copy and chunk plan]",
                        ten_presented_, rec.bus.htrans, rec.bus.haddr, rec.bus.hwrite,
                        zdma_tb::hburst_name(rec.bus.hburst), htrans, addr, ten_write_ ? 1 : 0,
                        zdma_tb::hburst_name(chunk->hburst));
          fail(cyc, text);
        }
        if (ten_presented_ == 0) stats_.bursts[chunk->hburst & 7]++;
      }
      ten_presented_++;
    }
    if (bus.dp_wait && rec.resp.hresp) ten_err_cycle_ = cyc;
    if (bus.dp_done && chunk != nullptr) {
      const unsigned beat = ten_dp_count_++;
      if (bus.dp_error) {
        ten_error_ = true;
        error_seen_ = true;
      } else if (beat < chunk->beats) {
        const uint64_t expect = image_[chunk_base_[ten_chunk_] + beat];
        if (ten_write_) {
          if (bus.hwdata != expect) {
            std::snprintf(text, sizeof text,
                          "write beat %u at 0x%08x: HWDATA 0x%llx, the copy image has 0x%llx "
                          "[channel spec, Copy and chunk plan]",
                          beat, bus.dp_addr, static_cast<unsigned long long>(bus.hwdata),
                          static_cast<unsigned long long>(expect));
            fail(cyc, text);
          }
          ref_.write(bus.dp_addr, expect);
          stats_.words_written++;
        } else {
          if (bus.hrdata != expect)
            fail(cyc, "slave read data differs from the copy image (harness fault)");
          stats_.words_read++;
        }
        ten_completed_++;
      }
    }
    if (bus.last_own && bus.reset_next) {
      in_tenure_ = false;
      return;
    }
    if (bus.last_own) {
      in_tenure_ = false;
      stats_.tenures++;
      if (ten_handback_) {
        stats_.handbacks++;
        if (ten_presented_ == 0) expect_end_ = cyc + 1;
      } else if (!ten_error_ && ten_completed_ == chunk->beats) {
        tenures_done_++;
      }
      if (ten_error_) {
        expect_end_ = cyc + 1;
      } else if (abort_cycle_ != kNever && !ten_handback_) {
        expect_end_ = cyc + 1;
      } else if (!ten_handback_ && tenures_done_ == 2 * plan_.size()) {
        expect_end_ = cyc + 1;
      } else if (!ten_handback_ && ten_completed_ != chunk->beats) {
        fail(cyc, "tenure ended before its last beat with no abort or ERROR [channel spec, "
                  "The AHB-Lite subset]");
      }
    }
  }

  void end_transfer(const SysRec& rec) {
    const uint64_t cyc = rec.cycle;
    const ChanPins& pins = rec.ch[index_];
    unsigned expect = expect_status_;
    if (expect == zdma_tb::kStOk) {
      if (error_seen_)
        expect = zdma_tb::kStBusError;
      else if (abort_cycle_ != kNever)
        expect = zdma_tb::kStAborted;
    }
    if (in_tenure_) fail(cyc, "ending while the channel owns the bus [channel spec, Error table]");
    if (expect_end_ != kNever && cyc != expect_end_)
      fail(cyc, "ending in cycle " + std::to_string(cyc) + ", due in " +
                    std::to_string(expect_end_) + " [channel spec, Error table]");
    if (expect_end_ == kNever && abort_cycle_ == kNever)
      fail(cyc, "ending with no cause (no last tenure, ERROR or abort) [channel spec, Error "
                "table]");
    if (expect == zdma_tb::kStOk && tenures_done_ != 2 * plan_.size())
      fail(cyc, "done OK before every chunk was copied [channel spec, Copy and chunk plan]");
    done_ = expect == zdma_tb::kStOk || expect == zdma_tb::kStZero ||
            expect == zdma_tb::kStAborted;
    error_ = !done_;
    status_ = expect;
    if (pins.status != expect)
      fail(cyc, std::string("ending ") + zdma_tb::status_name(pins.status) + ", the model has " +
                    zdma_tb::status_name(expect) + " [channel spec, Error table]");
    stats_.endings[expect & 7]++;
    active_ = false;
    expect_end_ = kNever;
  }

  unsigned index_;
  SysParams params_;
  Failures& failures_;
  SparseMem& ref_;
  const TenureLog& tenures_;
  bool post_reset_ = true;
  bool active_ = false;
  uint64_t accept_ = 0;
  uint32_t src_ = 0;
  uint32_t dst_ = 0;
  uint32_t count_ = 0;
  bool done_ = false;
  bool error_ = false;
  bool si_ = false;
  unsigned status_ = 0;
  uint64_t expect_end_ = kNever;
  unsigned expect_status_ = 0;
  uint64_t abort_cycle_ = kNever;
  bool error_seen_ = false;
  std::vector<zdma_tb::Chunk> plan_;
  std::vector<uint64_t> image_;
  std::vector<uint64_t> chunk_base_;
  unsigned tenures_done_ = 0;
  bool in_tenure_ = false;
  uint64_t ten_first_ = 0;
  unsigned ten_presented_ = 0;
  unsigned ten_completed_ = 0;
  unsigned ten_dp_count_ = 0;
  bool ten_error_ = false;
  uint64_t ten_err_cycle_ = kNever;
  bool ten_handback_ = false;
  bool ten_ambiguous_ = false;
  unsigned ten_chunk_ = 0;
  bool ten_write_ = false;
  uint64_t ai_start_ = kNever;
  Stats stats_;
};

// The walk of the scatter-gather specification, cycle by cycle: the state table (first match
// wins) driven by the observed start, abort, channel pins and the ends of the fetcher's tenures;
// the job queue and the traffic of each job; the status levels, desc_addr, completed and irq;
// the restart latency at every hand-off against the formula and its bounds.
class WalkModel {
 public:
  struct Outcome {
    uint64_t start_cycle = 0;
    uint64_t end_cycle = 0;
    uint32_t head = 0;
    unsigned status = 0;
    uint32_t desc_addr = 0;
    uint32_t completed = 0;
    unsigned irqs = 0;
    std::vector<uint32_t> handed;                        // descriptors handed over, in order
    std::vector<std::pair<uint32_t, unsigned>> written;  // write-backs: descriptor, STATUS
  };
  struct Stats {
    uint64_t walks = 0;
    uint64_t endings[10] = {};
    uint64_t fetches = 0;
    uint64_t writebacks = 0;
    uint64_t handoffs = 0;
    uint64_t restart_one = 0;      // hand-offs with R == 1
    uint64_t restart_one_due = 0;  // hand-offs with the prefetch ended by d_k (R must be 1)
    uint64_t restart_max = 0;
    uint64_t restart_bound = 0;  // the bound 2 L_RG + B_F + 5 + W at the largest R
    uint64_t e_max = 0;
    uint64_t req_timing = 0;  // job requests held to s_k + 1 or to two cycles after a burst_end
    uint64_t aborts_in[8] = {};
    uint64_t states_seen[8] = {};
    uint64_t irqs = 0;
    uint64_t start_ignored = 0;
    uint64_t cycles = 0;
    uint64_t lai_count = 0;
    uint64_t lai_max = 0;
    uint64_t start_at_ending = 0;  // starts in the cycle an ending was posted
    uint64_t handbacks = 0;  // the fetcher's grants handed back after an abort or stop
    uint64_t cut_jobs = 0;   // jobs cut short by an abort or stop after a beat
  };

  WalkModel(const SysParams& params, Failures& failures, SparseMem& ref, const TenureLog& tenures)
      : params_(params), failures_(failures), ref_(ref), tenures_(tenures) {}

  const Stats& stats() const { return stats_; }
  const std::vector<Outcome>& outcomes() const { return outcomes_; }
  unsigned state() const { return state_; }
  // The fetcher may cut a fixed-length burst short: an abort or a stop came in this walk.
  bool cut_allowed() const { return stop_cycle_ != kNever; }
  bool busy() const { return state_ != kSIdle || ending_due_ != kNever; }

  void reset() {
    state_ = kSIdle;
    done_ = error_ = si_ = false;
    status_ = kSgNone;
    desc_addr_ = 0;
    completed_ = 0;
    irq_exp_ = false;
    queue_.clear();
    tenure_ = Tenure();
    stop_cycle_ = kNever;
    ending_due_ = kNever;
    walk_open_ = false;
    ai_start_ = kNever;
  }

  void step(const SysRec& rec, const BusCycle& bus) {
    const uint64_t cyc = rec.cycle;
    stats_.cycles++;
    stats_.states_seen[state_ & 7]++;
    const bool ending_now = ending_due_ == cyc;
    if (ending_now) apply_ending(cyc);
    if (state_ == kSStart) desc_addr_ = cur_.addr;
    check_pins(rec);
    irq_exp_ = false;
    wb_counted_ = false;
    // Abort-to-idle of the walk: busy falls within L_AI + 2 of the abort.
    if (ai_start_ != kNever && !rec.busy && cyc > ai_start_) {
      const uint64_t value = cyc - ai_start_;
      const unsigned waits = tenures_.window_waits(ai_start_);
      const uint64_t bound =
          zdma_tb::latency_ai(kNreq, params_.gate_div, params_.burst_max, waits) + 2;
      stats_.lai_count++;
      if (waits == 0) stats_.lai_max = std::max(stats_.lai_max, value);
      if (value > bound)
        fail(cyc, "walk abort-to-idle " + std::to_string(value) + " cycles exceeds L_AI + 2 = " +
                      std::to_string(bound) + " [sg spec, Errors and abort: abort-to-idle]");
      ai_start_ = kNever;
    }
    if (rec.sg_abort && ai_start_ == kNever && (rec.busy || (state_ == kSIdle && rec.sg_start)))
      ai_start_ = cyc;

    // The fetcher's tenure in this cycle, and whether a job ends in it (its burst_end).
    if (bus.owner == static_cast<int>(kFetcher)) on_bus(rec, bus);
    bool job_end = false;
    bool job_ok = false;
    Job ended;
    if (bus.owner == static_cast<int>(kFetcher) && bus.last_own && tenure_.active) {
      tenure_.active = false;
      if (stop_cycle_ != kNever && !bus.reset_next) {
        if (tenure_.presented == 0)
          stats_.handbacks++;
        else if (tenure_.has_job && !tenure_.error && tenure_.presented < job_beats(tenure_.job))
          stats_.cut_jobs++;
      }
      if (tenure_.has_job && !bus.reset_next) {
        ended = tenure_.job;
        job_ok = !tenure_.error && tenure_.completed == job_beats(ended);
        job_end = !queue_.empty() && queue_.front().id == ended.id;
        if (!job_ok && !tenure_.error && stop_cycle_ == kNever)
          fail(cyc, "a job's tenure ended before its last beat with no ERROR or abort [sg spec, "
                    "Descriptor: one tenure per job]");
      }
    }
    if (rec.hs[kFetcher] == kHsReq) on_request(rec);
    if (job_end && ended.kind == kJobFetch) {
      stats_.fetches++;
      if (ended.index == fetch_index_) {
        fetch_done_ = true;
        fetch_ok_ = job_ok;
        fetch_end_ = cyc;
      }
    }
    // Jobs ended: none queued and the requester IDLE, or the last queued one ends now (OKAY or
    // ERROR).
    const bool jobs_ended =
        (queue_.empty() && rec.hs[kFetcher] == kHsIdle) || (queue_.size() == 1 && job_end);
    const bool wb_error_end = job_end && ended.kind == kJobWb && !job_ok;
    const bool abort = rec.sg_abort;

    unsigned next_state = state_;
    switch (state_) {
      case kSIdle:
        if (rec.sg_start) {
          if (ending_now) stats_.start_at_ending++;
          next_state = kSCheck;
          begin_walk(rec);
        }
        break;
      case kSCheck:
        if (head_ % kDescBytes) {
          next_state = kSIdle;
          post_ending(cyc, kSgDescMisaligned, head_);
        } else if (abort_reg_ || abort) {
          note_abort(kSCheck);
          next_state = kSIdle;
          post_ending(cyc, kSgAborted, head_);
        } else {
          next_state = kSFetch;
          fetch_index_ = 0;
          fetch_done_ = false;
          push_job(kJobFetch, head_, 0, 0, false, cyc + 2);
        }
        break;
      case kSFetch:
        if (abort) {
          next_state = enter_stop(cyc, kSgAborted, 0, kSFetch);
        } else if (fetch_done_ && fetch_end_ == cyc) {
          if (!fetch_ok_) {
            next_state = kSIdle;
            post_ending(cyc, kSgFetchError, head_);
          } else {
            next_state = kSStart;
            k_ = 0;
            cur_ = read_desc(ref_, head_);
          }
        }
        break;
      case kSStart:
        on_start_cycle(rec);
        next_state = abort ? enter_stop(cyc, kSgAborted, 0, kSStart) : kSCopy;
        break;
      case kSCopy:
        if (abort) {
          next_state = enter_stop(cyc, kSgAborted, 0, kSCopy);
        } else if (wb_error_end) {
          next_state = enter_stop(cyc, kSgWbError, ended.addr, kSCopy);
        } else if (!rec.ch[kSgChan].busy) {
          const unsigned code = rec.ch[kSgChan].status;
          d_k_ = cyc;
          if (code == kSgOk || code == kSgZero) {
            chan_code_ = code;
            next_state = after_copy(cyc, jobs_ended);
          } else {
            // Any other code counts as BUS_ERROR; the channel's own model flags it.
            chan_error_code_ =
                (code == kSgMisaligned || code == kSgRange) ? code : unsigned{kSgBusError};
            if (jobs_ended) {
              next_state = kSIdle;
              post_ending(cyc, chan_error_code_, cur_.addr);
            } else {
              next_state = kSWait;
            }
          }
        }
        break;
      case kSWait:
        if (abort) {
          next_state = enter_stop(cyc, kSgAborted, 0, kSWait);
        } else if (wb_error_end) {
          next_state = enter_stop(cyc, kSgWbError, ended.addr, kSWait);
        } else if (jobs_ended) {
          if (chan_error_code_ != 0) {
            next_state = kSIdle;
            post_ending(cyc, chan_error_code_, cur_.addr);
          } else {
            next_state = after_copy(cyc, true);
          }
        }
        break;
      case kSLast:
        if (abort) {
          next_state = enter_stop(cyc, kSgAborted, 0, kSLast);
        } else if (job_end && ended.kind == kJobWb) {
          next_state = kSIdle;
          if (!job_ok)
            post_ending(cyc, kSgWbError, cur_.addr);
          else if (cur_.last())
            post_ending(cyc, kSgOk, cur_.addr);
          else if (cur_.next % kDescBytes)
            post_ending(cyc, kSgDescMisaligned, cur_.next);
          else
            post_ending(cyc, kSgFetchError, cur_.next);
        }
        break;
      case kSStop:
        if (!rec.ch[kSgChan].busy && rec.hs[kFetcher] == kHsIdle) {
          next_state = kSIdle;
          post_ending(cyc, stop_code_,
                      stop_code_ == kSgWbError ? stop_desc_ : (handed_any_ ? cur_.addr : head_));
        }
        break;
      default:
        break;
    }
    if (state_ != kSIdle && rec.sg_start) {
      si_ = true;
      stats_.start_ignored++;
    }
    // A write-back whose data phase ended with OKAY counts, and pulses irq, one cycle later.
    if (wb_counted_) {
      const uint32_t all_ones =
          params_.completed_w >= 32 ? 0xffffffffu : ((1u << params_.completed_w) - 1);
      if (completed_ < all_ones) completed_++;
      irq_exp_ = wb_counted_irq_;
      if (wb_counted_irq_) stats_.irqs++;
      if (walk_open_) {
        outcome_.completed++;
        if (wb_counted_irq_) outcome_.irqs++;
      }
    }
    if (job_end) {
      queue_.pop_front();
      if (!queue_.empty() && queue_.front().expect_req == kAfterPrevious)
        queue_.front().expect_req = cyc + 2;
    }
    if (next_state == kSStop && state_ != kSStop) {
      // Jobs not yet in their tenure are dropped; the one in its tenure is cut.
      if (!queue_.empty()) stopped_front_ = queue_.front();
      queue_.clear();
    }
    state_ = next_state;
  }

  void finish(uint64_t cyc) {
    if (state_ != kSIdle || ending_due_ != kNever) fail(cyc, "the walk never ended");
  }

 private:
  enum JobKind : unsigned { kJobFetch = 0, kJobWb = 1 };
  static constexpr uint64_t kAfterPrevious = kNever - 1;
  struct Job {
    unsigned kind = kJobFetch;
    uint32_t addr = 0;
    unsigned index = 0;
    unsigned wb_status = 0;
    bool irq = false;
    uint64_t expect_req = kNever;  // the cycle its request pulse is due, where the spec fixes it
    uint64_t id = 0;
    bool requested = false;
  };
  struct Tenure {
    bool active = false;
    bool has_job = false;
    Job job;
    uint64_t first = 0;
    unsigned presented = 0;
    unsigned completed = 0;
    bool error = false;
    uint64_t err_c1 = kNever;
    bool ambiguous = false;
  };

  void fail(uint64_t cyc, const std::string& what) { failures_.fail(cyc, "fetcher: " + what); }
  unsigned job_beats(const Job& job) const {
    return job.kind == kJobWb ? 1 : params_.fetch_beats();
  }
  void note_abort(unsigned state) { stats_.aborts_in[state & 7]++; }

  void push_job(unsigned kind, uint32_t addr, unsigned index, unsigned wb_status, bool irq,
                uint64_t expect_req) {
    Job job;
    job.kind = kind;
    job.addr = addr;
    job.index = index;
    job.wb_status = wb_status;
    job.irq = irq;
    job.expect_req = expect_req;
    job.id = ++job_ids_;
    queue_.push_back(job);
  }

  void begin_walk(const SysRec& rec) {
    head_ = rec.head;
    abort_reg_ = rec.sg_abort;
    done_ = error_ = si_ = false;
    status_ = kSgNone;
    desc_addr_ = rec.head;
    completed_ = 0;
    stop_cycle_ = kNever;
    stop_code_ = kSgNone;
    handed_any_ = false;
    chan_error_code_ = 0;
    k_ = 0;
    queue_.clear();
    stats_.walks++;
    outcome_ = Outcome();
    outcome_.start_cycle = rec.cycle;
    outcome_.head = rec.head;
    walk_open_ = true;
  }

  // Dk ended OK or ZERO in COPY or WAIT: hand D(k+1) over, or queue the final write-back, which
  // is queued in the first LAST cycle and so in REQ one cycle later.
  unsigned after_copy(uint64_t cyc, bool jobs_ended) {
    if (!jobs_ended) return kSWait;
    const bool next_usable =
        !cur_.last() && cur_.next % kDescBytes == 0 && fetch_done_ && fetch_ok_;
    if (!next_usable) {
      push_job(kJobWb, cur_.addr, k_, chan_code_, cur_.irq(), cyc + 2);
      return kSLast;
    }
    check_handoff(cyc);
    cur_ = read_desc(ref_, cur_.next);
    k_++;
    return kSStart;
  }

  // Restart latency at the hand-off decided in this cycle: s_(k+1) = cyc + 1.
  void check_handoff(uint64_t cyc) {
    const uint64_t s_next = cyc + 1;
    const uint64_t restart = s_next - d_k_;
    const uint64_t formula = std::max(d_k_, fetch_end_) + 1 - d_k_;
    stats_.handoffs++;
    if (restart != formula)
      fail(cyc, "restart R = " + std::to_string(restart) +
                    ", s_(k+1) = max(d_k, e_(k+1)) + 1 gives " + std::to_string(formula) +
                    " [sg spec, Walk: hand-off]");
    if (fetch_end_ <= d_k_) {
      stats_.restart_one_due++;
      if (restart != 1)
        fail(cyc, "restart R = " + std::to_string(restart) +
                      " with the prefetch ended by the channel's done, R must be 1 [sg spec, "
                      "Walk: hand-off]");
    }
    if (restart == 1) stats_.restart_one++;
    // E = e_(k+1) - s_k <= 2 L_RG + B_F + 6 + W; at k = 0 smaller by 4 + W1 + L_RG. L_RG at
    // NREQ 4 with T the longest tenure of the window.
    const unsigned window = tenures_.window_waits(s_k_);
    const uint64_t lrg = zdma_tb::latency_rg(kNreq, params_.gate_div, params_.burst_max, window);
    const uint64_t waits = waits_wb_ + waits_f_;
    uint64_t e_bound = 2 * lrg + params_.fetch_beats() + 6 + waits;
    uint64_t r_bound = 2 * lrg + params_.fetch_beats() + 5 + waits;
    if (k_ == 0) {
      e_bound -= 4 + waits_wb_ + lrg;
      r_bound -= 4 + waits_wb_ + lrg;
    }
    const uint64_t e_val = fetch_end_ >= s_k_ ? fetch_end_ - s_k_ : kNever;
    if (e_val != kNever) stats_.e_max = std::max(stats_.e_max, e_val);
    if (e_val == kNever || e_val > e_bound)
      fail(cyc, "prefetch E = e_(k+1) - s_k = " + std::to_string(e_val) + " exceeds " +
                    std::to_string(e_bound) + " (L_RG " + std::to_string(lrg) + ", W " +
                    std::to_string(waits) + ", k " + std::to_string(k_) +
                    ") [sg spec, Walk: hand-off]");
    const uint64_t copy_len = d_k_ - s_k_;
    const uint64_t r_from_e =
        std::max<uint64_t>(1, e_val + 1 > copy_len ? e_val + 1 - copy_len : 0);
    if (restart > r_from_e || restart > r_bound)
      fail(cyc, "restart R = " + std::to_string(restart) +
                    " exceeds max(1, E - (d_k - s_k) + 1) = " +
                    std::to_string(r_from_e) + " or the bound " + std::to_string(r_bound) +
                    " [sg spec, Walk: hand-off]");
    if (copy_len < 2)
      fail(cyc, "the channel ended a descriptor " + std::to_string(copy_len) +
                    " cycles after its start [channel spec, Pins and endings]");
    if (restart > stats_.restart_max) {
      stats_.restart_max = restart;
      stats_.restart_bound = r_bound;
    }
  }

  // The start cycle s_k: the channel gets Dk; WB(k-1) and F(k+1) are queued, in this order.
  void on_start_cycle(const SysRec& rec) {
    const uint64_t cyc = rec.cycle;
    const ChanPins& chan = rec.ch[kSgChan];
    s_k_ = cyc;
    handed_any_ = true;
    if (walk_open_) outcome_.handed.push_back(cur_.addr);
    if (chan.busy) fail(cyc, "chan_start while the channel is busy [sg spec, Properties]");
    if (chan.src != cur_.src || chan.dst != cur_.dst || chan.count != cur_.count()) {
      char text[220];
      std::snprintf(text, sizeof text,
                    "chan_src/dst/count 0x%08x/0x%08x/%u in the start cycle; descriptor 0x%08x "
                    "has 0x%08x/0x%08x/%u [sg spec, Descriptor]",
                    chan.src, chan.dst, chan.count, cur_.addr, cur_.src, cur_.dst, cur_.count());
      fail(cyc, text);
    }
    waits_wb_ = 0;
    waits_f_ = 0;
    fetch_index_ = k_ + 1;
    fetch_done_ = false;
    fetch_ok_ = false;
    fetch_end_ = kNever;
    chan_error_code_ = 0;
    bool first = true;
    if (k_ >= 1) {
      push_job(kJobWb, prev_.addr, k_ - 1, chan_code_, prev_.irq(), cyc + 1);
      first = false;
    }
    if (!cur_.last() && cur_.next % kDescBytes == 0)
      push_job(kJobFetch, cur_.next, k_ + 1, 0, false, first ? cyc + 1 : kAfterPrevious);
    prev_ = cur_;
  }

  unsigned enter_stop(uint64_t cyc, unsigned code, uint32_t failing, unsigned from) {
    stop_code_ = code;
    stop_desc_ = failing;
    stop_cycle_ = code == kSgAborted ? cyc : cyc + 1;
    if (code == kSgAborted) note_abort(from);
    return kSStop;
  }

  void post_ending(uint64_t cyc, unsigned code, uint32_t addr) {
    ending_due_ = cyc + 1;
    ending_code_ = code;
    ending_addr_ = addr;
  }

  void apply_ending(uint64_t cyc) {
    ending_due_ = kNever;
    done_ = ending_code_ == kSgOk || ending_code_ == kSgAborted;
    error_ = !done_;
    status_ = ending_code_;
    desc_addr_ = ending_addr_;
    stats_.endings[ending_code_ % 10]++;
    stop_cycle_ = kNever;
    if (walk_open_) {
      outcome_.end_cycle = cyc;
      outcome_.status = ending_code_;
      outcome_.desc_addr = ending_addr_;
      outcomes_.push_back(outcome_);
      walk_open_ = false;
    }
  }

  void on_request(const SysRec& rec) {
    const uint64_t cyc = rec.cycle;
    // need is low in a cycle with abort and in STOP: no request pulse after the abort's cycle.
    if (stop_cycle_ != kNever) {
      if (cyc > stop_cycle_)
        fail(cyc, "request after the abort or stop (need is low with abort and in STOP) [sg "
                  "spec, Walk: need; Errors and abort]");
      return;
    }
    Job* job = nullptr;
    for (Job& entry : queue_)
      if (!entry.requested) {
        job = &entry;
        break;
      }
    if (job == nullptr) {
      fail(cyc, "request with no job queued [sg spec, Walk: jobs]");
      return;
    }
    if (&queue_.front() != job)
      fail(cyc, "request while an earlier job has not ended [sg spec, Walk: one job at a time]");
    job->requested = true;
    if (job->expect_req != kNever && job->expect_req != kAfterPrevious) {
      stats_.req_timing++;
      if (cyc != job->expect_req)
        fail(cyc, std::string(job->kind == kJobWb ? "write-back" : "fetch") + " of descriptor " +
                      std::to_string(job->index) + " in REQ in cycle " + std::to_string(cyc) +
                      ", due in " + std::to_string(job->expect_req) +
                      " (s_k + 1, or two cycles after the previous job's burst_end) [sg spec, "
                      "Walk: derivation of E]");
    }
  }

  void on_bus(const SysRec& rec, const BusCycle& bus) {
    const uint64_t cyc = rec.cycle;
    char text[260];
    if (bus.first_own) {
      tenure_ = Tenure();
      tenure_.active = true;
      tenure_.first = cyc;
      tenure_.ambiguous = stop_cycle_ != kNever && stop_cycle_ == cyc - 1;
      if (!queue_.empty()) {
        tenure_.has_job = true;
        tenure_.job = queue_.front();
        if (stop_cycle_ == kNever && !queue_.front().requested)
          fail(cyc, "tenure with no request [handshake spec, Requester]");
      } else if (tenure_.ambiguous) {
        tenure_.has_job = true;
        tenure_.job = stopped_front_;
      } else if (stop_cycle_ == kNever) {
        fail(cyc, "the fetcher owns the bus with no job queued [sg spec, Walk: jobs]");
      }
    }
    if (!tenure_.active) return;
    const bool wb_job = tenure_.has_job && tenure_.job.kind == kJobWb;
    if (bus.dp_wait && tenure_.has_job) {
      if (wb_job && tenure_.job.index + 1 == k_) waits_wb_++;
      if (!wb_job && tenure_.job.index == fetch_index_) waits_f_++;
    }
    if (bus.dp_wait && rec.resp.hresp) tenure_.err_c1 = cyc;
    if (bus.fresh) {
      const bool cut = stop_cycle_ != kNever && stop_cycle_ < cyc &&
                       !(tenure_.ambiguous && cyc == tenure_.first && tenure_.presented == 0);
      if (cut) {
        fail(cyc, "new address phase after the abort or stop [sg spec, Errors and abort]");
      } else if (!tenure_.has_job) {
        fail(cyc, "address phase with no job [sg spec, Walk: jobs]");
      } else if (tenure_.err_c1 < cyc) {
        fail(cyc, "new address phase after the ERROR response [channel spec, Error table]");
      } else if (tenure_.presented >= job_beats(tenure_.job)) {
        fail(cyc, "more beats than the job has [sg spec, Descriptor: bus traffic]");
      } else {
        const Job& job = tenure_.job;
        const unsigned beat = tenure_.presented;
        const uint32_t addr = wb_job ? job.addr + 0x10 : job.addr + beat * params_.wb();
        const unsigned hburst = wb_job ? zdma_tb::kHburstSingle
                                       : (params_.hdata_w == 64 ? zdma_tb::kHburstIncr
                                                                : zdma_tb::kHburstIncr4);
        const unsigned htrans = beat == 0 ? zdma_tb::kHtransNonseq : zdma_tb::kHtransSeq;
        const unsigned hsize = params_.hdata_w == 64 ? zdma_tb::kHsize64 : zdma_tb::kHsize32;
        if (rec.bus.htrans != htrans || rec.bus.haddr != addr || rec.bus.hwrite != wb_job ||
            rec.bus.hburst != hburst || rec.bus.hsize != hsize) {
          std::snprintf(text, sizeof text,
                        "%s of 0x%08x, beat %u: HTRANS %u HADDR 0x%08x HWRITE %u HBURST %s HSIZE "
                        "%u; the job gives %u 0x%08x %u %s %u [sg spec, Descriptor: bus traffic]",
                        wb_job ? "write-back" : "fetch", job.addr, beat, rec.bus.htrans,
                        rec.bus.haddr, rec.bus.hwrite, zdma_tb::hburst_name(rec.bus.hburst),
                        rec.bus.hsize, htrans, addr, wb_job ? 1 : 0, zdma_tb::hburst_name(hburst),
                        hsize);
          fail(cyc, text);
        }
        if (rec.sg_hprot != zdma_tb::kHprotData)
          fail(cyc, "the fetcher's HPROT is not ZDMA_HPROT_DATA [sg spec, Descriptor]");
      }
      tenure_.presented++;
    }
    if (bus.dp_done && tenure_.has_job) {
      const Job& job = tenure_.job;
      if (bus.dp_error) {
        tenure_.error = true;
      } else if (!wb_job) {
        if (bus.hrdata != ref_.read(bus.dp_addr))
          fail(cyc, "slave read data differs from the reference memory (harness fault)");
        tenure_.completed++;
      } else {
        const uint64_t expect = job.wb_status;
        if (bus.hwdata != expect) {
          std::snprintf(text, sizeof text,
                        "write-back of 0x%08x: HWDATA 0x%llx, the walk model has 0x%llx (STATUS "
                        "%s, reserved bits 0) [sg spec, Descriptor]",
                        job.addr, static_cast<unsigned long long>(bus.hwdata),
                        static_cast<unsigned long long>(expect), sg_status_name(job.wb_status));
          fail(cyc, text);
        }
        ref_.write(job.addr + 0x10, expect);
        tenure_.completed++;
        wb_counted_ = true;
        wb_counted_irq_ = job.irq;
        stats_.writebacks++;
        if (walk_open_) outcome_.written.push_back({job.addr, job.wb_status});
      }
    }
  }

  // Every output pin of this cycle against the model.
  void check_pins(const SysRec& rec) {
    const uint64_t cyc = rec.cycle;
    char text[240];
    if (rec.sg_state != state_) {
      std::snprintf(text, sizeof text,
                    "sg_state %s, the walk model has %s [sg spec, Walk state machine]",
                    sg_state_name(rec.sg_state), sg_state_name(state_));
      fail(cyc, text);
    }
    if (rec.busy != (state_ != kSIdle))
      fail(cyc, std::string("busy ") + (rec.busy ? "high" : "low") + " in state " +
                    sg_state_name(state_) + " [sg spec, Walk state machine: busy low in IDLE]");
    if (rec.done != done_ || rec.error != error_ || rec.status != status_) {
      std::snprintf(text, sizeof text,
                    "done/error/status %d/%d/%s, the walk model has %d/%d/%s [sg spec, Status "
                    "codes; Walk]",
                    rec.done, rec.error, sg_status_name(rec.status), done_, error_,
                    sg_status_name(status_));
      fail(cyc, text);
    }
    if (rec.desc_addr != desc_addr_) {
      std::snprintf(text, sizeof text,
                    "desc_addr 0x%08x, the walk model has 0x%08x [sg spec, Walk: desc_addr]",
                    rec.desc_addr, desc_addr_);
      fail(cyc, text);
    }
    if (rec.completed != completed_ || rec.irq != irq_exp_) {
      std::snprintf(text, sizeof text,
                    "completed %u irq %d, the walk model has %u %d [sg spec, Walk: completed, "
                    "irq]",
                    rec.completed, rec.irq, completed_, irq_exp_);
      fail(cyc, text);
    }
    if (rec.start_ignored != si_)
      fail(cyc, std::string("start_ignored ") + (rec.start_ignored ? "high" : "low") +
                    ", the walk model has it " + (si_ ? "high" : "low") +
                    " [sg spec, Errors and abort: start while busy]");
    if (rec.ch[kSgChan].start != (state_ == kSStart))
      fail(cyc, std::string("chan_start ") + (rec.ch[kSgChan].start ? "high" : "low") +
                    " in state " + sg_state_name(state_) + " [sg spec, Walk state machine]");
    if (state_ == kSStop && !rec.ch[kSgChan].abort)
      fail(cyc, "chan_abort low in a STOP cycle [sg spec, Errors and abort]");
    if (state_ != kSStop && state_ != kSIdle && rec.ch[kSgChan].abort)
      fail(cyc, std::string("chan_abort high in state ") + sg_state_name(state_) +
                    " [sg spec, Errors and abort]");
  }

  SysParams params_;
  Failures& failures_;
  SparseMem& ref_;
  const TenureLog& tenures_;
  unsigned state_ = kSIdle;
  bool done_ = false;
  bool error_ = false;
  bool si_ = false;
  unsigned status_ = kSgNone;
  uint32_t desc_addr_ = 0;
  uint32_t completed_ = 0;
  bool irq_exp_ = false;
  bool wb_counted_ = false;
  bool wb_counted_irq_ = false;
  uint64_t ending_due_ = kNever;
  unsigned ending_code_ = 0;
  uint32_t ending_addr_ = 0;
  uint32_t head_ = 0;
  bool abort_reg_ = false;
  unsigned k_ = 0;
  Desc cur_;
  Desc prev_;
  unsigned chan_code_ = 0;
  unsigned chan_error_code_ = 0;
  bool handed_any_ = false;
  unsigned fetch_index_ = 0;
  bool fetch_done_ = false;
  bool fetch_ok_ = false;
  uint64_t fetch_end_ = kNever;
  uint64_t s_k_ = 0;
  uint64_t d_k_ = 0;
  uint64_t waits_wb_ = 0;
  uint64_t waits_f_ = 0;
  uint64_t stop_cycle_ = kNever;
  unsigned stop_code_ = 0;
  uint32_t stop_desc_ = 0;
  uint64_t ai_start_ = kNever;
  std::deque<Job> queue_;
  Job stopped_front_;
  uint64_t job_ids_ = 0;
  Tenure tenure_;
  bool walk_open_ = false;
  Outcome outcome_;
  std::vector<Outcome> outcomes_;
  Stats stats_;
};

// All models of the system on one cycle record, one cycle behind the simulation: a tenure's end
// is known from the next cycle's own vector.
class SysChecker {
 public:
  SysChecker(const SysParams& params, const SparseMem& slave_mem)
      : params_(params),
        slave_mem_(slave_mem),
        ref_(slave_mem),
        arb_(params, failures_, tenures_),
        walk_(params, failures_, ref_, tenures_),
        chan1_(kSgChan, params, failures_, ref_, tenures_),
        chan2_(2, params, failures_, ref_, tenures_),
        chan3_(3, params, failures_, ref_, tenures_) {}

  SparseMem& ref_mem() { return ref_; }
  Failures& failures() { return failures_; }
  const ArbChecker& arb() const { return arb_; }
  const WalkModel& walk() const { return walk_; }
  const ChanTracker& chan(unsigned idx) const {
    return idx == 1 ? chan1_ : (idx == 2 ? chan2_ : chan3_);
  }
  uint64_t progress_cycle() const { return progress_; }
  uint64_t words_compared() const { return words_compared_; }
  bool cut_allowed(unsigned master) const {
    if (master == kFetcher) return walk_.cut_allowed();
    return master < kNreq && chan(master).aborted();
  }

  void process(const SysRec& rec) {
    if (have_prev_) step(prev_, rec);
    prev_ = rec;
    have_prev_ = true;
  }

  // Drains the last record and compares the whole memory with the reference memory.
  void finish(uint64_t cyc) {
    if (have_prev_) {
      SysRec idle = prev_;
      idle.cycle = prev_.cycle + 1;
      idle.own = 0;
      step(prev_, idle);
      have_prev_ = false;
    }
    walk_.finish(cyc);
    for (unsigned idx = 1; idx < kNreq; idx++)
      if (chan(idx).active())
        failures_.fail(cyc, "channel " + std::to_string(idx) + " never ended");
    auto compare = [&](uint32_t addr) {
      words_compared_++;
      if (slave_mem_.read(addr) != ref_.read(addr)) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "memory word 0x%08x is 0x%llx, the reference models have 0x%llx", addr,
                      static_cast<unsigned long long>(slave_mem_.read(addr)),
                      static_cast<unsigned long long>(ref_.read(addr)));
        failures_.fail(cyc, text);
      }
    };
    for (const auto& word : slave_mem_.words()) compare(word.first);
    for (const auto& word : ref_.words()) compare(word.first);
  }

 private:
  void step(const SysRec& rec, const SysRec& next) {
    const uint64_t cyc = rec.cycle;
    if (!rec.rst_n) {
      arb_.reset();
      walk_.reset();
      chan1_.reset();
      chan2_.reset();
      chan3_.reset();
      bus_.reset();
      tenures_.clear();
      post_reset_ = true;
      progress_ = cyc;
      return;
    }
    if (post_reset_) {
      post_reset_ = false;
      if (rec.bus.htrans != zdma_tb::kHtransIdle)
        failures_.fail(cyc, "bus not IDLE the cycle after reset [sg spec, Errors and abort]");
      for (unsigned idx = 0; idx < kNreq; idx++)
        if (rec.hs[idx] != kHsIdle)
          failures_.fail(cyc, "requester " + std::to_string(idx) + " not IDLE after reset");
    }
    const BusCycle bus = bus_.step(rec, next);
    if (bus.owner < 0) {
      if (rec.bus.htrans != zdma_tb::kHtransIdle || rec.bus.hmaster != 0)
        failures_.fail(cyc, "HTRANS not IDLE or m_hmaster not 0 with nobody owning [channel "
                            "spec, Master multiplexer]");
    } else if (rec.bus.hmaster != static_cast<unsigned>(bus.owner)) {
      failures_.fail(cyc, "m_hmaster is not the owner [channel spec, Master multiplexer]");
    }
    if (bus.first_own) tenure_first_ = cyc;
    if (bus.dp_done || rec.gnt || rec.sg_start) progress_ = cyc;
    for (unsigned idx = 1; idx < kNreq; idx++)
      if (rec.ch[idx].start) progress_ = cyc;
    arb_.step(rec);
    walk_.step(rec, bus);
    chan1_.step(rec, next, bus);
    chan2_.step(rec, next, bus);
    chan3_.step(rec, next, bus);
    if (bus.owner >= 0 && bus.last_own) {
      const uint64_t length = cyc - tenure_first_ + 1;
      const uint64_t base = params_.burst_max + 1;
      tenures_.add(cyc, length > base ? static_cast<unsigned>(length - base) : 0);
    }
  }

  SysParams params_;
  const SparseMem& slave_mem_;
  SparseMem ref_;
  Failures failures_;
  TenureLog tenures_;
  BusTracker bus_;
  ArbChecker arb_;
  WalkModel walk_;
  ChanTracker chan1_;
  ChanTracker chan2_;
  ChanTracker chan3_;
  SysRec prev_;
  bool have_prev_ = false;
  bool post_reset_ = false;
  uint64_t tenure_first_ = 0;
  uint64_t progress_ = 0;
  uint64_t words_compared_ = 0;
};

}  // namespace zdma_sg_sys
