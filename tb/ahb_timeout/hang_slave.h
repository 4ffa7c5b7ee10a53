// AHB-Lite slave for the timeout block's tests: the project's sparse memory, random wait states,
// ERROR on chosen addresses, hangs on chosen addresses or on the next data phases for a chosen
// number of wait cycles or for ever. HREADYOUT is high with no data phase; outputs come from
// registers only. Each cycle it reports the address phase it sampled and the data phase it ended.
#pragma once

#include <cstdint>
#include <deque>
#include <limits>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "../top/ahb_slave.h"
#include "timeout_model.h"

namespace zdma_tb {

constexpr uint64_t kHangForever = std::numeric_limits<uint64_t>::max();

// What the slave did at one clock edge: the data phase it ended and the address phase it sampled.
struct SlaveStep {
  bool ended = false;
  uint32_t ended_addr = 0;
  bool ended_write = false;
  bool ended_error = false;
  uint64_t ended_wdata = 0;
  bool sampled = false;
  uint32_t addr = 0;
  bool write = false;
  uint64_t waits = 0;
  bool error = false;
};

class HangSlave {
 public:
  HangSlave(unsigned hdata_w, uint64_t seed)
      : mem_(hdata_w / 8, seed * 0x2545f4914f6cdd1dULL + 7), rng_(seed) {}

  SparseMem& mem() { return mem_; }
  // Each data phase gets wait states: with probability wait_prob, uniform in 1..max_waits.
  void set_wait(double wait_prob, unsigned max_waits) {
    wait_prob_ = wait_prob;
    max_waits_ = max_waits;
  }
  void set_hang(uint32_t addr, uint64_t waits) { hangs_[addr] = waits; }
  void clear_hangs() { hangs_.clear(); }
  void set_error(uint32_t addr) { errors_.insert(addr); }
  bool is_error(uint32_t addr) const { return errors_.count(addr) != 0; }
  bool is_hang(uint32_t addr) const { return hangs_.count(addr) != 0; }
  // The next data phases, in turn, whatever their address: wait cycles, then OKAY or ERROR.
  void plan(uint64_t waits, bool error) { plans_.push_back({waits, error}); }
  bool planned() const { return !plans_.empty(); }

  TmoSlaveIn drive(bool in_reset) {
    TmoSlaveIn out;
    out.hrdata = rng_() & mem_.mask();
    if (!in_reset && dp_active_) {
      if (waits_left_ > 0) {
        out.hreadyout = false;
      } else if (dp_error_) {
        out.hresp = true;
        out.hreadyout = error_stage_ == 1;
      } else if (!dp_write_) {
        out.hrdata = mem_.read(dp_addr_);
      }
    }
    resp_ = out;
    return out;
  }

  // The slave-side bus of this cycle; steps to the next cycle.
  void observe(uint64_t cycle, bool hsel, uint32_t haddr, unsigned htrans, bool hwrite,
               bool hready, uint64_t hwdata, bool in_reset) {
    step_ = SlaveStep();
    if (in_reset) {
      dp_active_ = false;
      plans_.clear();
      return;
    }
    const bool accept = hsel && (htrans & 2u) && hready;
    if (dp_active_) {
      if (resp_.hreadyout) {
        if (!dp_error_ && dp_write_) mem_.write(dp_addr_, hwdata);
        step_.ended = true;
        step_.ended_addr = dp_addr_;
        step_.ended_write = dp_write_;
        step_.ended_error = dp_error_;
        step_.ended_wdata = hwdata & mem_.mask();
        if (dp_error_)
          errors_done_++;
        else
          done_++;
        dp_active_ = false;
      } else if (waits_left_ > 0) {
        if (waits_left_ != kHangForever) waits_left_--;
      } else if (dp_error_) {
        error_stage_ = 1;
      }
      if (accept && dp_active_)
        fail(cycle, "address phase accepted while the slave's data phase waits");
    }
    if (accept) {
      dp_active_ = true;
      dp_addr_ = haddr;
      dp_write_ = hwrite;
      dp_error_ = is_error(haddr);
      error_stage_ = 0;
      auto hang = hangs_.find(haddr);
      if (!plans_.empty()) {
        waits_left_ = plans_.front().waits;
        dp_error_ = plans_.front().error;
        plans_.pop_front();
        hangs_taken_++;
      } else if (hang != hangs_.end()) {
        waits_left_ = hang->second;
        hangs_taken_++;
      } else if (max_waits_ > 0 && unit_(rng_) < wait_prob_) {
        waits_left_ = 1 + rng_() % max_waits_;
      } else {
        waits_left_ = 0;
      }
      accepted_++;
      sampled_by_addr_[haddr]++;
      step_.sampled = true;
      step_.addr = haddr;
      step_.write = hwrite;
      step_.waits = waits_left_;
      step_.error = dp_error_;
    }
  }

  // The slave's own view: it has a data phase in this cycle (the cycle that ends it included).
  bool busy() const { return dp_active_; }
  const SlaveStep& last_step() const { return step_; }
  const std::unordered_map<uint32_t, uint64_t>& sampled_by_addr() const {
    return sampled_by_addr_;
  }
  uint64_t accepted() const { return accepted_; }
  uint64_t done() const { return done_; }
  uint64_t errors_done() const { return errors_done_; }
  uint64_t hangs_taken() const { return hangs_taken_; }
  const std::vector<std::string>& violations() const { return violations_; }

 private:
  void fail(uint64_t cycle, const std::string& what) {
    if (violations_.size() < 32)
      violations_.push_back("cycle " + std::to_string(cycle) + ": slave: " + what);
  }

  SparseMem mem_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  double wait_prob_ = 0.0;
  unsigned max_waits_ = 0;
  struct Plan {
    uint64_t waits;
    bool error;
  };
  std::unordered_map<uint32_t, uint64_t> hangs_;
  std::unordered_set<uint32_t> errors_;
  std::deque<Plan> plans_;
  SlaveStep step_;
  std::unordered_map<uint32_t, uint64_t> sampled_by_addr_;
  TmoSlaveIn resp_;
  bool dp_active_ = false;
  uint32_t dp_addr_ = 0;
  bool dp_write_ = false;
  bool dp_error_ = false;
  unsigned error_stage_ = 0;
  uint64_t waits_left_ = 0;
  uint64_t accepted_ = 0;
  uint64_t done_ = 0;
  uint64_t errors_done_ = 0;
  uint64_t hangs_taken_ = 0;
  std::vector<std::string> violations_;
};

}  // namespace zdma_tb
