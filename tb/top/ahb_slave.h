// AHB-Lite slave memory model for the C++ tests: sparse word memory, random wait states on a seed,
// the two-cycle ERROR response on chosen addresses, and checks of the master side every cycle.
#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace zdma_tb {

constexpr unsigned kHtransIdle = 0;
constexpr unsigned kHtransBusy = 1;
constexpr unsigned kHtransNonseq = 2;
constexpr unsigned kHtransSeq = 3;
constexpr unsigned kHburstSingle = 0;
constexpr unsigned kHburstIncr = 1;
constexpr unsigned kHburstIncr4 = 3;
constexpr unsigned kHburstIncr8 = 5;
constexpr unsigned kHburstIncr16 = 7;
constexpr unsigned kHsize32 = 2;
constexpr unsigned kHsize64 = 3;
constexpr unsigned kHprotData = 3;
constexpr uint32_t kKbBytes = 1024;

inline uint64_t mix64(uint64_t value) {
  value += 0x9e3779b97f4a7c15ULL;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ULL;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebULL;
  return value ^ (value >> 31);
}

// Beats of a burst of fixed length (SINGLE is one); 0 for INCR and the reserved WRAP codes.
inline unsigned hburst_beats(unsigned hburst) {
  switch (hburst) {
    case kHburstSingle: return 1;
    case kHburstIncr4: return 4;
    case kHburstIncr8: return 8;
    case kHburstIncr16: return 16;
    default: return 0;
  }
}

inline const char* hburst_name(unsigned hburst) {
  switch (hburst) {
    case kHburstSingle: return "SINGLE";
    case kHburstIncr: return "INCR";
    case kHburstIncr4: return "INCR4";
    case kHburstIncr8: return "INCR8";
    case kHburstIncr16: return "INCR16";
    default: return "RESERVED";
  }
}

// Word-addressed sparse memory. A word never written reads a fixed pattern of its address, so
// every read is defined and a reference model sees the same content.
class SparseMem {
 public:
  SparseMem(unsigned word_bytes, uint64_t salt)
      : word_bytes_(word_bytes),
        mask_(word_bytes >= 8 ? ~0ULL : ((1ULL << (8 * word_bytes)) - 1)),
        salt_(salt) {}
  uint64_t background(uint32_t addr) const { return mix64(salt_ ^ addr) & mask_; }
  uint64_t read(uint32_t addr) const {
    auto found = words_.find(addr);
    return found == words_.end() ? background(addr) : found->second;
  }
  void write(uint32_t addr, uint64_t data) { words_[addr] = data & mask_; }
  const std::unordered_map<uint32_t, uint64_t>& words() const { return words_; }
  unsigned word_bytes() const { return word_bytes_; }
  uint64_t mask() const { return mask_; }

 private:
  unsigned word_bytes_;
  uint64_t mask_;
  uint64_t salt_;
  std::unordered_map<uint32_t, uint64_t> words_;
};

struct AhbMasterSignals {
  uint32_t haddr = 0;
  unsigned htrans = 0;
  unsigned hburst = 0;
  unsigned hsize = 0;
  unsigned hwrite = 0;
  unsigned hprot = 0;
  uint64_t hwdata = 0;
  unsigned hmaster = 0;
};

struct AhbSlaveSignals {
  bool hready = true;
  bool hresp = false;
  uint64_t hrdata = 0;
};

class AhbSlave {
 public:
  AhbSlave(unsigned hdata_w, uint64_t seed)
      : word_bytes_(hdata_w / 8),
        hsize_word_(hdata_w == 64 ? kHsize64 : kHsize32),
        mem_(hdata_w / 8, seed * 0x5851f42d4c957f2dULL + 1),
        rng_(seed),
        cut_allowed_([](unsigned) { return false; }) {}

  SparseMem& mem() { return mem_; }
  // Each cycle of a data phase gets one more wait state with probability wait_prob, up to
  // max_waits.
  void set_wait(double wait_prob, unsigned max_waits) {
    wait_prob_ = wait_prob;
    max_waits_ = max_waits;
  }
  void set_error(uint32_t addr, bool on_read, bool on_write) {
    unsigned mask = (on_read ? 1u : 0u) | (on_write ? 2u : 0u);
    if (mask)
      error_addrs_[addr] = mask;
    else
      error_addrs_.erase(addr);
  }
  void clear_errors() { error_addrs_.clear(); }
  bool is_error_addr(uint32_t addr, bool write) const {
    auto found = error_addrs_.find(addr);
    return found != error_addrs_.end() && (found->second & (write ? 2u : 1u));
  }
  // Tells the slave that master m may cut a fixed-length burst short (it was aborted).
  void set_cut_allowed(std::function<bool(unsigned)> cut_allowed) { cut_allowed_ = cut_allowed; }

  // The response of this cycle, a function of the slave's registers only.
  AhbSlaveSignals drive(bool in_reset) {
    AhbSlaveSignals out;
    out.hrdata = rng_() & mem_.mask();
    if (in_reset || !dp_active_) {
      out.hready = true;
    } else if (dp_waits_left_ > 0) {
      out.hready = false;
    } else if (dp_error_) {
      out.hresp = true;
      out.hready = dp_error_stage_ == 1;
    } else if (!dp_write_) {
      out.hrdata = mem_.read(dp_addr_);
    }
    resp_ = out;
    return out;
  }

  // Takes the master's outputs of this cycle (with the response drive() gave) and steps to the
  // next cycle. Violations of the master-side rules are appended to violations().
  void observe(uint64_t cycle, const AhbMasterSignals& bus, bool in_reset) {
    cycle_ = cycle;
    if (in_reset) {
      dp_active_ = false;
      burst_active_ = false;
      prev_valid_ = false;
      return;
    }
    const bool second_error_cycle = dp_active_ && resp_.hresp && resp_.hready;
    const bool held = prev_valid_ && prev_bus_.htrans != kHtransIdle && !prev_resp_.hready;

    if (bus.htrans == kHtransBusy) fail("HTRANS is BUSY, which the master never issues");
    if (bus.hprot != kHprotData) fail("HPROT is not ZDMA_HPROT_DATA");
    if (bus.htrans != kHtransIdle) {
      if (bus.hsize != hsize_word_) fail("HSIZE is not the word");
      if (bus.haddr % word_bytes_) fail("HADDR not aligned to the word");
    }
    if (second_error_cycle && bus.htrans != kHtransIdle)
      fail("HTRANS not IDLE in the second cycle of the ERROR response");
    if (held && !second_error_cycle) {
      if (bus.htrans != prev_bus_.htrans || bus.haddr != prev_bus_.haddr ||
          bus.hburst != prev_bus_.hburst || bus.hsize != prev_bus_.hsize ||
          bus.hwrite != prev_bus_.hwrite || bus.hprot != prev_bus_.hprot ||
          bus.hmaster != prev_bus_.hmaster)
        fail("address phase changed while HREADY was low");
    }
    if (dp_active_) {
      if (bus.hmaster != dp_master_) fail("m_hmaster changed during a data phase");
      if (dp_write_) {
        if (!dp_hwdata_seen_) {
          dp_hwdata_ = bus.hwdata;
          dp_hwdata_seen_ = true;
        } else if (bus.hwdata != dp_hwdata_) {
          fail("HWDATA changed during a data phase");
        }
      }
    }

    // Burst structure of the address phases, counted when an address phase is first presented.
    if (!held) {
      if (bus.htrans == kHtransNonseq || bus.htrans == kHtransIdle) close_burst();
      if (bus.htrans == kHtransNonseq) {
        burst_active_ = true;
        burst_hburst_ = bus.hburst;
        burst_hwrite_ = bus.hwrite;
        burst_master_ = bus.hmaster;
        burst_beats_ = 1;
        burst_next_ = bus.haddr + word_bytes_;
        burst_kb_ = bus.haddr / kKbBytes;
        burst_error_ = false;
        if (bus.hburst != kHburstSingle && bus.hburst != kHburstIncr &&
            hburst_beats(bus.hburst) == 0)
          fail("reserved HBURST (WRAP bursts are not in the subset)");
      } else if (bus.htrans == kHtransSeq) {
        if (!burst_active_) {
          fail("SEQ without a NONSEQ before it");
        } else {
          unsigned fixed = hburst_beats(burst_hburst_);
          if (fixed && burst_beats_ >= fixed) fail("more beats than HBURST allows");
          if (bus.haddr != burst_next_) fail("SEQ address is not the previous one plus the word");
          if (bus.hburst != burst_hburst_ || bus.hwrite != burst_hwrite_)
            fail("control changed inside a burst");
          if (bus.hmaster != burst_master_) fail("m_hmaster changed inside a burst");
          if (bus.haddr / kKbBytes != burst_kb_) fail("burst crosses a 1 KB boundary");
          burst_beats_++;
          burst_next_ = bus.haddr + word_bytes_;
        }
      }
    }

    // Data phase of this cycle completes when HREADY is high.
    if (dp_active_) {
      if (resp_.hready) {
        if (resp_.hresp) {
          error_beats_++;
          burst_error_ = true;
        } else {
          data_beats_++;
          if (dp_write_) mem_.write(dp_addr_, dp_hwdata_);
        }
        dp_active_ = false;
      } else if (dp_waits_left_ > 0) {
        dp_waits_left_--;
        wait_cycles_++;
      } else if (dp_error_) {
        dp_error_stage_ = 1;
      }
    }
    // Address phase accepted: its data phase starts next cycle.
    if (bus.htrans != kHtransIdle && resp_.hready) {
      dp_active_ = true;
      dp_addr_ = bus.haddr;
      dp_write_ = bus.hwrite;
      dp_master_ = bus.hmaster;
      dp_hwdata_seen_ = false;
      dp_error_ = is_error_addr(bus.haddr, bus.hwrite);
      dp_error_stage_ = 0;
      dp_waits_left_ = 0;
      while (dp_waits_left_ < max_waits_ && unit_(rng_) < wait_prob_) dp_waits_left_++;
    }
    prev_bus_ = bus;
    prev_resp_ = resp_;
    prev_valid_ = true;
  }

  const std::vector<std::string>& violations() const { return violations_; }
  uint64_t data_beats() const { return data_beats_; }
  uint64_t error_beats() const { return error_beats_; }
  uint64_t wait_cycles() const { return wait_cycles_; }

 private:
  void fail(const std::string& what) {
    if (violations_.size() < 64)
      violations_.push_back("cycle " + std::to_string(cycle_) + ": AHB slave: " + what);
  }
  // A NONSEQ or IDLE ends the burst in progress; a fixed-length burst must be complete unless it
  // took an ERROR or its master was aborted.
  void close_burst() {
    if (!burst_active_) return;
    unsigned fixed = hburst_beats(burst_hburst_);
    if (fixed && burst_beats_ < fixed && !burst_error_ && !cut_allowed_(burst_master_))
      fail(std::string(hburst_name(burst_hburst_)) + " burst ended after " +
           std::to_string(burst_beats_) + " beats");
    burst_active_ = false;
  }

  unsigned word_bytes_;
  unsigned hsize_word_;
  SparseMem mem_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  std::function<bool(unsigned)> cut_allowed_;
  double wait_prob_ = 0.0;
  unsigned max_waits_ = 0;
  std::unordered_map<uint32_t, unsigned> error_addrs_;
  uint64_t cycle_ = 0;

  AhbSlaveSignals resp_;
  AhbSlaveSignals prev_resp_;
  AhbMasterSignals prev_bus_;
  bool prev_valid_ = false;

  bool dp_active_ = false;
  uint32_t dp_addr_ = 0;
  bool dp_write_ = false;
  unsigned dp_master_ = 0;
  bool dp_error_ = false;
  unsigned dp_error_stage_ = 0;
  unsigned dp_waits_left_ = 0;
  bool dp_hwdata_seen_ = false;
  uint64_t dp_hwdata_ = 0;

  bool burst_active_ = false;
  unsigned burst_hburst_ = 0;
  unsigned burst_hwrite_ = 0;
  unsigned burst_master_ = 0;
  unsigned burst_beats_ = 0;
  uint32_t burst_next_ = 0;
  uint32_t burst_kb_ = 0;
  bool burst_error_ = false;

  std::vector<std::string> violations_;
  uint64_t data_beats_ = 0;
  uint64_t error_beats_ = 0;
  uint64_t wait_cycles_ = 0;
};

}  // namespace zdma_tb
