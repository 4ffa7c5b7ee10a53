// Reference model of the arbiter pair: step-enable phase counter, pending bits, IDLE/SAMPLE/GRANT
// with winner and pointer, and the requester state machines, one call to step() per clock edge.
#include "arb_model.h"

ArbPairModel::ArbPairModel(unsigned nreq, unsigned gate_div)
    : nreq_(nreq), gate_div_(gate_div), mask_(nreq >= 32 ? ~0u : ((1u << nreq) - 1u)),
      hs_(nreq, HS_IDLE) {
  apply_reset();
}

// The specification fixes only the phase at 0; the other reset values are those an integrator
// expects of a round-robin arbiter: idle, nothing pending, winner and pointer at requester 0.
void ArbPairModel::apply_reset() {
  phase_ = 0;
  state_ = ARB_IDLE;
  winner_ = 0;
  pointer_ = 0;
  pending_ = 0;
  for (unsigned& state : hs_) state = HS_IDLE;
}

PairRegisters ArbPairModel::registers() const {
  PairRegisters regs;
  regs.phase = phase_;
  regs.state = state_;
  regs.winner = winner_;
  regs.pointer = pointer_;
  regs.pending = pending_;
  for (unsigned idx = 0; idx < nreq_; ++idx) regs.hs_state |= hs_[idx] << (2 * idx);
  return regs;
}

void ArbPairModel::load(const PairRegisters& regs) {
  phase_ = regs.phase;
  state_ = regs.state;
  winner_ = regs.winner;
  pointer_ = regs.pointer;
  pending_ = regs.pending & mask_;
  for (unsigned idx = 0; idx < nreq_; ++idx) hs_[idx] = (regs.hs_state >> (2 * idx)) & 3u;
}

PairSignals ArbPairModel::outputs(const PairInputs& in) const {
  PairSignals sig;
  sig.step_en = (phase_ == 0) ? 1 : 0;
  sig.phase = phase_;
  sig.arb_state = state_;
  sig.winner = winner_;
  sig.pointer = pointer_;
  sig.pending = pending_;
  for (unsigned idx = 0; idx < nreq_; ++idx) {
    sig.hs_state |= hs_[idx] << (2 * idx);
    if (hs_[idx] == HS_REQ) sig.req |= 1u << idx;
    if (hs_[idx] == HS_OWN) sig.own |= 1u << idx;
  }
  // taken: the request has been sampled and can no longer be cancelled.
  if (state_ != ARB_IDLE) sig.taken = 1u << winner_;
  // The grant pulse goes out only in an enabled GRANT cycle with nobody owning the bus.
  if (sig.step_en && state_ == ARB_GRANT && sig.own == 0) sig.gnt = 1u << winner_;
  for (unsigned idx = 0; idx < nreq_; ++idx) {
    if (hs_[idx] == HS_WAIT && ((sig.gnt >> idx) & 1u)) sig.grant_take |= 1u << idx;
  }
  // cancel = abort && !taken, in every requester state.
  sig.cancel = (in.abort & mask_) & ~sig.taken;
  return sig;
}

void ArbPairModel::step(const PairInputs& in) {
  if (!in.rst_n) {
    apply_reset();
    return;
  }
  const PairSignals sig = outputs(in);

  // Requesters, every cycle; first matching row wins.
  for (unsigned idx = 0; idx < nreq_; ++idx) {
    const bool need = (in.need >> idx) & 1u;
    const bool abort = (in.abort >> idx) & 1u;
    const bool burst_end = (in.burst_end >> idx) & 1u;
    const bool gnt = (sig.gnt >> idx) & 1u;
    const bool taken = (sig.taken >> idx) & 1u;
    unsigned& state = hs_[idx];
    switch (state) {
      case HS_IDLE:
        if (need) state = HS_REQ;
        break;
      case HS_REQ:
        state = abort ? HS_IDLE : HS_WAIT;
        break;
      case HS_WAIT:
        if (gnt)
          state = HS_OWN;
        else if (abort && !taken)
          state = HS_IDLE;
        break;
      default:
        if (burst_end) state = HS_IDLE;
        break;
    }
  }

  // Pending bits, ungated: cancel clears, else request sets, else grant clears.
  uint32_t pending_next = pending_;
  for (unsigned idx = 0; idx < nreq_; ++idx) {
    const uint32_t bit = 1u << idx;
    if (sig.cancel & bit)
      pending_next &= ~bit;
    else if (sig.req & bit)
      pending_next |= bit;
    else if (sig.gnt & bit)
      pending_next &= ~bit;
  }

  // Gated side: moves only in enabled cycles, from the registered pending bits.
  if (sig.step_en) {
    switch (state_) {
      case ARB_IDLE:
        if (pending_ != 0) {
          for (unsigned offset = 0; offset < nreq_; ++offset) {
            const unsigned candidate = (pointer_ + offset) % nreq_;
            if ((pending_ >> candidate) & 1u) {
              winner_ = candidate;
              break;
            }
          }
          pointer_ = (winner_ + 1) % nreq_;
          state_ = ARB_SAMPLE;
        }
        break;
      case ARB_SAMPLE:
        state_ = ARB_GRANT;
        break;
      default:
        if (sig.own == 0) state_ = ARB_IDLE;
        break;
    }
  }

  phase_ = in.cg_en ? (phase_ + 1) % gate_div_ : 0;
  pending_ = pending_next;
}
