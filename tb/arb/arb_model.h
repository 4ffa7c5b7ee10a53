// Cycle-level reference model of zdma_arb with NREQ zdma_req_hs requesters, written from the
// specification "The request handshake and the arbiter"; it never looks at the RTL.
#ifndef ARB_MODEL_H
#define ARB_MODEL_H

#include <cstdint>
#include <vector>

enum HsState : unsigned { HS_IDLE = 0, HS_REQ = 1, HS_WAIT = 2, HS_OWN = 3 };
enum ArbState : unsigned { ARB_IDLE = 0, ARB_SAMPLE = 1, ARB_GRANT = 2 };

// Pins driven into the pair in one cycle; bit i of a vector belongs to requester i.
struct PairInputs {
  bool rst_n = false;
  bool cg_en = false;
  uint32_t need = 0;
  uint32_t abort = 0;
  uint32_t burst_end = 0;
};

// Every output of the pair in one cycle, in the packing of the test wrapper.
struct PairSignals {
  uint32_t step_en = 0;
  uint32_t phase = 0;  // divider phase, 0 in enabled cycles and always at GATE_DIV 1
  uint32_t arb_state = 0;
  uint32_t winner = 0;
  uint32_t pointer = 0;
  uint32_t pending = 0;
  uint32_t taken = 0;
  uint32_t gnt = 0;
  uint32_t hs_state = 0;  // two bits per requester
  uint32_t req = 0;
  uint32_t own = 0;
  uint32_t grant_take = 0;
  uint32_t cancel = 0;
  unsigned hs(unsigned idx) const { return (hs_state >> (2 * idx)) & 3u; }
};

// Every register of the pair, for a search that walks its reachable states.
struct PairRegisters {
  unsigned phase = 0;
  unsigned state = ARB_IDLE;
  unsigned winner = 0;
  unsigned pointer = 0;
  uint32_t pending = 0;
  uint32_t hs_state = 0;  // two bits per requester, as in PairSignals
};

class ArbPairModel {
 public:
  ArbPairModel(unsigned nreq, unsigned gate_div);

  // Outputs of the current cycle. Everything but cancel depends on registers (and own) only.
  PairSignals outputs(const PairInputs& in) const;
  // The clock edge at the end of the current cycle.
  void step(const PairInputs& in);

  unsigned nreq() const { return nreq_; }
  unsigned gate_div() const { return gate_div_; }
  unsigned phase() const { return phase_; }

  PairRegisters registers() const;
  void load(const PairRegisters& regs);

 private:
  void apply_reset();

  unsigned nreq_;
  unsigned gate_div_;
  uint32_t mask_;
  // Gated side.
  unsigned phase_ = 0;
  unsigned state_ = ARB_IDLE;
  unsigned winner_ = 0;
  unsigned pointer_ = 0;
  // Ungated side.
  uint32_t pending_ = 0;
  std::vector<unsigned> hs_;
};

#endif
