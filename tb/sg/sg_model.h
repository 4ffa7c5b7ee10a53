// Reference model of the scatter-gather fetcher's walk, written from its specification: from the
// memory image, the slave's ERROR addresses and a cycle-independent start/abort, it predicts the
// channel's copies, the STATUS words, the ending, desc_addr, completed, irq and the fetcher's jobs.
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "../top/ahb_slave.h"
#include "../top/ref_model.h"

namespace zdma_tb {

// Interface (the unit and system tests include it; nothing here depends on a testbench):
//   SgModel model(hdata_w, burst_max, completed_w);
//   SgWalk walk = model.walk(mem, is_error, head_addr, abort_in_check);
//     mem       the memory before the start: a SparseMem, or an SgMemRead function of the word
//               address (read only; the model keeps its own overlay)
//     is_error  is_error(addr, write): the slave answers ERROR at this word address
//     abort_in_check  abort high in the start cycle or the CHECK cycle
//   SgWalk cut = model.stopped(walk, handed, written_back);
//     the walk stopped by an abort (done ABORTED) after `handed` chan_start pulses and
//     `written_back` STATUS words, both as observed: the copies of all but the last handed
//     descriptor complete, the last one cut anywhere unless written back (its destination words
//     in `maybe`), the first `written_back` STATUS words; no job and no hand-off after.
//   SgWalk: jobs (fetcher tenures in order: F(k) the fetch of Dk, WB(k) its STATUS write),
//     handed (descriptors given to the channel, with the channel's ending and its tenures),
//     writebacks (STATUS words written, in order), done/error/status/desc_addr (the ending),
//     completed (saturated), irq_pulses, image (final value of every word the walk writes),
//     maybe (words that hold either this value or their old one), valid/note (false when the
//     result would depend on timing: a copy touching a descriptor of the walk), capped (a chain
//     longer than kMaxDescs, a cyclic list: the prefix only, for a walk stopped by an abort).
//   sg_lat_rg(gate_div, tenure), sg_lat_ai(...), sg_prefetch_bound(...), sg_restart_bound(...):
//     the hand-off and abort bounds of the specification at NREQ 2 (the fetcher and its channel
//     on one arbiter), T the longest tenure, max(BURST_MAX, B_F) + 1 + W.

// Walk status codes: 0 to 6 the channel's, 7 to 9 the fetcher's.
enum SgStatusCode : unsigned {
  kSgStNone = 0,
  kSgStOk = 1,
  kSgStZero = 2,
  kSgStAborted = 3,
  kSgStMisaligned = 4,
  kSgStRange = 5,
  kSgStBusError = 6,
  kSgStFetchError = 7,
  kSgStWbError = 8,
  kSgStDescMisaligned = 9,
};

inline bool sg_status_is_error(unsigned status) { return status >= kSgStMisaligned; }

inline const char* sg_status_name(unsigned status) {
  static const char* const kNames[] = {
      "NONE",      "OK",          "ZERO",     "ABORTED",         "MISALIGNED", "RANGE",
      "BUS_ERROR", "FETCH_ERROR", "WB_ERROR", "DESC_MISALIGNED", "code10",     "code11",
      "code12",    "code13",      "code14",   "code15"};
  return kNames[status & 15];
}

enum SgWalkState : unsigned {
  kSgIdle = 0,
  kSgCheck = 1,
  kSgFetch = 2,
  kSgStart = 3,
  kSgCopy = 4,
  kSgWait = 5,
  kSgLast = 6,
  kSgStop = 7,
};

inline const char* sg_state_name(unsigned state) {
  static const char* const kNames[] = {"IDLE", "CHECK", "FETCH", "START",
                                       "COPY", "WAIT",  "LAST",  "STOP"};
  return kNames[state & 7];
}

// Descriptor layout: 32 bytes aligned to 32; CTRL holds COUNT, LAST and IRQ.
constexpr uint32_t kSgDescBytes = 32;
constexpr uint32_t kSgOfsSrc = 0x00;
constexpr uint32_t kSgOfsDst = 0x04;
constexpr uint32_t kSgOfsCtrl = 0x08;
constexpr uint32_t kSgOfsNext = 0x0c;
constexpr uint32_t kSgOfsStatus = 0x10;
constexpr uint32_t kSgCtrlLast = 1u << 16;
constexpr uint32_t kSgCtrlIrq = 1u << 17;

inline bool sg_aligned(uint32_t addr) { return addr % kSgDescBytes == 0; }

// 32-bit little-endian words in a memory of HDATA_W words.
inline uint32_t sg_read32(const SparseMem& mem, uint32_t addr) {
  if (mem.word_bytes() == 4) return static_cast<uint32_t>(mem.read(addr));
  const uint64_t word = mem.read(addr & ~7u);
  return static_cast<uint32_t>((addr & 4u) ? word >> 32 : word);
}
inline void sg_write32(SparseMem& mem, uint32_t addr, uint32_t value) {
  if (mem.word_bytes() == 4) {
    mem.write(addr, value);
    return;
  }
  uint64_t word = mem.read(addr & ~7u);
  if (addr & 4u)
    word = (word & 0xffffffffULL) | (static_cast<uint64_t>(value) << 32);
  else
    word = (word & ~0xffffffffULL) | value;
  mem.write(addr & ~7u, word);
}

struct SgDesc {
  uint32_t addr = 0;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t ctrl = 0;
  uint32_t next = 0;
  unsigned count() const { return ctrl & 0xffffu; }
  bool last() const { return (ctrl & kSgCtrlLast) != 0; }
  bool irq() const { return (ctrl & kSgCtrlIrq) != 0; }
};

// One tenure of the channel: a read or write burst of a chunk.
struct SgBurst {
  uint32_t addr = 0;
  unsigned beats = 0;
  unsigned hburst = 0;
  bool write = false;
  bool error = false;  // a beat of it takes ERROR: the tenure is cut there
};

struct SgHandOff {
  SgDesc desc;
  unsigned chan_status = kStNone;  // the channel's ending of it, when it runs to its end
  std::vector<SgBurst> bursts;     // the channel's tenures in order, up to the one with ERROR
  std::unordered_map<uint32_t, uint64_t> writes;  // the words its copy writes, run to its end
};

enum SgJobKind : unsigned { kSgJobFetch = 0, kSgJobWriteBack = 1 };

struct SgJob {
  SgJobKind kind = kSgJobFetch;
  uint32_t desc = 0;
  bool error = false;  // a beat of the tenure takes ERROR
};

inline std::string sg_job_text(const SgJob& job) {
  char text[48];
  std::snprintf(text, sizeof text, "%s(0x%08x)%s", job.kind == kSgJobFetch ? "F" : "WB", job.desc,
                job.error ? "!" : "");
  return text;
}

struct SgWriteBack {
  uint32_t desc = 0;
  unsigned status = kSgStOk;
  bool irq = false;
};

struct SgWalk {
  uint32_t head = 0;
  bool valid = true;
  bool capped = false;  // the chain goes on past kMaxDescs (a cyclic list): only a prefix
  std::string note;
  std::vector<SgJob> jobs;
  std::vector<SgHandOff> handed;
  std::vector<SgWriteBack> writebacks;
  bool done = false;
  bool error = false;
  unsigned status = kSgStNone;
  uint32_t desc_addr = 0;
  uint64_t completed = 0;
  unsigned irq_pulses = 0;
  std::unordered_map<uint32_t, uint64_t> image;
  std::unordered_map<uint32_t, uint64_t> maybe;
  // Every descriptor address of the walk, for the tests' bookkeeping.
  std::unordered_map<uint32_t, SgDesc> descs;
};

using SgErrorFn = std::function<bool(uint32_t, bool)>;
// A word of HDATA_W bits at a word-aligned byte address.
using SgMemRead = std::function<uint64_t(uint32_t)>;

inline uint32_t sg_read32(const SgMemRead& read, unsigned word_bytes, uint32_t addr) {
  if (word_bytes == 4) return static_cast<uint32_t>(read(addr));
  const uint64_t word = read(addr & ~7u);
  return static_cast<uint32_t>((addr & 4u) ? word >> 32 : word);
}

// At NREQ 2 the first round waits for no third channel: F = 3D, L_RG = P + F with
// P = max(3D, T + D) and T the longest tenure.
inline unsigned sg_lat_rg(unsigned gate_div, unsigned tenure) {
  return std::max(3 * gate_div, tenure + gate_div) + 3 * gate_div;
}
// L_AI at NREQ 2: max(2D + 1, T + D); the walk's busy falls at most L_AI + 2 after an abort.
inline unsigned sg_lat_ai(unsigned gate_div, unsigned tenure) {
  return std::max(2 * gate_div + 1, tenure + gate_div);
}
// E = e_(k+1) - s_k <= 2 L_RG + B_F + 6 + W; with no WB(k-1) (k = 0) smaller by 4 + W1 + L_RG.
inline unsigned sg_prefetch_bound(unsigned lat_rg, unsigned fetch_beats, unsigned waits,
                                  bool with_writeback, unsigned wb_waits) {
  const unsigned full = 2 * lat_rg + fetch_beats + 6 + waits;
  return with_writeback ? full : full - (4 + wb_waits + lat_rg);
}
// R = s_(k+1) - d_k <= 2 L_RG + B_F + 5 + W.
inline unsigned sg_restart_bound(unsigned lat_rg, unsigned fetch_beats, unsigned waits) {
  return 2 * lat_rg + fetch_beats + 5 + waits;
}

class SgModel {
 public:
  SgModel(unsigned hdata_w, unsigned burst_max, unsigned completed_w)
      : word_bytes_(hdata_w / 8), burst_max_(burst_max), completed_w_(completed_w) {}

  unsigned word_bytes() const { return word_bytes_; }
  unsigned fetch_beats() const { return word_bytes_ == 4 ? 4 : 2; }
  uint64_t completed_max() const {
    return completed_w_ >= 64 ? ~0ULL : (1ULL << completed_w_) - 1;
  }

  // Longest chain the model follows (a cyclic list runs until an abort).
  static constexpr unsigned kMaxDescs = 2048;

  // The walk from the start to its ending, with no abort after the CHECK cycle.
  SgWalk walk(const SparseMem& mem, const SgErrorFn& is_error, uint32_t head,
              bool abort_in_check) const {
    return walk([&mem](uint32_t addr) { return mem.read(addr); }, is_error, head, abort_in_check);
  }

  SgWalk walk(const SgMemRead& mem, const SgErrorFn& is_error, uint32_t head,
              bool abort_in_check) const {
    SgWalk walk;
    walk.head = head;
    walk.desc_addr = head;
    std::vector<uint32_t> touched;
    run(walk, mem, is_error, head, abort_in_check, touched);
    // A copy that reads or writes a descriptor of the walk races its fetches and write-backs.
    for (uint32_t word : touched) {
      const uint32_t base = word & ~(kSgDescBytes - 1);
      if (walk.descs.count(base)) {
        walk.valid = false;
        walk.note = "a copy touches the descriptor at " + std::to_string(base);
      }
    }
    return walk;
  }

  // The same walk stopped by an abort after `handed` hand-offs and `written_back` STATUS words, as
  // observed: the copies of D0 .. D(h-2) complete (each was followed by a hand-off), D(h-1) cut
  // anywhere unless written back, the first `written_back` STATUS words of the full walk, ending
  // done ABORTED at the last descriptor handed over (head_addr if none). Counts beyond the full
  // walk are clamped; the caller checks them against the specification's ranges.
  SgWalk stopped(const SgWalk& full, unsigned handed, unsigned written_back) const {
    SgWalk cut;
    cut.head = full.head;
    cut.valid = full.valid;
    cut.capped = full.capped;
    cut.note = full.note;
    cut.descs = full.descs;
    cut.jobs = full.jobs;
    handed = std::min<unsigned>(handed, full.handed.size());
    written_back = std::min<unsigned>(written_back, full.writebacks.size());
    for (unsigned index = 0; index < handed; index++) {
      const SgHandOff& hand = full.handed[index];
      cut.handed.push_back(hand);
      const bool complete = index + 1 < handed || written_back >= handed;
      auto& into = complete ? cut.image : cut.maybe;
      for (const auto& word : hand.writes) into[word.first] = word.second;
    }
    for (unsigned index = 0; index < written_back; index++) {
      const SgWriteBack& wb = full.writebacks[index];
      cut.writebacks.push_back(wb);
      cut.image[wb.desc + kSgOfsStatus] = wb.status;
      if (cut.completed < completed_max()) cut.completed++;
      if (wb.irq) cut.irq_pulses++;
    }
    end(cut, kSgStAborted, handed ? cut.handed.back().desc.addr : full.head);
    return cut;
  }

 private:
  // The walk's view of memory: its own writes so far over the image before the start.
  struct View {
    const SgMemRead& base;
    const std::unordered_map<uint32_t, uint64_t>& earlier;
    const std::unordered_map<uint32_t, uint64_t>& own;
    uint64_t read(uint32_t addr) const {
      auto found = own.find(addr);
      if (found != own.end()) return found->second;
      found = earlier.find(addr);
      return found == earlier.end() ? base(addr) : found->second;
    }
  };

  SgDesc read_desc(const SgMemRead& mem, uint32_t addr) const {
    SgDesc desc;
    desc.addr = addr;
    desc.src = sg_read32(mem, word_bytes_, addr + kSgOfsSrc);
    desc.dst = sg_read32(mem, word_bytes_, addr + kSgOfsDst);
    desc.ctrl = sg_read32(mem, word_bytes_, addr + kSgOfsCtrl);
    desc.next = sg_read32(mem, word_bytes_, addr + kSgOfsNext);
    return desc;
  }

  // A fetch is one burst of B_F beats at desc+0x00; an ERROR on any beat voids the descriptor.
  bool fetch_fails(const SgErrorFn& is_error, uint32_t addr) const {
    for (unsigned beat = 0; beat < fetch_beats(); beat++)
      if (is_error(addr + beat * word_bytes_, false)) return true;
    return false;
  }

  // The channel's ending and tenures for one command (channel specification: validation, then
  // forward chunk by chunk; a read chunk with ERROR writes nothing, a write chunk leaves the beats
  // before the ERROR). The copy's writes go to hand.writes.
  unsigned channel(SgHandOff& hand, const SgMemRead& mem, const SgWalk& walk,
                   const SgErrorFn& is_error) const {
    const SgDesc& desc = hand.desc;
    const unsigned check = validate_start(desc.src, desc.dst, desc.count(), false, word_bytes_);
    if (check != kStNone) return check;
    View view{mem, walk.image, hand.writes};
    std::vector<uint64_t> buffer;
    for (const Chunk& chunk :
         chunk_plan(desc.src, desc.dst, desc.count(), word_bytes_, burst_max_)) {
      SgBurst read_burst{chunk.src, chunk.beats, chunk.hburst, false, false};
      buffer.clear();
      for (unsigned beat = 0; beat < chunk.beats; beat++) {
        const uint32_t addr = chunk.src + beat * word_bytes_;
        if (is_error(addr, false)) {
          read_burst.error = true;
          hand.bursts.push_back(read_burst);
          return kStBusError;
        }
        buffer.push_back(view.read(addr));
      }
      hand.bursts.push_back(read_burst);
      SgBurst write_burst{chunk.dst, chunk.beats, chunk.hburst, true, false};
      for (unsigned beat = 0; beat < chunk.beats; beat++) {
        const uint32_t addr = chunk.dst + beat * word_bytes_;
        if (is_error(addr, true)) {
          write_burst.error = true;
          hand.bursts.push_back(write_burst);
          return kStBusError;
        }
        hand.writes[addr] = buffer[beat];
      }
      hand.bursts.push_back(write_burst);
    }
    return kStOk;
  }

  // The words a copy reads and writes, for the timing-independence check.
  void copy_words(const SgDesc& desc, std::vector<uint32_t>& words) const {
    if (validate_start(desc.src, desc.dst, desc.count(), false, word_bytes_) != kStNone) return;
    for (unsigned word = 0; word < desc.count(); word++) {
      words.push_back(desc.src + word * word_bytes_);
      words.push_back(desc.dst + word * word_bytes_);
    }
  }

  void end(SgWalk& walk, unsigned status, uint32_t desc_addr) const {
    walk.status = status;
    walk.done = status == kSgStOk || status == kSgStAborted;
    walk.error = !walk.done;
    walk.desc_addr = desc_addr;
  }

  void write_back(SgWalk& walk, const SgDesc& desc, unsigned status) const {
    walk.writebacks.push_back({desc.addr, status, desc.irq()});
    // The STATUS word is written whole: STATUS at 32, {0, STATUS} at 64 (0x14 written 0).
    walk.image[desc.addr + kSgOfsStatus] = status;
    if (walk.completed < completed_max()) walk.completed++;
    if (desc.irq()) walk.irq_pulses++;
  }

  void run(SgWalk& walk, const SgMemRead& mem, const SgErrorFn& is_error, uint32_t head,
           bool abort_in_check, std::vector<uint32_t>& touched) const {
    // CHECK: the head pointer first, then the abort.
    if (!sg_aligned(head)) return end(walk, kSgStDescMisaligned, head);
    if (abort_in_check) return end(walk, kSgStAborted, head);
    walk.jobs.push_back({kSgJobFetch, head, fetch_fails(is_error, head)});
    if (walk.jobs.back().error) return end(walk, kSgStFetchError, head);
    SgDesc cur = read_desc(mem, head);
    walk.descs[head] = cur;
    uint32_t prev_addr = 0;
    unsigned prev_status = kSgStNone;
    for (unsigned index = 0;; index++) {
      if (index >= kMaxDescs) {
        walk.capped = true;
        return;
      }
      // s_k: Dk handed over; WB(k-1) queued, then the prefetch F(k+1).
      SgHandOff hand;
      hand.desc = cur;
      if (index >= 1) {
        const bool wb_error = is_error(prev_addr + kSgOfsStatus, true);
        walk.jobs.push_back({kSgJobWriteBack, prev_addr, wb_error});
        if (wb_error) {
          // The walk stops at once: the channel is aborted, the prefetch dropped; the copy of Dk
          // is cut anywhere.
          hand.chan_status = channel(hand, mem, walk, is_error);
          for (const auto& word : hand.writes) walk.maybe[word.first] = word.second;
          copy_words(cur, touched);
          walk.handed.push_back(hand);
          return end(walk, kSgStWbError, prev_addr);
        }
        write_back(walk, walk.descs[prev_addr], prev_status);
      }
      const bool next_usable = !cur.last() && sg_aligned(cur.next);
      bool fetch_error = false;
      if (next_usable) {
        fetch_error = fetch_fails(is_error, cur.next);
        walk.jobs.push_back({kSgJobFetch, cur.next, fetch_error});
      }
      hand.chan_status = channel(hand, mem, walk, is_error);
      for (const auto& word : hand.writes) walk.image[word.first] = word.second;
      copy_words(cur, touched);
      walk.handed.push_back(hand);
      const unsigned chan_status = hand.chan_status;
      // A channel rejection or copy error: Dk not written back, the queued jobs finish (the
      // prefetch's result dropped), the channel's code.
      if (chan_status != kStOk && chan_status != kStZero) return end(walk, chan_status, cur.addr);
      if (!next_usable || fetch_error) {
        // LAST: the final write-back, then the ending held for Dk.
        const bool wb_error = is_error(cur.addr + kSgOfsStatus, true);
        walk.jobs.push_back({kSgJobWriteBack, cur.addr, wb_error});
        if (wb_error) return end(walk, kSgStWbError, cur.addr);
        write_back(walk, cur, chan_status);
        if (cur.last()) return end(walk, kSgStOk, cur.addr);
        if (!sg_aligned(cur.next)) return end(walk, kSgStDescMisaligned, cur.next);
        return end(walk, kSgStFetchError, cur.next);
      }
      prev_addr = cur.addr;
      prev_status = chan_status;
      cur = read_desc(mem, cur.next);
      if (!walk.descs.count(cur.addr)) walk.descs[cur.addr] = cur;
    }
  }

  unsigned word_bytes_;
  unsigned burst_max_;
  unsigned completed_w_;
};

}  // namespace zdma_tb
