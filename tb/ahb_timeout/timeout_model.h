// Reference model of zdma_ahb_timeout, written from its specification: the response state
// machine, the wait count, the pending slave, the open rule, the pass-through and the status pins,
// cycle by cycle.
#pragma once

#include <cstdint>

namespace zdma_tb {

// The bus side's address phase and data, and its HREADY.
struct TmoBusIn {
  bool hsel = false;
  uint32_t haddr = 0;
  unsigned htrans = 0;
  unsigned hwrite = 0;
  unsigned hsize = 0;
  unsigned hburst = 0;
  unsigned hprot = 0;
  uint64_t hwdata = 0;
  unsigned hmaster = 0;
  bool hready = true;
};

// The slave's response.
struct TmoSlaveIn {
  bool hreadyout = true;
  bool hresp = false;
  uint64_t hrdata = 0;
};

// What the specification defines of the outputs in a cycle, and what it says of a transfer
// accepted in it. m_haddr and the control follow the bus in every state; the write data is left
// open only outside PASS after an abandoned read.
struct TmoOut {
  bool s_hreadyout = true;
  bool s_hresp = false;
  uint64_t s_hrdata = 0;
  bool m_hsel = false;
  unsigned m_htrans = 0;
  bool wdata_valid = false;  // m_hwdata is known: the bus's in PASS, else the abandoned write's
  uint64_t m_hwdata = 0;
  bool m_hready = true;
  bool blocked = false;
  bool open = false;       // the slave sees the bus's HSEL, HTRANS and HREADY
  bool forwarded = false;  // a transfer accepted in this cycle reaches the slave
  bool refused = false;    // a transfer accepted in this cycle gets the block's own ERROR
  bool forwarded_while_blocked = false;  // forwarded from TO_ERR2 or BLK_ERR2
  bool first_forwarded = false;      // the first transfer to reach the slave after a timeout
  bool refused_on_recovery = false;  // refused in the cycle the slave ends the abandoned phase
};

class TimeoutModel {
 public:
  enum State : unsigned { kPass, kToErr1, kToErr2, kBlocked, kBlkErr1, kBlkErr2 };

  explicit TimeoutModel(unsigned timeout_cyc) : timeout_cyc_(timeout_cyc) { reset(); }

  void reset() {
    state_ = kPass;
    wait_ = 0;
    pending_ = false;
    since_timeout_ = false;
    abandoned_write_ = false;
    abandoned_wdata_ = 0;
    timed_addr_ = 0;
    timed_write_ = false;
    timed_master_ = 0;
    rec_addr_ = 0;
    rec_write_ = false;
    rec_master_ = 0;
    flag_ = false;
    count_ = 0;
    cap_addr_ = 0;
    cap_write_ = false;
    cap_master_ = 0;
  }

  static bool accepted(const TmoBusIn& bus) { return bus.hsel && (bus.htrans & 2u) && bus.hready; }

  // The slave is pending from the cycle after an address phase it samples up to and including
  // the cycle with its HREADY high that ends that data phase.
  static bool pending_next(bool pending, const TmoOut& out) {
    const bool slave_accept = out.m_hsel && (out.m_htrans & 2u);
    return out.m_hready ? slave_accept : pending;
  }

  // The states in which the block's own HREADYOUT is high, so the bus can hand it a transfer.
  static bool ready_state(State state) {
    return state == kToErr2 || state == kBlocked || state == kBlkErr2;
  }

  TmoOut outputs(const TmoBusIn& bus, const TmoSlaveIn& slave) const {
    TmoOut out;
    out.blocked = state_ != kPass;
    // Open in PASS, and in TO_ERR2, BLOCKED and BLK_ERR2 while the slave is not pending; closed,
    // the slave sees no address phase and its HREADY is its own HREADYOUT, so an abandoned data
    // phase runs on to its end.
    out.open = state_ == kPass || (ready_state(state_) && !pending_);
    if (out.open) {
      out.m_hsel = bus.hsel;
      out.m_htrans = bus.htrans;
      out.m_hready = bus.hready;
    } else {
      out.m_hsel = false;
      out.m_htrans = 0;
      out.m_hready = slave.hreadyout;
    }
    if (state_ == kPass) {
      out.s_hreadyout = slave.hreadyout;
      out.s_hresp = slave.hresp;
      out.s_hrdata = slave.hrdata;
      out.wdata_valid = true;
      out.m_hwdata = bus.hwdata;
    } else {
      // The block's own response; an abandoned write keeps its own data at the slave.
      out.s_hreadyout = !(state_ == kToErr1 || state_ == kBlkErr1);
      out.s_hresp = state_ != kBlocked;
      out.s_hrdata = 0;
      out.wdata_valid = abandoned_write_;
      out.m_hwdata = abandoned_wdata_;
    }
    // A transfer accepted in PASS goes on to the slave; in TO_ERR2, BLOCKED or BLK_ERR2 it does
    // while the slave is not pending in that very cycle, else the block refuses it.
    if (accepted(bus)) {
      if (state_ == kPass) {
        out.forwarded = true;
      } else if (ready_state(state_)) {
        out.forwarded = !pending_;
        out.refused = pending_;
        out.forwarded_while_blocked = !pending_;
        out.refused_on_recovery = pending_ && slave.hreadyout;
      }
      out.first_forwarded = out.forwarded && since_timeout_;
    }
    return out;
  }

  // One clock edge.
  void step(const TmoBusIn& bus, const TmoSlaveIn& slave, bool timeout_clear, bool rst_n) {
    if (!rst_n) {
      reset();
      return;
    }
    const TmoOut out = outputs(bus, slave);
    const bool accept = accepted(bus);
    const bool pend = pending_next(pending_, out);
    State next = state_;
    unsigned wait = 0;
    switch (state_) {
      case kPass:
        // The wait counter counts while the slave is pending with HREADYOUT low, from 0 in
        // each data phase. A count completed in the first cycle of the slave's own ERROR goes
        // straight to TO_ERR2, so that the bus sees one two-cycle ERROR.
        if (pending_ && !slave.hreadyout) {
          wait = wait_ + 1;
          if (wait == timeout_cyc_) {
            next = slave.hresp ? kToErr2 : kToErr1;
            wait = 0;
            abandoned_write_ = rec_write_;
            abandoned_wdata_ = bus.hwdata;
            timed_addr_ = rec_addr_;
            timed_write_ = rec_write_;
            timed_master_ = rec_master_;
          }
        }
        break;
      case kToErr1: next = kToErr2; break;
      case kBlkErr1: next = kBlkErr2; break;
      default:
        // TO_ERR2, BLOCKED, BLK_ERR2: a transfer accepted while the slave is pending (the cycle
        // it completes included) is refused; one accepted while it is not is forwarded and its
        // data phase runs in PASS. With no transfer, BLOCKED while the slave stays pending after
        // this cycle, else PASS.
        if (accept)
          next = pending_ ? kBlkErr1 : kPass;
        else
          next = pend ? kBlocked : kPass;
        break;
    }
    if (state_ == kToErr2) {
      flag_ = true;
      if (count_ != 255) count_++;
      cap_addr_ = timed_addr_;
      cap_write_ = timed_write_;
      cap_master_ = timed_master_;
    } else if (timeout_clear) {
      flag_ = false;
    }
    if (accept) {
      rec_addr_ = bus.haddr;
      rec_write_ = bus.hwrite != 0;
      rec_master_ = bus.hmaster;
    }
    if (state_ == kPass && next != kPass)
      since_timeout_ = true;
    else if (out.forwarded)
      since_timeout_ = false;
    wait_ = wait;
    pending_ = pend;
    state_ = next;
  }

  State state() const { return state_; }
  bool flag() const { return flag_; }
  unsigned count() const { return count_; }
  uint32_t cap_addr() const { return cap_addr_; }
  bool cap_write() const { return cap_write_; }
  unsigned cap_master() const { return cap_master_; }
  bool pending() const { return pending_; }

  static const char* state_name(unsigned state) {
    static const char* const kNames[] = {"PASS", "TO_ERR1", "TO_ERR2", "BLOCKED", "BLK_ERR1",
                                         "BLK_ERR2"};
    return state < 6 ? kNames[state] : "?";
  }

 private:
  unsigned timeout_cyc_;
  State state_;
  unsigned wait_;
  bool pending_;
  bool since_timeout_;
  bool abandoned_write_;
  uint64_t abandoned_wdata_;
  uint32_t timed_addr_;
  bool timed_write_;
  unsigned timed_master_;
  uint32_t rec_addr_;
  bool rec_write_;
  unsigned rec_master_;
  bool flag_;
  unsigned count_;
  uint32_t cap_addr_;
  bool cap_write_;
  unsigned cap_master_;
};

}  // namespace zdma_tb
