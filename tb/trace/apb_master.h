// APB4 master for the trace tests, stepping only at APB edges (cycles with pclken high) as
// zdma_apb_bridge does: SETUP then ACCESS until PREADY, every pin held between edges, PREADY,
// PSLVERR and PRDATA sampled only at edges. pclken is high once every K cycles from a random
// phase (K = 1: every cycle) or follows a random pattern. It records each transfer's result.
#pragma once
#include <cstdint>
#include <random>

namespace trace_tb {

struct ApbPins {
  bool psel = false;
  bool penable = false;
  uint32_t paddr = 0;
  bool pwrite = false;
  uint32_t pwdata = 0;
  unsigned pstrb = 0;
  unsigned pprot = 0;
};

struct ApbRequest {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  unsigned strb = 0xF;
};

// What the master sampled at the ACCESS edge that completed a transfer.
struct ApbResult {
  bool pslverr = false;
  uint32_t prdata = 0;
  unsigned waits = 0;
};

class ApbMaster {
 public:
  // The longest gap between two APB edges of the random pattern.
  static const unsigned kRandomGapMax = 12;

  explicit ApbMaster(uint64_t seed) : rng_(seed), pclken_rng_(seed ^ 0x9e3779b97f4a7c15ull) {}

  enum Phase { kIdlePhase, kSetup, kAccess };

  // pclken high once every period cycles, the first edge at a random phase.
  void set_period(unsigned period) {
    period_ = period < 1 ? 1 : period;
    random_ = false;
    countdown_ = period_ == 1 ? 0 : unsigned(pclken_rng_() % period_);
    last_edge_ = period_ == 1;
  }
  // pclken random, high at least once every kRandomGapMax cycles.
  void set_random() {
    random_ = true;
    period_ = 0;
    countdown_ = next_gap() - 1;
    last_edge_ = false;
  }
  bool random_pclken() const { return random_; }
  unsigned period() const { return period_; }
  // The longest spacing of APB edges.
  unsigned max_gap() const { return random_ ? kRandomGapMax : period_; }

  // pclken of the current cycle.
  bool pclken() const { return countdown_ == 0; }
  bool busy() const { return phase_ != kIdlePhase || pending_; }
  // The phase on the pins in this cycle.
  Phase phase() const { return phase_; }
  const ApbRequest& request() const { return req_; }
  unsigned waits() const { return waits_; }
  const ApbResult& result() const { return result_; }

  // A transfer that the master has at hand. Loaded at an APB edge: at once when the last cycle
  // was one (the master loads SETUP at that edge), else at the next edge.
  void start(const ApbRequest& req) {
    req_ = req;
    waits_ = 0;
    pprot_ = unsigned(rng_() & 7u);
    junk_ = uint32_t(rng_());
    if (last_edge_) {
      phase_ = kSetup;
      pending_ = false;
    } else {
      pending_ = true;
    }
  }
  // Drops a transfer, as a reset does.
  void abandon() {
    phase_ = kIdlePhase;
    pending_ = false;
  }

  // The pins of this cycle: between APB edges they hold.
  ApbPins pins() {
    if (phase_ == kIdlePhase) {
      // Outside a transfer only PSEL and PENABLE matter: the rest is random, loaded at edges.
      if (period_ == 1 || last_edge_ || !idle_valid_) {
        idle_.paddr = uint32_t(rng_()) & 0xfffu;
        idle_.pwrite = rng_() & 1u;
        idle_.pwdata = uint32_t(rng_());
        idle_.pstrb = unsigned(rng_() & 0xFu);
        idle_.pprot = unsigned(rng_() & 7u);
        idle_valid_ = true;
      }
      return idle_;
    }
    idle_valid_ = false;
    ApbPins pins;
    pins.psel = true;
    pins.penable = phase_ == kAccess;
    pins.paddr = req_.addr;
    pins.pwrite = req_.write;
    pins.pwdata = req_.write ? req_.data : junk_;
    pins.pstrb = req_.write ? req_.strb : 0u;
    pins.pprot = pprot_;
    return pins;
  }

  // The clock edge, with the slave's outputs of this cycle (sampled only at an APB edge); true
  // when the transfer completed. Then the next cycle's pclken.
  bool edge(bool pready, bool pslverr = false, uint32_t prdata = 0) {
    bool completed = false;
    if (pclken()) {
      if (phase_ == kSetup) {
        phase_ = kAccess;
      } else if (phase_ == kAccess) {
        if (pready) {
          result_.pslverr = pslverr;
          result_.prdata = prdata;
          result_.waits = waits_;
          phase_ = kIdlePhase;
          completed = true;
        } else {
          ++waits_;
        }
      } else if (pending_) {
        phase_ = kSetup;
        pending_ = false;
      }
    }
    advance();
    return completed;
  }
  // A reset cycle: the transfer is dropped at this clock edge; pclken runs on.
  void reset_edge() {
    abandon();
    advance();
  }

 private:
  unsigned next_gap() {
    // Runs of consecutive edges, and gaps up to the longest.
    if (pclken_rng_() % 3 == 0) return 1;
    return 1 + unsigned(pclken_rng_() % kRandomGapMax);
  }
  void advance() {
    last_edge_ = pclken();
    if (period_ == 1) return;
    if (countdown_ == 0)
      countdown_ = (random_ ? next_gap() : period_) - 1;
    else
      --countdown_;
  }

  std::mt19937_64 rng_;
  std::mt19937_64 pclken_rng_;
  unsigned period_ = 1;
  bool random_ = false;
  unsigned countdown_ = 0;
  bool last_edge_ = true;
  Phase phase_ = kIdlePhase;
  bool pending_ = false;
  ApbRequest req_;
  unsigned waits_ = 0;
  unsigned pprot_ = 0;
  uint32_t junk_ = 0;
  ApbPins idle_;
  bool idle_valid_ = false;
  ApbResult result_;
};

}  // namespace trace_tb
