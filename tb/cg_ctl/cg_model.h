// Reference model of zdma_cg_ctl, written from its specification page: the mode machine (RUN,
// DIV, OFF), the DIV phase, the idle count, the wake hold and gate_en, one step per clock cycle.
// gate_en is the enable register or rst_n low; the clock gate passes a pulse in a cycle whose
// gate_en or test_en the latch held.
#pragma once

#include <cstdint>

namespace zdma_tb {

enum CgMode : unsigned { kModeRun = 0, kModeDiv = 1, kModeOff = 2 };

inline const char* cg_mode_name(unsigned mode) {
  switch (mode) {
    case kModeRun:
      return "RUN";
    case kModeDiv:
      return "DIV";
    case kModeOff:
      return "OFF";
    default:
      return "code 3";
  }
}

struct CgInputs {
  bool rst_n = true;
  uint32_t activity = 0;
  uint32_t wake = 0;
  bool force_on = false;
  bool idle_off = false;
  bool test_en = false;
};

class CgModel {
 public:
  CgModel(unsigned div, unsigned idle_cyc) : div_(div), idle_cyc_(idle_cyc) { reset(); }

  // Reset: RUN with the clock running, nothing pending, phase and idle count 0.
  void reset() {
    mode = kModeRun;
    enable_reg = true;
    phase = 0;
    idle = 0;
    pending = 0;
  }

  bool running() const { return mode == kModeRun; }
  bool cg_en() const { return mode == kModeDiv; }
  // gate_en of this cycle: the enable register, or a reset cycle in any mode and any state, so
  // the edge that samples rst_n low reaches the domain (the register alone is set one edge late).
  bool gate_en(const CgInputs& in) const { return enable_reg || !in.rst_n; }
  // The latch passes gate_en or test_en: a pulse on gclk at the end of this cycle.
  bool pulse(const CgInputs& in) const { return gate_en(in) || in.test_en; }
  // Cycles from a wake in this cycle to the first RUN cycle, by the page's latency table.
  unsigned wake_latency() const {
    if (mode == kModeRun) return 0;
    if (mode == kModeOff) return 1;
    return div_ - phase;
  }
  unsigned l_wake() const { return div_ > 1 ? div_ : 1; }

  // The mode of the next cycle for the inputs of this one.
  unsigned next_mode(const CgInputs& in) const {
    const bool request = in.wake != 0 || pending != 0 || in.force_on || in.activity != 0;
    switch (mode) {
      case kModeRun:
        // After the IDLE_CYC-th quiet cycle in a row: DIV or OFF as idle_off says now.
        if (!request && idle + 1 == idle_cyc_) return in.idle_off ? kModeOff : kModeDiv;
        return kModeRun;
      case kModeDiv:
        // Levels and wakes are read in the last cycle of the period; a wake earlier is pending.
        return (request && phase + 1 == div_) ? kModeRun : kModeDiv;
      case kModeOff:
        return request ? kModeRun : kModeOff;
      default:
        // The unused code runs the clock.
        return kModeRun;
    }
  }

  void step(const CgInputs& in) {
    if (!in.rst_n) {
      reset();
      return;
    }
    const bool request = in.wake != 0 || pending != 0 || in.force_on || in.activity != 0;
    const unsigned next = next_mode(in);
    // Set the cycle after a wake; cleared the cycle after a gate_en pulse that saw it (a pulse
    // forced by test_en clears nothing).
    pending = in.wake | (gate_en(in) ? 0u : pending);
    if (mode == kModeRun && !request && next == kModeRun)
      idle = idle + 1;
    else
      idle = 0;
    if (mode == kModeDiv && next == kModeDiv)
      phase = (phase + 1) % div_;
    else
      phase = 0;
    mode = next;
    enable_reg = mode == kModeRun || (mode == kModeDiv && phase == 0);
  }

  unsigned mode = kModeRun;
  // The enable register: gate_en outside reset, by the mode table.
  bool enable_reg = true;
  unsigned phase = 0;
  unsigned idle = 0;
  uint32_t pending = 0;

 private:
  unsigned div_;
  unsigned idle_cyc_;
};

}  // namespace zdma_tb
