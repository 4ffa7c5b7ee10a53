// Cycle-level reference model of the hang monitor, written from the register table of the
// specification (The hang monitor, section "Registers and behaviour"). The state vector is held
// as 32-bit words, least significant first, so any STATE_W fits.
#pragma once
#include <cstdint>
#include <vector>

using StateWords = std::vector<uint32_t>;

class HangModel {
 public:
  HangModel(unsigned state_w, unsigned hang_cyc)
      : hang_cyc_(hang_cyc), frozen_((state_w + 31) / 32, 0) {}

  static bool condition(uint32_t waiting, bool arb_idle, uint32_t pending) {
    return waiting != 0 && arb_idle && pending == 0;
  }

  // One clock edge: the registers take their next values from this cycle's inputs.
  void step(bool rst_n, uint32_t waiting, bool arb_idle, uint32_t pending,
            const StateWords& state_in, bool hang_clear) {
    if (!rst_n) {
      count_ = 0;
      hang_ = false;
      for (auto& word : frozen_) word = 0;
      return;
    }
    const bool cond = condition(waiting, arb_idle, pending);
    const bool count_last = count_ == hang_cyc_ - 1;
    const unsigned count_next = (hang_clear || hang_ || !cond || count_last) ? 0 : count_ + 1;
    const bool hang_next = hang_ ? !hang_clear : (!hang_clear && cond && count_last);
    if (!(hang_ && !hang_clear)) frozen_ = state_in;
    count_ = count_next;
    hang_ = hang_next;
  }

  bool hang() const { return hang_; }
  const StateWords& frozen() const { return frozen_; }

 private:
  unsigned hang_cyc_;
  unsigned count_ = 0;
  bool hang_ = false;
  StateWords frozen_;
};
