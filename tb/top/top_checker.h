// Cycle checker of zdma_top against the specification: start validation in the CHECK cycle,
// requesters and arbiter with its divider phase (state read from frozen_state), tenures and beats
// on the bus, the copy, endings, status levels and the latency bounds on every grant and abort.
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <limits>
#include <string>
#include <vector>

#include "ref_model.h"

namespace zdma_tb {

constexpr unsigned kMaxReq = 16;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

enum HsCode : unsigned { kHsIdle = 0, kHsReq = 1, kHsWait = 2, kHsOwn = 3 };

struct TopParams {
  unsigned nreq = 4;
  unsigned gate_div = 2;
  unsigned hdata_w = 32;
  unsigned burst_max = 16;
  unsigned count_w = 16;
  unsigned word_bytes() const { return hdata_w / 8; }
};

struct ChanIn {
  bool start = false;
  bool abort = false;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t count = 0;
};

struct ChanOut {
  bool done = false;
  bool error = false;
  bool busy = false;
  bool start_ignored = false;
  unsigned status = 0;
};

// State of one cycle as the frozen_state pins give it one cycle later.
struct TopState {
  bool valid = false;
  unsigned hs[kMaxReq] = {};
  unsigned ctl[kMaxReq] = {};
  unsigned mst[kMaxReq] = {};
  unsigned arb = 0;
  unsigned winner = 0;
  unsigned pointer = 0;
  uint32_t pending = 0;
  unsigned phase = 0;
  bool step_en = false;
};

struct CycleRec {
  uint64_t cycle = 0;
  bool rst_n = false;
  bool cg_en = false;
  bool hang_clear = false;
  bool hang = false;
  ChanIn in[kMaxReq];
  ChanOut out[kMaxReq];
  AhbMasterSignals bus;
  AhbSlaveSignals resp;
  TopState st;
  // Filled in by the checker for traces.
  bool step_en = false;
  int gnt = -1;
};

enum AbortPhase : unsigned {
  kAbCheck,
  kAbBeforeReq,
  kAbBetween,
  kAbInReq,
  kAbWaitEnLow,
  kAbWaitEnHigh,
  kAbSampleCycle,
  kAbAfterSample,
  kAbGrantCycle,
  kAbFirstOwn,
  kAbMidBurst,
  kAbLastBeatIncr16,
  kAbLastData,
  kAbPhaseCount
};

inline const char* abort_phase_name(unsigned phase) {
  static const char* const kNames[] = {"check_cycle",     "before_req",
                                       "between_tenures", "in_req",
                                       "wait_enable_low", "wait_enable_high", "sample_cycle",
                                       "after_sample",    "grant_cycle",      "first_own_cycle",
                                       "mid_burst",       "last_beat_incr16", "last_data_phase"};
  return phase < kAbPhaseCount ? kNames[phase] : "?";
}

// What the specification fixes about the coming cycle, for stimulus that aims at a phase.
struct Prediction {
  bool step_en = false;
  unsigned phase = 0;
  unsigned arb = 0;
  uint32_t pending = 0;
  bool sampling = false;
  unsigned pick = 0;
  bool taken[kMaxReq] = {};
  unsigned hs[kMaxReq] = {};  // kHsIdle also where the requester may enter REQ
  int owner = -1;
  unsigned presented = 0;
  unsigned beats = 0;
  unsigned hburst = 0;
  bool write = false;
  uint64_t first_own = 0;
  bool handback = false;
  int gnt = -1;  // grant pulse of the coming cycle, if the owner set stays as predicted
  bool released[kMaxReq] = {};  // the requester's tenure ended in the cycle before
};

struct Stats {
  uint64_t bursts[2][8] = {};     // [write][hburst]
  uint64_t error_pos[2][3] = {};  // [write][first, middle, last]
  uint64_t abort_phase[kAbPhaseCount] = {};
  uint64_t endings[8] = {};
  uint64_t start_ignored = 0;
  uint64_t handbacks = 0;
  uint64_t dropped_grants = 0;
  uint64_t grant_abort_handback = 0;
  uint64_t grant_abort_beat = 0;
  uint64_t resets_in_op = 0;
  uint64_t data_beats = 0;
  uint64_t grants = 0;
  // Latency measurements, each checked against the bound at the longest tenure of its window.
  uint64_t lrg_max = 0;  // over windows with zero-wait tenures only (T = B + 1)
  uint64_t lrg_count = 0;
  uint64_t lrg_count_waits = 0;  // windows with a longer tenure, checked at their own T
  uint64_t lai_max = 0;
  uint64_t lai_count = 0;
  uint64_t lai_count_waits = 0;
  unsigned max_tenure_waits = 0;  // longest tenure of the run, less B + 1
  uint64_t first_req_min = kNever;  // accepted start to the first REQ
  uint64_t first_req_max = 0;
  uint64_t next_req_min = kNever;  // end of a tenure to the channel's next REQ
  uint64_t next_req_max = 0;
};

struct GrantEvent {
  uint64_t cycle = 0;
  unsigned chan = 0;
  uint64_t latency = 0;
  unsigned waits = 0;  // the window's tenure length less B + 1
};

class TopChecker {
 public:
  TopChecker(const TopParams& params, const SparseMem& slave_mem)
      : params_(params),
        wb_(params.word_bytes()),
        slave_mem_(slave_mem),
        ref_(slave_mem),
        model_(params.nreq, params.gate_div) {}

  SparseMem& ref_mem() { return ref_; }
  const Stats& stats() const { return stats_; }
  const Prediction& prediction() const { return pred_; }
  const std::vector<GrantEvent>& grant_log() const { return grant_log_; }
  void clear_grant_log() { grant_log_.clear(); }
  bool failed() const { return !failures_.empty(); }
  const std::vector<std::string>& failures() const { return failures_; }
  uint64_t first_fail_cycle() const { return first_fail_cycle_; }
  uint64_t progress_cycle() const { return progress_cycle_; }
  // The steady-gating premise of a directed test: cg_en stayed high since the last reset.
  bool cg_high_since_reset() const { return !cg_low_seen_; }
  uint64_t last_abort_latency() const { return last_lai_; }
  void set_image_check(unsigned chan, bool on) { image_check_[chan] = on; }
  bool chan_active(unsigned chan) const { return chans_[chan].active; }
  unsigned chan_tenures_done(unsigned chan) const { return chans_[chan].tenures_done; }
  unsigned chan_chunks(unsigned chan) const {
    return static_cast<unsigned>(chans_[chan].plan.size());
  }
  bool chan_aborted(unsigned chan) const { return chans_[chan].active && chans_[chan].abort_seen; }

  void fail(uint64_t cycle, const std::string& what) {
    fail_text(cycle, "cycle " + std::to_string(cycle) + ": " + what);
  }
  void fail_text(uint64_t cycle, const std::string& text) {
    if (failures_.empty()) first_fail_cycle_ = cycle;
    if (failures_.size() < 64) failures_.push_back(text);
  }

  void process(CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    rec.step_en = model_.step_en();
    if (!rec.rst_n) {
      on_reset(cyc);
      return;
    }
    if (!armed_) return;
    if (!rec.st.valid) {
      fail(cyc,
           "state of this cycle not on frozen_state (hang held it) [hang monitor spec, Registers "
           "and behaviour]");
      return;
    }
    if (post_reset_) check_post_reset(rec);
    if (rec.hang)
      fail(cyc, "hang is high [hang monitor spec, The condition: unreachable in the fixed design]");
    check_arbiter(rec);
    if (have_prev_) check_requesters(rec);

    own_mask_ = 0;
    for (unsigned idx = 0; idx < params_.nreq; idx++)
      if (rec.st.hs[idx] == kHsOwn) own_mask_ |= 1u << idx;
    gnt_ = model_.grant(own_mask_);
    rec.gnt = gnt_;
    for (unsigned idx = 0; idx < params_.nreq; idx++) taken_[idx] = model_.taken(idx);

    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      chans_[idx].si_next = chans_[idx].start_ignored;
      check_validation(idx, rec);
      check_levels(idx, rec);
    }
    for (unsigned idx = 0; idx < params_.nreq; idx++) handle_start(idx, rec);
    for (unsigned idx = 0; idx < params_.nreq; idx++) handle_abort(idx, rec);
    for (unsigned idx = 0; idx < params_.nreq; idx++) handle_request(idx, rec);
    handle_grant(rec);
    check_bus(rec);

    uint32_t req_mask = 0;
    uint32_t cancel_mask = 0;
    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      const uint32_t bit = 1u << idx;
      abort_eff_[idx] = rec.in[idx].abort || remembered(idx, cyc);
      if (rec.st.hs[idx] == kHsReq) req_mask |= bit;
      if (abort_eff_[idx] && !taken_[idx]) cancel_mask |= bit;
      chans_[idx].start_ignored = chans_[idx].si_next;
    }
    cancel_mask_ = cancel_mask;
    model_.step(req_mask, cancel_mask, own_mask_, rec.cg_en);
    if (!rec.cg_en) cg_low_seen_ = true;
    make_prediction(rec);
    prev_ = rec;
    have_prev_ = true;
    prev_gnt_ = gnt_;
  }

  // Final checks once the test has drained: the whole memory equals the reference memory.
  void finish(uint64_t cyc) {
    for (unsigned idx = 0; idx < params_.nreq; idx++)
      if (chans_[idx].active)
        fail(cyc, "channel " + std::to_string(idx) + " never ended its transfer");
    auto compare = [&](uint32_t addr) {
      if (slave_mem_.read(addr) != ref_.read(addr)) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "memory word 0x%08x is 0x%llx, the reference model has 0x%llx", addr,
                      static_cast<unsigned long long>(slave_mem_.read(addr)),
                      static_cast<unsigned long long>(ref_.read(addr)));
        fail(cyc, text);
      }
    };
    for (const auto& word : slave_mem_.words()) compare(word.first);
    for (const auto& word : ref_.words()) compare(word.first);
  }

 private:
  struct ChanRef {
    bool active = false;
    uint64_t accept = 0;
    uint64_t end_cycle = kNever;
    unsigned end_status = kStNone;
    bool done = false;
    bool error = false;
    unsigned status = kStNone;
    bool start_ignored = false;
    bool si_next = false;
    uint32_t src = 0;
    uint32_t dst = 0;
    uint64_t count = 0;
    std::vector<Chunk> plan;
    std::vector<uint64_t> chunk_base;
    std::vector<uint64_t> image;
    std::vector<uint64_t> initial;
    std::vector<uint8_t> word_state;
    unsigned tenures_done = 0;
    bool in_tenure = false;
    bool abort_seen = false;
    uint64_t abort_cycle = kNever;
    bool handback = false;
    bool error_seen = false;
    std::vector<uint64_t> buffer;
    uint64_t req_cycle = kNever;
    uint64_t last_end = kNever;
  };
  enum WordState : uint8_t { kWordUntouched = 0, kWordCopied = 1, kWordSlave = 2 };

  struct Tenure {
    bool active = false;
    unsigned chan = 0;
    uint64_t grant = 0;
    uint64_t first_own = 0;
    bool handback = false;
    bool ambiguous = false;
    bool write = false;
    uint32_t addr0 = 0;
    unsigned beats = 0;
    unsigned hburst = 0;
    unsigned chunk = 0;
    unsigned presented = 0;
    unsigned completed = 0;
    uint64_t cut_cycle = kNever;
    uint64_t err_c1 = kNever;
    uint64_t err_c2 = kNever;
    bool error = false;
    unsigned err_beat = 0;
    bool dp_active = false;
    unsigned dp_beat = 0;
  };

  struct TenureLen {
    uint64_t end = 0;
    unsigned extra = 0;  // cycles beyond B + 1
  };
  static constexpr size_t kTenureLog = 4096;

  std::string chan_text(unsigned idx) const { return "channel " + std::to_string(idx) + ": "; }

  // W for a measurement from cycle `from` to now: the longest tenure that ended since, less
  // B + 1. Every tenure that overlaps the window has ended by the grant or the fall of busy.
  unsigned window_waits(uint64_t from) const {
    unsigned extra = 0;
    for (auto entry = tenure_log_.rbegin(); entry != tenure_log_.rend() && entry->end >= from;
         ++entry)
      extra = std::max(extra, entry->extra);
    return extra;
  }

  bool remembered(unsigned idx, uint64_t cyc) const {
    const ChanRef& chan = chans_[idx];
    return chan.active && chan.abort_seen && chan.abort_cycle < cyc;
  }

  void on_reset(uint64_t cyc) {
    (void)cyc;
    bool busy_any = false;
    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      if (chans_[idx].active) busy_any = true;
      chans_[idx] = ChanRef();
    }
    if (armed_ && busy_any && !in_reset_) stats_.resets_in_op++;
    tenure_ = Tenure();
    tenure_log_.clear();
    released_chan_ = -1;
    model_.reset();
    armed_ = true;
    post_reset_ = true;
    in_reset_ = true;
    have_prev_ = false;
    cg_low_seen_ = false;
    prev_gnt_ = -1;
    for (unsigned idx = 0; idx < kMaxReq; idx++) abort_eff_[idx] = false;
    cancel_mask_ = 0;
    progress_cycle_ = cyc;
    pred_ = Prediction();
    pred_.step_en = true;
  }

  void check_post_reset(const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    post_reset_ = false;
    in_reset_ = false;
    const char* ref = " [channel spec, Error table: reset in operation]";
    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      const ChanOut& out = rec.out[idx];
      if (out.busy || out.done || out.error || out.start_ignored || out.status != kStNone)
        fail(cyc, chan_text(idx) + "status pins not cleared the cycle after reset" + ref);
      if (rec.st.hs[idx] != kHsIdle || rec.st.ctl[idx] != 0 || rec.st.mst[idx] != 0)
        fail(cyc, chan_text(idx) + "requester, control or master state not IDLE after reset" + ref);
    }
    if (rec.bus.htrans != kHtransIdle || rec.bus.hmaster != 0)
      fail(cyc, std::string("bus not IDLE the cycle after reset") + ref);
    if (rec.st.arb != kArbIdle || rec.st.pending != 0)
      fail(cyc, "arbiter not IDLE with no pending bit after reset [handshake spec, Arbiter]");
    // Pointer and winner reset values are not fixed by the specification: take them as seen.
    if (rec.st.pointer >= params_.nreq || rec.st.winner >= params_.nreq)
      fail(cyc,
           "pointer or winner out of range after reset [handshake spec, Arbiter: invariant I4]");
    model_.pointer = rec.st.pointer;
    model_.winner = rec.st.winner;
  }

  void check_arbiter(const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    char text[240];
    if (rec.st.arb != model_.state || rec.st.pending != model_.pending ||
        rec.st.pointer != model_.pointer ||
        (model_.state != kArbIdle && rec.st.winner != model_.winner)) {
      std::snprintf(text, sizeof text,
                    "arbiter state/pending/pointer/winner %u/0x%x/%u/%u, the model has "
                    "%u/0x%x/%u/%u (step_en %d) [handshake spec, Arbiter: tables and pointer rule]",
                    rec.st.arb, rec.st.pending, rec.st.pointer, rec.st.winner, model_.state,
                    model_.pending, model_.pointer, model_.winner, model_.step_en() ? 1 : 0);
      fail(cyc, text);
    }
    if (rec.st.phase != model_.phase || rec.st.step_en != model_.step_en()) {
      std::snprintf(text, sizeof text,
                    "divider phase/step enable on frozen_state %u/%d, the model has %u/%d "
                    "[handshake spec, Step enable; hang monitor spec, Frozen pins in zdma_top]",
                    rec.st.phase, rec.st.step_en ? 1 : 0, model_.phase, model_.step_en() ? 1 : 0);
      fail(cyc, text);
    }
  }

  // The cycles after an accepted start in t: CHECK in t+1 with the requester IDLE, CHECK left in
  // t+2, and for a command that passed with no abort up to t+2 the requester in REQ in t+3.
  void check_validation(unsigned idx, const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    const ChanRef& chan = chans_[idx];
    if (!chan.active || cyc <= chan.accept || cyc > chan.accept + 3) return;
    const char* ref = " [channel spec, Pins and endings]";
    const unsigned ctl = rec.st.ctl[idx];
    const unsigned hs = rec.st.hs[idx];
    if (cyc == chan.accept + 1) {
      if (ctl != kCtlCheck || hs != kHsIdle)
        fail(cyc, chan_text(idx) + "control state " + std::to_string(ctl) + ", requester " +
                      std::to_string(hs) + " the cycle after an accepted start; CHECK (" +
                      std::to_string(kCtlCheck) + ") with the requester IDLE expected" + ref);
    } else if (cyc == chan.accept + 2) {
      if (ctl == kCtlCheck || hs != kHsIdle)
        fail(cyc, chan_text(idx) + "still CHECK, or the requester not IDLE, two cycles after the "
                                   "start" + std::string(ref));
      if (chan.end_cycle == cyc && ctl != kCtlIdle)
        fail(cyc, chan_text(idx) + "control state not IDLE at a validation ending" + ref);
    } else if (chan.end_cycle == kNever && !chan.abort_seen && hs != kHsReq) {
      fail(cyc, chan_text(idx) +
                    "requester not in REQ three cycles after the start of a valid command" + ref);
    }
  }

  void check_requesters(const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      const unsigned before = prev_.st.hs[idx];
      const unsigned now = rec.st.hs[idx];
      const bool cancel = (cancel_mask_ >> idx) & 1u;
      unsigned expect = now;
      bool fixed = true;
      switch (before) {
        case kHsIdle: fixed = false; break;
        case kHsReq: expect = abort_eff_[idx] ? kHsIdle : kHsWait; break;
        case kHsWait:
          expect = prev_gnt_ == static_cast<int>(idx) ? kHsOwn : (cancel ? kHsIdle : kHsWait);
          break;
        default: fixed = false; break;
      }
      if (before == kHsIdle && now != kHsIdle && now != kHsReq) fixed = true, expect = kHsIdle;
      if (before == kHsOwn && now != kHsOwn && now != kHsIdle) fixed = true, expect = kHsIdle;
      if (fixed && now != expect) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "requester %u went %u -> %u, the requester table gives %u "
                      "(gnt %d, abort %d, cancel %d) [handshake spec, Requester]",
                      idx, before, now, expect, prev_gnt_, abort_eff_[idx] ? 1 : 0, cancel ? 1 : 0);
        fail(cyc, text);
      }
    }
  }

  void set_end(ChanRef& chan, uint64_t cyc) {
    chan.end_cycle = cyc;
    chan.end_status = chan.error_seen ? kStBusError : chan.abort_seen ? kStAborted : kStOk;
  }

  void check_levels(unsigned idx, const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    ChanRef& chan = chans_[idx];
    const ChanOut& out = rec.out[idx];
    char text[200];
    if (chan.active && chan.end_cycle == cyc) {
      const unsigned status = chan.end_status;
      const bool is_error = status_is_error(status);
      if (out.busy || out.done != !is_error || out.error != is_error || out.status != status) {
        std::snprintf(text, sizeof text,
                      "ending expected now: done %d error %d status %s with busy low; pins show "
                      "busy %d done %d error %d status %s [channel spec, Error table]",
                      !is_error, is_error, status_name(status), out.busy, out.done, out.error,
                      status_name(out.status));
        fail(cyc, chan_text(idx) + text);
      }
      finish_transfer(idx, cyc);
    } else if (chan.active && cyc > chan.accept) {
      if (!out.busy || out.done || out.error || out.status != kStNone) {
        std::snprintf(text, sizeof text,
                      "transfer running: busy 1, done 0, error 0, status NONE expected; pins "
                      "show busy %d done %d error %d status %s [channel spec, Pins and endings]",
                      out.busy, out.done, out.error, status_name(out.status));
        fail(cyc, chan_text(idx) + text);
      }
    } else if (!chan.active) {
      if (out.busy || out.done != chan.done || out.error != chan.error ||
          out.status != chan.status) {
        std::snprintf(text, sizeof text,
                      "idle: busy 0 and held levels done %d error %d status %s expected; pins "
                      "show busy %d done %d error %d status %s [channel spec, Pins and endings]",
                      chan.done, chan.error, status_name(chan.status), out.busy, out.done,
                      out.error, status_name(out.status));
        fail(cyc, chan_text(idx) + text);
      }
    }
    if (out.start_ignored != chan.start_ignored)
      fail(cyc, chan_text(idx) + "start_ignored is " + std::to_string(out.start_ignored) +
                    ", expected " + std::to_string(chan.start_ignored) +
                    " [channel spec, Pins and endings]");
  }

  void finish_transfer(unsigned idx, uint64_t cyc) {
    ChanRef& chan = chans_[idx];
    chan.active = false;
    chan.done = !status_is_error(chan.end_status);
    chan.error = status_is_error(chan.end_status);
    chan.status = chan.end_status;
    stats_.endings[chan.end_status & 7]++;
    progress_cycle_ = cyc;
    if (chan.abort_seen) {
      const uint64_t value = cyc - chan.abort_cycle;
      const unsigned waits = window_waits(chan.abort_cycle);
      last_lai_ = value;
      stats_.lai_count++;
      if (waits > 0)
        stats_.lai_count_waits++;
      else if (value > stats_.lai_max)
        stats_.lai_max = value;
      const unsigned bound = latency_ai(params_.nreq, params_.gate_div, params_.burst_max, waits);
      if (value > bound)
        fail(cyc, chan_text(idx) + "abort-to-idle " + std::to_string(value) +
                      " cycles exceeds L_AI " + std::to_string(bound) + " (T = B + 1 + " +
                      std::to_string(waits) + " from the tenures since the abort, any cg_en) " +
                      "[latency spec, Abort-to-idle]");
    }
    if (chan.plan.empty() || !image_check_[idx]) return;
    // Destination against the chunk-by-chunk image: copied words equal it, untouched words kept
    // their old value, completed chunks are whole, an OK ending has every word copied.
    const unsigned chunks_written = chan.tenures_done / 2;
    uint64_t word_index = 0;
    for (unsigned chunk = 0; chunk < chan.plan.size(); chunk++) {
      for (unsigned beat = 0; beat < chan.plan[chunk].beats; beat++, word_index++) {
        const uint32_t addr = chan.plan[chunk].dst + beat * wb_;
        const uint8_t state = chan.word_state[word_index];
        const uint64_t got = slave_mem_.read(addr);
        char text[220];
        if ((chan.end_status == kStOk || chunk < chunks_written) && state != kWordCopied) {
          std::snprintf(text, sizeof text,
                        "destination word 0x%08x of a completed chunk was not written "
                        "[channel spec, Copy and chunk plan]",
                        addr);
          fail(cyc, chan_text(idx) + text);
        } else if (state == kWordCopied && got != chan.image[word_index]) {
          std::snprintf(text, sizeof text,
                        "destination word 0x%08x is 0x%llx, the chunk-by-chunk image gives "
                        "0x%llx [channel spec, Copy and chunk plan]",
                        addr, static_cast<unsigned long long>(got),
                        static_cast<unsigned long long>(chan.image[word_index]));
          fail(cyc, chan_text(idx) + text);
        } else if (state == kWordUntouched && got != chan.initial[word_index]) {
          std::snprintf(text, sizeof text,
                        "destination word 0x%08x changed although its beat never completed "
                        "[channel spec, Error table]",
                        addr);
          fail(cyc, chan_text(idx) + text);
        }
      }
    }
  }

  void handle_start(unsigned idx, const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    const ChanIn& in = rec.in[idx];
    if (!in.start) return;
    if (rec.out[idx].busy) {
      chans_[idx].si_next = true;
      stats_.start_ignored++;
      return;
    }
    ChanRef chan;
    chan.active = true;
    chan.accept = cyc;
    chan.si_next = false;
    chan.src = in.src;
    chan.dst = in.dst;
    chan.count = in.count;
    progress_cycle_ = cyc;
    // The command and the abort of this cycle are registered and validated in CHECK (cycle + 1);
    // an abort in CHECK is taken in handle_abort. A validation ending is posted in cycle + 2.
    const unsigned verdict = validate_start(in.src, in.dst, in.count, in.abort, wb_);
    if (verdict != kStNone) {
      chan.end_cycle = cyc + 2;
      chan.end_status = verdict;
    } else {
      chan.plan = chunk_plan(in.src, in.dst, in.count, wb_, params_.burst_max);
      uint64_t base = 0;
      for (const Chunk& chunk : chan.plan) {
        chan.chunk_base.push_back(base);
        base += chunk.beats;
      }
      chan.image = copy_image(ref_, chan.plan, wb_);
      chan.word_state.assign(in.count, kWordUntouched);
      chan.initial.reserve(in.count);
      for (uint64_t word = 0; word < in.count; word++)
        chan.initial.push_back(ref_.read(static_cast<uint32_t>(in.dst + word * wb_)));
      chan.buffer.assign(params_.burst_max, 0);
    }
    chans_[idx] = chan;
  }

  void handle_abort(unsigned idx, const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    ChanRef& chan = chans_[idx];
    if (!rec.in[idx].abort || !chan.active || chan.accept >= cyc || chan.abort_seen) return;
    chan.abort_seen = true;
    chan.abort_cycle = cyc;
    unsigned phase = kAbBeforeReq;
    if (cyc == chan.accept + 1) {
      // Abort in CHECK: ABORTED in the next cycle unless the command already failed validation,
      // which comes first in the order of the checks.
      if (chan.end_cycle == kNever) set_end(chan, cyc + 1);
      stats_.abort_phase[kAbCheck]++;
      return;
    }
    switch (rec.st.hs[idx]) {
      case kHsIdle:
        phase = (chan.tenures_done == 0 && !chan.in_tenure) ? kAbBeforeReq : kAbBetween;
        set_end(chan, cyc + 1);
        break;
      case kHsReq:
        phase = kAbInReq;
        set_end(chan, cyc + 1);
        break;
      case kHsWait:
        if (gnt_ == static_cast<int>(idx)) {
          phase = kAbGrantCycle;
        } else if (!taken_[idx]) {
          if (!model_.step_en())
            phase = kAbWaitEnLow;
          else if (model_.sampling() && model_.pick() == idx)
            phase = kAbSampleCycle;
          else
            phase = kAbWaitEnHigh;
          set_end(chan, cyc + 1);
        } else {
          phase = kAbAfterSample;
          chan.handback = true;
        }
        break;
      default: {
        if (!tenure_.active || tenure_.chan != idx || cyc < tenure_.first_own) {
          fail(cyc, chan_text(idx) + "abort while OWN without a tenure (harness state)");
          break;
        }
        const bool held =
            cyc > tenure_.first_own && prev_.bus.htrans != kHtransIdle && !prev_.resp.hready;
        const bool on_bus = held || rec.bus.htrans != kHtransIdle;
        const unsigned beat = held ? tenure_.presented - 1 : tenure_.presented;
        if (cyc == tenure_.first_own)
          phase = kAbFirstOwn;
        else if (!on_bus)
          phase = kAbLastData;
        else if (tenure_.hburst == kHburstIncr16 && beat == 15)
          phase = kAbLastBeatIncr16;
        else
          phase = kAbMidBurst;
        if (!tenure_.handback) tenure_.cut_cycle = cyc;
        break;
      }
    }
    stats_.abort_phase[phase]++;
  }

  void handle_request(unsigned idx, const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    if (rec.st.hs[idx] != kHsReq) return;
    ChanRef& chan = chans_[idx];
    progress_cycle_ = cyc;
    const bool allowed = chan.active && chan.accept + 3 <= cyc && !chan.in_tenure &&
                         chan.tenures_done < 2 * chan.plan.size() &&
                         !(chan.abort_seen && chan.abort_cycle < cyc) &&
                         (chan.end_cycle == kNever || chan.end_cycle > cyc);
    if (!allowed)
      fail(cyc, chan_text(idx) +
                    "request with no tenure to ask for (idle, after an abort, or after the "
                    "last tenure) [channel spec, Error table; handshake spec, Requester]");
    chan.req_cycle = cyc;
    const bool first_req = chan.tenures_done == 0 && chan.last_end == kNever;
    const uint64_t delay = cyc - (first_req ? chan.accept : chan.last_end);
    uint64_t& low = first_req ? stats_.first_req_min : stats_.next_req_min;
    uint64_t& high = first_req ? stats_.first_req_max : stats_.next_req_max;
    if (delay < low) low = delay;
    if (delay > high) high = delay;
  }

  void handle_grant(const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    if (gnt_ < 0) return;
    const unsigned idx = static_cast<unsigned>(gnt_);
    if (rec.st.hs[idx] != kHsWait) {
      stats_.dropped_grants++;
      return;
    }
    ChanRef& chan = chans_[idx];
    stats_.grants++;
    progress_cycle_ = cyc;
    if (chan.req_cycle != kNever) {
      const uint64_t value = cyc - chan.req_cycle;
      const unsigned waits = window_waits(chan.req_cycle);
      stats_.lrg_count++;
      if (waits > 0)
        stats_.lrg_count_waits++;
      else if (value > stats_.lrg_max)
        stats_.lrg_max = value;
      if (grant_log_.size() < 100000) grant_log_.push_back(GrantEvent{cyc, idx, value, waits});
      const unsigned bound = latency_rg(params_.nreq, params_.gate_div, params_.burst_max, waits);
      if (value > bound)
        fail(cyc, chan_text(idx) + "request-to-grant " + std::to_string(value) +
                      " cycles exceeds L_RG " + std::to_string(bound) + " (T = B + 1 + " +
                      std::to_string(waits) + " from the tenures since the request, any cg_en) " +
                      "[latency spec, Request-to-grant]");
    }
    if (tenure_.active)
      fail(cyc, "grant while a tenure is still open [handshake spec, Arbiter: ownership]");
    Tenure tenure;
    tenure.active = true;
    tenure.chan = idx;
    tenure.grant = cyc;
    tenure.first_own = cyc + 1;
    if (!chan.active || chan.tenures_done >= 2 * chan.plan.size()) {
      fail(cyc, chan_text(idx) + "grant taken with no tenure to do [handshake spec, Requester]");
      tenure.handback = true;
    } else if (chan.handback) {
      tenure.handback = true;
    } else {
      tenure.ambiguous = chan.abort_seen && chan.abort_cycle == cyc;
      const unsigned index = chan.tenures_done;
      const Chunk& chunk = chan.plan[index / 2];
      tenure.chunk = index / 2;
      tenure.write = index % 2;
      tenure.addr0 = tenure.write ? chunk.dst : chunk.src;
      tenure.beats = chunk.beats;
      tenure.hburst = chunk.hburst;
    }
    chan.in_tenure = true;
    chan.req_cycle = kNever;
    tenure_ = tenure;
  }

  void check_bus(const CycleRec& rec) {
    const uint64_t cyc = rec.cycle;
    int owner = -1;
    unsigned owners = 0;
    for (unsigned idx = 0; idx < params_.nreq; idx++)
      if (rec.st.hs[idx] == kHsOwn) owner = static_cast<int>(idx), owners++;
    if (owners > 1)
      fail(cyc, "more than one requester owns the bus [handshake spec, Arbiter: ownership]");
    if (owner < 0) {
      if (rec.bus.hmaster != 0)
        fail(cyc, "m_hmaster not 0 with nobody owning [channel spec, Master multiplexer]");
      if (rec.bus.htrans != kHtransIdle)
        fail(cyc, "HTRANS not IDLE with nobody owning [channel spec, The AHB-Lite subset]");
      if (rec.bus.haddr != 0 || rec.bus.hburst != 0 || rec.bus.hsize != 0 || rec.bus.hwrite != 0 ||
          rec.bus.hwdata != 0)
        fail(cyc,
             "master port not all zeros with nobody owning [channel spec, Master multiplexer]");
    } else if (rec.bus.hmaster != static_cast<unsigned>(owner)) {
      fail(cyc, "m_hmaster " + std::to_string(rec.bus.hmaster) + " is not the owner " +
                    std::to_string(owner) + " [channel spec, Master multiplexer]");
    }
    if (released_chan_ >= 0) {
      if (rec.st.hs[released_chan_] == kHsOwn)
        fail(cyc, chan_text(released_chan_) +
                      "still OWN the cycle after its last data phase [channel spec, The AHB-Lite "
                      "subset: tenure timing]");
      released_chan_ = -1;
    }
    if (!tenure_.active) {
      if (owner >= 0)
        fail(cyc, chan_text(owner) +
                      "owns the bus without a grant [handshake spec, Arbiter: ownership]");
      return;
    }
    if (cyc < tenure_.first_own) return;
    Tenure& ten = tenure_;
    ChanRef& chan = chans_[ten.chan];
    if (owner != static_cast<int>(ten.chan)) {
      fail(cyc, chan_text(ten.chan) +
                    "left OWN before its burst ended [channel spec, The AHB-Lite subset: tenure "
                    "timing; Error table]");
      ten.active = false;
      chan.in_tenure = false;
      return;
    }
    char text[240];
    const bool first = cyc == ten.first_own;
    if (first && ten.ambiguous) {
      if (rec.bus.htrans == kHtransIdle) {
        ten.handback = true;
        stats_.grant_abort_handback++;
      } else {
        ten.cut_cycle = cyc;
        stats_.grant_abort_beat++;
      }
    }
    const bool held = !first && prev_.bus.htrans != kHtransIdle && !prev_.resp.hready;
    const bool second_err = ten.dp_active && rec.resp.hresp && rec.resp.hready;
    const bool stop = ten.handback || ten.cut_cycle < cyc || ten.err_c1 < cyc;
    if (rec.bus.htrans == kHtransIdle) {
      if (held && !second_err)
        fail(cyc,
             "address phase withdrawn while HREADY was low [channel spec, The AHB-Lite subset]");
      if (!held && !stop && ten.presented < ten.beats) {
        std::snprintf(text, sizeof text,
                      "beat %u of %u not presented in this cycle (first OWN cycle NONSEQ, no gap "
                      "inside a burst) [channel spec, The AHB-Lite subset: tenure timing]",
                      ten.presented, ten.beats);
        fail(cyc, chan_text(ten.chan) + text);
      }
    } else if (held) {
      if (second_err)
        fail(cyc,
             "address phase not withdrawn to IDLE in the second ERROR cycle "
             "[channel spec, Error table]");
    } else {
      const unsigned beat = ten.presented;
      if (ten.handback) {
        fail(cyc, chan_text(ten.chan) +
                      "beat on a grant that must be handed back (abort after the sample) "
                      "[channel spec, Error table]");
      } else if (stop) {
        fail(cyc,
             chan_text(ten.chan) +
                 (ten.err_c1 < cyc ? std::string("new address phase after the ERROR response "
                                                 "[channel spec, Error table]")
                                   : std::string("new address phase after the abort cycle "
                                                 "[channel spec, Error table: abort mid-burst]")));
      } else if (beat >= ten.beats) {
        fail(cyc, chan_text(ten.chan) +
                      "more beats than the chunk plan [channel spec, Copy and chunk plan]");
      } else {
        const uint32_t addr = ten.addr0 + beat * wb_;
        const unsigned htrans = beat == 0 ? kHtransNonseq : kHtransSeq;
        const unsigned hsize = params_.hdata_w == 64 ? kHsize64 : kHsize32;
        if (rec.bus.htrans != htrans || rec.bus.haddr != addr ||
            rec.bus.hwrite != (ten.write ? 1u : 0u) || rec.bus.hburst != ten.hburst ||
            rec.bus.hsize != hsize) {
          std::snprintf(text, sizeof text,
                        "beat %u: HTRANS %u HADDR 0x%08x HWRITE %u HBURST %s, the chunk plan "
                        "gives %u 0x%08x %u %s [channel spec, Copy and chunk plan: burst types]",
                        beat, rec.bus.htrans, rec.bus.haddr, rec.bus.hwrite,
                        hburst_name(rec.bus.hburst), htrans, addr, ten.write ? 1u : 0u,
                        hburst_name(ten.hburst));
          fail(cyc, chan_text(ten.chan) + text);
        }
      }
      ten.presented++;
    }
    bool completed_now = false;
    if (ten.dp_active) {
      const unsigned beat = ten.dp_beat;
      const uint32_t addr = ten.addr0 + beat * wb_;
      if (ten.write && beat < chan.buffer.size() && rec.bus.hwdata != chan.buffer[beat]) {
        std::snprintf(text, sizeof text,
                      "HWDATA 0x%llx of write beat %u is not the word read, 0x%llx "
                      "[channel spec, Copy and chunk plan]",
                      static_cast<unsigned long long>(rec.bus.hwdata), beat,
                      static_cast<unsigned long long>(chan.buffer[beat]));
        fail(cyc, chan_text(ten.chan) + text);
      }
      if (!rec.resp.hready) {
        if (rec.resp.hresp) ten.err_c1 = cyc;
      } else {
        completed_now = true;
        ten.dp_active = false;
        progress_cycle_ = cyc;
        if (rec.resp.hresp) {
          ten.error = true;
          ten.err_c2 = cyc;
          ten.err_beat = beat;
          chan.error_seen = true;
          if (ten.write) {
            mark_word(chan, ten, beat, kWordSlave);
            ref_.write(addr, slave_mem_.read(addr));
          }
          const unsigned pos = beat == 0 ? 0 : (beat + 1 == ten.beats ? 2 : 1);
          stats_.error_pos[ten.write][pos]++;
        } else {
          ten.completed++;
          stats_.data_beats++;
          if (ten.write) {
            ref_.write(addr, chan.buffer[beat]);
            mark_word(chan, ten, beat, kWordCopied);
          } else {
            if (rec.resp.hrdata != ref_.read(addr))
              fail(cyc, "slave read data differs from the reference memory (harness fault)");
            if (beat < chan.buffer.size()) chan.buffer[beat] = rec.resp.hrdata;
          }
        }
      }
    }
    if (rec.bus.htrans != kHtransIdle && rec.resp.hready) {
      ten.dp_active = true;
      ten.dp_beat = ten.presented - 1;
    }
    const bool end_now = (first && ten.handback) || (ten.error && ten.err_c2 == cyc) ||
                         (completed_now && !ten.dp_active && rec.bus.htrans == kHtransIdle &&
                          (ten.presented >= ten.beats || ten.cut_cycle <= cyc));
    if (end_now) finalize_tenure(cyc);
  }

  void mark_word(ChanRef& chan, const Tenure& ten, unsigned beat, uint8_t state) {
    const uint64_t index = chan.chunk_base[ten.chunk] + beat;
    if (index < chan.word_state.size()) chan.word_state[index] = state;
  }

  void finalize_tenure(uint64_t cyc) {
    Tenure& ten = tenure_;
    ChanRef& chan = chans_[ten.chan];
    ten.active = false;
    chan.in_tenure = false;
    chan.last_end = cyc;
    released_chan_ = static_cast<int>(ten.chan);
    // The bounds' premise is the tenure length: T = B + 1 + W, from the grant's next cycle to the
    // last data phase.
    const uint64_t length = cyc - ten.first_own + 1;
    const unsigned extra =
        length > params_.burst_max + 1 ? static_cast<unsigned>(length - params_.burst_max - 1) : 0;
    if (tenure_log_.size() >= kTenureLog) tenure_log_.erase(tenure_log_.begin());
    tenure_log_.push_back(TenureLen{cyc, extra});
    if (extra > stats_.max_tenure_waits) stats_.max_tenure_waits = extra;
    if (ten.handback) {
      stats_.handbacks++;
    } else {
      if (ten.presented > 0) stats_.bursts[ten.write][ten.hburst & 7]++;
      if (!ten.error && ten.completed == ten.beats) chan.tenures_done++;
    }
    if (ten.error || chan.abort_seen || chan.tenures_done == 2 * chan.plan.size())
      set_end(chan, cyc + 1);
  }

  void make_prediction(const CycleRec& rec) {
    Prediction pred;
    pred.step_en = model_.step_en();
    pred.phase = model_.phase;
    pred.arb = model_.state;
    pred.pending = model_.pending;
    pred.sampling = model_.sampling();
    pred.pick = model_.pick();
    for (unsigned idx = 0; idx < params_.nreq; idx++) {
      pred.taken[idx] = model_.taken(idx);
      const bool cancel = (cancel_mask_ >> idx) & 1u;
      switch (rec.st.hs[idx]) {
        case kHsReq: pred.hs[idx] = abort_eff_[idx] ? kHsIdle : kHsWait; break;
        case kHsWait:
          pred.hs[idx] = gnt_ == static_cast<int>(idx) ? kHsOwn : (cancel ? kHsIdle : kHsWait);
          break;
        case kHsOwn:
          pred.released[idx] = released_chan_ == static_cast<int>(idx);
          pred.hs[idx] = pred.released[idx] ? kHsIdle : kHsOwn;
          break;
        default: pred.hs[idx] = kHsIdle; break;
      }
    }
    bool owned = false;
    for (unsigned idx = 0; idx < params_.nreq; idx++) owned = owned || pred.hs[idx] == kHsOwn;
    if (pred.step_en && pred.arb == kArbGrant && !owned) pred.gnt = static_cast<int>(model_.winner);
    if (tenure_.active) {
      pred.owner = static_cast<int>(tenure_.chan);
      pred.presented = tenure_.presented;
      pred.beats = tenure_.beats;
      pred.hburst = tenure_.hburst;
      pred.write = tenure_.write;
      pred.first_own = tenure_.first_own;
      pred.handback = tenure_.handback;
    }
    pred_ = pred;
  }

  TopParams params_;
  unsigned wb_;
  const SparseMem& slave_mem_;
  SparseMem ref_;
  ArbModel model_;
  ChanRef chans_[kMaxReq];
  bool image_check_[kMaxReq] = {true, true, true, true, true, true, true, true,
                                true, true, true, true, true, true, true, true};
  Tenure tenure_;
  std::vector<TenureLen> tenure_log_;
  uint64_t last_lai_ = 0;
  int released_chan_ = -1;
  bool armed_ = false;
  bool post_reset_ = false;
  bool in_reset_ = false;
  bool have_prev_ = false;
  bool cg_low_seen_ = false;
  CycleRec prev_;
  int gnt_ = -1;
  int prev_gnt_ = -1;
  uint32_t own_mask_ = 0;
  uint32_t cancel_mask_ = 0;
  bool taken_[kMaxReq] = {};
  bool abort_eff_[kMaxReq] = {};
  Prediction pred_;
  Stats stats_;
  std::vector<std::string> failures_;
  std::vector<GrantEvent> grant_log_;
  uint64_t first_fail_cycle_ = 0;
  uint64_t progress_cycle_ = 0;
};

}  // namespace zdma_tb
