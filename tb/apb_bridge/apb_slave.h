// APB4 slave models for the bridge tests: a byte memory per slave, random PREADY wait states,
// PSLVERR on chosen word addresses, and random values on every input the bridge must not sample.
#pragma once
#include <cstdint>
#include <map>
#include <random>
#include <set>

#include "bridge_model.h"

class ApbSlave {
 public:
  ApbSlave(int index, unsigned max_waits, uint64_t seed)
      : index_(index), max_waits_(max_waits), rng_(seed) {}

  std::set<uint32_t> error_words;
  // Wait states of every access when not negative, for the cycle measurements.
  int forced_waits = -1;

  struct Drive {
    bool pready;
    bool pslverr;
    uint32_t prdata;
  };

  // This cycle's PREADY, PSLVERR and PRDATA. They are meaningful only at an ACCESS edge;
  // elsewhere they are random.
  Drive drive(bool selected, bool penable, bool pclken, uint32_t paddr, bool pwrite) {
    Drive out{bool(rng_() & 1), bool(rng_() & 1), uint32_t(rng_())};
    if (selected && penable && pclken) {
      out.pready = waits_left_ == 0;
      if (out.pready) {
        out.pslverr = error_words.count(paddr >> 2) != 0;
        if (!pwrite) out.prdata = read_word(paddr);
      }
    }
    return out;
  }

  // The clock edge: SETUP picks the wait states, the completing ACCESS of a write stores the
  // strobed bytes unless it answers PSLVERR. The slaves share the bridge's reset.
  void edge(bool rst_n, bool selected, bool penable, bool pclken, uint32_t paddr, bool pwrite,
            uint32_t pwdata, uint8_t pstrb) {
    if (!rst_n) {
      waits_left_ = 0;
      return;
    }
    if (!selected || !pclken) return;
    if (!penable) {
      waits_left_ = forced_waits >= 0 ? unsigned(forced_waits)
                    : max_waits_ ? unsigned(rng_() % (max_waits_ + 1)) : 0;
    } else if (waits_left_ > 0) {
      --waits_left_;
    } else {
      ++accesses_;
      if (pwrite && !error_words.count(paddr >> 2)) {
        uint32_t word = read_word(paddr);
        for (unsigned lane = 0; lane < 4; ++lane)
          if (pstrb & (1u << lane))
            word = (word & ~(0xffu << (8 * lane))) | (pwdata & (0xffu << (8 * lane)));
        words_[paddr & ~3u] = word;
      }
    }
  }

  uint32_t read_word(uint32_t addr) const {
    const auto found = words_.find(addr & ~3u);
    return found == words_.end() ? initial_word(index_, addr >> 2) : found->second;
  }
  const std::map<uint32_t, uint32_t>& words() const { return words_; }
  unsigned accesses() const { return accesses_; }
  void set_max_waits(unsigned waits) { max_waits_ = waits; }

 private:
  int index_;
  unsigned max_waits_;
  std::mt19937_64 rng_;
  unsigned waits_left_ = 0;
  unsigned accesses_ = 0;
  std::map<uint32_t, uint32_t> words_;
};
