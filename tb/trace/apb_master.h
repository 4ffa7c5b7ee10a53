// APB4 master for the trace tests: SETUP then ACCESS until PREADY, address, control and write data
// held through ACCESS, PSTRB 0 on reads, random PPROT, random write data on reads and random idle
// gaps between transfers. It records each transfer's wait states, PSLVERR and PRDATA.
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

class ApbMaster {
 public:
  explicit ApbMaster(uint64_t seed) : rng_(seed) {}

  enum Phase { kIdlePhase, kSetup, kAccess };

  bool busy() const { return phase_ != kIdlePhase; }
  Phase phase() const { return phase_; }
  const ApbRequest& request() const { return req_; }
  unsigned waits() const { return waits_; }

  void start(const ApbRequest& req) {
    req_ = req;
    phase_ = kSetup;
    waits_ = 0;
    pprot_ = unsigned(rng_() & 7u);
    junk_ = uint32_t(rng_());
  }
  // Drops a transfer, as a reset does.
  void abandon() { phase_ = kIdlePhase; }

  // The pins of this cycle.
  ApbPins pins() {
    ApbPins pins;
    if (phase_ == kIdlePhase) {
      // Outside a transfer only PSEL and PENABLE matter: the rest is random.
      pins.paddr = uint32_t(rng_()) & 0xfffu;
      pins.pwrite = rng_() & 1u;
      pins.pwdata = uint32_t(rng_());
      pins.pstrb = unsigned(rng_() & 0xFu);
      pins.pprot = unsigned(rng_() & 7u);
      return pins;
    }
    pins.psel = true;
    pins.penable = phase_ == kAccess;
    pins.paddr = req_.addr;
    pins.pwrite = req_.write;
    pins.pwdata = req_.write ? req_.data : junk_;
    pins.pstrb = req_.write ? req_.strb : 0u;
    pins.pprot = pprot_;
    return pins;
  }

  // The clock edge, with the slave's PREADY of this cycle; true when the transfer completed.
  bool edge(bool pready) {
    if (phase_ == kSetup) {
      phase_ = kAccess;
      return false;
    }
    if (phase_ == kAccess) {
      if (pready) {
        phase_ = kIdlePhase;
        return true;
      }
      ++waits_;
    }
    return false;
  }

 private:
  std::mt19937_64 rng_;
  Phase phase_ = kIdlePhase;
  ApbRequest req_;
  unsigned waits_ = 0;
  unsigned pprot_ = 0;
  uint32_t junk_ = 0;
};

}  // namespace trace_tb
