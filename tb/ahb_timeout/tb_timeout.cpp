// Unit tests of zdma_ahb_timeout: AHB-Lite masters (random, or scripted to keep or retry through
// ERROR) and a second slave on the bus side, the hang slave behind the block, the reference model
// checked against every output in every cycle, the forwarding rule and each transfer's response
// checked against the slave's own view, and read data against a shadow of the completed writes.
#include <verilated.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "Vzdma_ahb_timeout.h"
#include "hang_slave.h"
#include "timeout_model.h"

#ifndef TB_HDATA_W
#define TB_HDATA_W 32
#endif
#ifndef TB_TIMEOUT_CYC
#define TB_TIMEOUT_CYC 256
#endif

namespace zdma_tb {
namespace {

constexpr unsigned kHdataW = TB_HDATA_W;
constexpr unsigned kTimeout = TB_TIMEOUT_CYC;
constexpr unsigned kWordBytes = kHdataW / 8;
constexpr uint32_t kBlockBase = 0x40000000u;
constexpr uint32_t kOtherBase = 0x80000000u;
// The block's address pool: one 1 KB page, so that every burst stays inside it.
constexpr unsigned kPoolWords = 1024 / 8;
constexpr unsigned kPool = kPoolWords / (kWordBytes / 4);

enum class Directed { kNone, kKeep, kRetry };

struct Knobs {
  uint64_t cycles = 20000;
  double wait_prob = 0.3;
  unsigned max_waits = 3;
  double idle_prob = 0.2;
  double busy_prob = 0.05;
  double other_prob = 0.15;
  unsigned other_max_waits = 3;
  double cancel_prob = 0.5;
  // On an ERROR not cancelled: the same beat again as NONSEQ in the second ERROR cycle, at most
  // max_retries times in a row; else the master keeps its next address phase.
  double retry_prob = 0.0;
  unsigned max_retries = 0;
  double reset_prob = 0.0;
  double clear_prob = 0.02;
  unsigned hang_addrs = 0;
  std::vector<uint64_t> hang_waits;  // wait cycles of the hang addresses, in turn
  unsigned error_addrs = 0;
  std::vector<uint64_t> error_waits;  // wait cycles before the ERROR, in turn
  Directed directed = Directed::kNone;
  // Cycles with block traffic on the bus and no OKAY from the block: more is a livelock (0: off).
  uint64_t livelock_cycles = 0;
  // Expectations on the stimulus, from the model's events.
  uint64_t min_ok = 100;
  uint64_t min_timeouts = 0;
  bool no_timeouts = false;
  uint64_t min_direct_to_err2 = 0;
  uint64_t min_blk_errors = 0;
  uint64_t min_recoveries = 0;
  uint64_t min_slave_errors = 0;
  uint64_t min_resets = 0;
  uint64_t min_first_forwards = 0;
  uint64_t min_refused_on_recovery = 0;
  uint64_t min_abandoned_writes = 0;
  uint64_t min_forwarded_to_err2 = 0;
  uint64_t min_forwarded_blk_err2 = 0;
  uint64_t min_refused = 0;
  uint64_t min_retry_ok = 0;
  // States in which an abandoned data phase must end at least once.
  std::vector<unsigned> end_states;
  bool expect_saturated = false;
  bool reset_when_blocked = false;  // reset after a long blocked run: the way out of a hang
};

struct Events {
  uint64_t ok = 0;
  uint64_t timeouts = 0;
  uint64_t direct_to_err2 = 0;
  uint64_t blk_errors = 0;
  uint64_t recoveries = 0;
  uint64_t slave_errors = 0;
  uint64_t resets = 0;
  uint64_t first_forwards = 0;
  uint64_t refused_on_recovery = 0;
  uint64_t abandoned_writes = 0;
  uint64_t clears_in_timeout = 0;
  uint64_t accepted = 0;
  uint64_t forwarded = 0;
  uint64_t refused = 0;
  uint64_t forwarded_to_err2 = 0;
  uint64_t forwarded_blk_err2 = 0;
  uint64_t retries = 0;
  uint64_t retry_ok = 0;
  uint64_t episodes = 0;
  uint64_t ended_in[6] = {0, 0, 0, 0, 0, 0};  // abandoned data phases ended, by block state
  bool saturated = false;
};

uint64_t word_mask() { return kHdataW == 64 ? ~0ULL : 0xffffffffULL; }

// What every master shares: its data phase, and the shadow of the block's memory that checks its
// reads. A write answered with ERROR leaves its word unknown until the bench sees it land.
class Master {
 public:
  explicit Master(const SparseMem& background) : background_(background) {}
  virtual ~Master() = default;
  virtual void reset() {
    cur_ = TmoBusIn();
    if (dp_valid_ && dp_hsel_ && dp_write_) unknown_.insert(dp_addr_);
    dp_valid_ = false;
  }
  virtual TmoBusIn drive() = 0;
  // The bus's response of this cycle; returns an error text on a wrong read.
  virtual std::string observe(bool hready, bool hresp, uint64_t hrdata, Events& events) = 0;

  // Data phase owner: the other slave answers this cycle.
  bool other_owns() const { return dp_valid_ && !dp_hsel_; }
  bool dp_to_block() const { return dp_valid_ && dp_hsel_; }
  // A transfer for the block on the address bus or in its data phase.
  bool wants_block() const { return dp_to_block() || (cur_.hsel && (cur_.htrans & 2u)); }
  // The write data of the data phase started at the last clock edge.
  uint64_t dp_wdata() const { return dp_wdata_; }
  // An abandoned write that the slave completed with OKAY: its word now holds this data.
  void learn(uint32_t addr, uint64_t data) {
    shadow_[addr] = data;
    unknown_.erase(addr);
  }

 protected:
  void start_data_phase(uint64_t wdata) {
    dp_valid_ = true;
    dp_hsel_ = cur_.hsel;
    dp_addr_ = cur_.haddr;
    dp_write_ = cur_.hwrite;
    dp_master_ = cur_.hmaster;
    dp_wdata_ = wdata;
  }

  std::string end_data_phase(bool hresp, uint64_t hrdata, Events& events) {
    std::string error;
    if (dp_hsel_) {
      if (hresp) {
        if (dp_write_) unknown_.insert(dp_addr_);
      } else {
        events.ok++;
        if (dp_write_) {
          shadow_[dp_addr_] = dp_wdata_;
          unknown_.erase(dp_addr_);
        } else if (!unknown_.count(dp_addr_)) {
          auto found = shadow_.find(dp_addr_);
          const uint64_t expect =
              found == shadow_.end() ? background_.background(dp_addr_) : found->second;
          if ((hrdata & word_mask()) != expect) {
            char text[160];
            std::snprintf(text, sizeof text, "read of 0x%08x returned 0x%llx, expected 0x%llx",
                          dp_addr_, static_cast<unsigned long long>(hrdata & word_mask()),
                          static_cast<unsigned long long>(expect));
            error = text;
          }
        }
      }
    }
    dp_valid_ = false;
    return error;
  }

  // The failed beat as a new address phase.
  TmoBusIn retry_phase(unsigned hburst) const {
    TmoBusIn out;
    out.hsel = true;
    out.haddr = dp_addr_;
    out.htrans = kHtransNonseq;
    out.hwrite = dp_write_;
    out.hsize = kWordBytes == 8 ? kHsize64 : kHsize32;
    out.hburst = hburst;
    out.hprot = kHprotData;
    out.hmaster = dp_master_;
    return out;
  }

  const SparseMem& background_;
  TmoBusIn cur_;
  bool dp_valid_ = false;
  bool dp_hsel_ = false;
  uint32_t dp_addr_ = 0;
  bool dp_write_ = false;
  unsigned dp_master_ = 0;
  uint64_t dp_wdata_ = 0;
  std::unordered_map<uint32_t, uint64_t> shadow_;
  std::unordered_set<uint32_t> unknown_;
};

// A random AHB-Lite master: SINGLE, INCR and INCR4/8 bursts with BUSY and IDLE cycles, to the
// block (HSEL high) or to the other slave. It holds the address phase while HREADY is low, and
// after the first cycle of an ERROR it cancels the rest of the burst, retries the failed beat at
// once, or keeps its next address phase, at random.
class BusMaster : public Master {
 public:
  BusMaster(std::mt19937_64& rng, const Knobs& knobs, const SparseMem& background)
      : Master(background), rng_(rng), knobs_(knobs) {}

  void reset() override {
    Master::reset();
    beats_left_ = 0;
    retries_ = 0;
    retry_wdata_valid_ = false;
  }

  TmoBusIn drive() override {
    TmoBusIn out = cur_;
    out.hwdata = (dp_valid_ && dp_write_) ? dp_wdata_ : (rng_() & word_mask());
    return out;
  }

  std::string observe(bool hready, bool hresp, uint64_t hrdata, Events& events) override {
    std::string error;
    const bool first_error = dp_valid_ && !hready && hresp;
    if (dp_valid_ && hready) {
      const bool to_block = dp_hsel_;
      error = end_data_phase(hresp, hrdata, events);
      if (to_block && !hresp) {
        if (retries_ > 0) events.retry_ok++;
        retries_ = 0;
      }
    }
    if (hready && (cur_.htrans & 2u)) {
      const uint64_t wdata = retry_wdata_valid_ ? retry_wdata_ : (rng_() & word_mask());
      retry_wdata_valid_ = false;
      start_data_phase(wdata);
    }
    if (hready) {
      next_phase();
    } else if (first_error && dp_hsel_ && retry_now()) {
      // The rest of the burst follows the failed beat as INCR; a new burst already on the bus is
      // dropped.
      unsigned remaining = 0;
      if (cur_.htrans == kHtransSeq) remaining = beats_left_ + 1;
      if (cur_.htrans == kHtransBusy) remaining = beats_left_;
      cur_ = retry_phase(remaining > 0 ? kHburstIncr : kHburstSingle);
      beats_left_ = remaining;
      retry_wdata_ = dp_wdata_;
      retry_wdata_valid_ = true;
      retries_++;
      events.retries++;
    } else if (first_error && cur_.htrans != kHtransIdle && unit_(rng_) < knobs_.cancel_prob) {
      cur_.htrans = kHtransIdle;
      beats_left_ = 0;
    } else if (cur_.htrans == kHtransIdle && unit_(rng_) < 0.3) {
      new_burst();
    }
    return error;
  }

 private:
  bool retry_now() {
    return knobs_.retry_prob > 0 && retries_ < knobs_.max_retries &&
           unit_(rng_) < knobs_.retry_prob;
  }

  void next_phase() {
    if (beats_left_ > 0) {
      const bool busy = unit_(rng_) < knobs_.busy_prob;
      if (cur_.htrans != kHtransBusy) cur_.haddr += kWordBytes;
      cur_.htrans = busy ? kHtransBusy : kHtransSeq;
      if (!busy) beats_left_--;
      return;
    }
    if (unit_(rng_) < knobs_.idle_prob) {
      cur_.htrans = kHtransIdle;
      return;
    }
    new_burst();
  }

  void new_burst() {
    static const unsigned kBursts[] = {kHburstSingle, kHburstIncr, kHburstIncr4, kHburstIncr8};
    const unsigned hburst = kBursts[rng_() % 4];
    unsigned beats = hburst_beats(hburst);
    if (hburst == kHburstIncr) beats = 1 + rng_() % 5;
    const bool to_block = unit_(rng_) >= knobs_.other_prob;
    const unsigned first = rng_() % (kPool - beats + 1);
    cur_.hsel = to_block;
    cur_.haddr = (to_block ? kBlockBase : kOtherBase) + first * kWordBytes;
    cur_.htrans = kHtransNonseq;
    cur_.hwrite = rng_() & 1;
    cur_.hsize = kWordBytes == 8 ? kHsize64 : kHsize32;
    cur_.hburst = hburst;
    cur_.hprot = kHprotData;
    cur_.hmaster = rng_() % 16;
    beats_left_ = beats - 1;
    retries_ = 0;
  }

  std::mt19937_64& rng_;
  const Knobs& knobs_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  unsigned beats_left_ = 0;
  unsigned retries_ = 0;
  bool retry_wdata_valid_ = false;
  uint64_t retry_wdata_ = 0;
};

// One address phase, or a run of IDLE cycles, of a scripted master.
struct Op {
  bool gap = false;
  unsigned cycles = 0;
  uint32_t addr = 0;
  bool write = false;
  unsigned htrans = kHtransNonseq;
  unsigned hburst = kHburstSingle;
  unsigned hmaster = 0;
  uint64_t wdata = 0;
};

// A scripted master for the block alone. Keeping, it presents each address phase in the cycle
// after the previous one is accepted, back to back, and holds it on the bus through every ERROR:
// it never cancels. Retrying, it drives IDLE through each data phase and on an ERROR presents the
// same transfer again as NONSEQ in the second ERROR cycle, until it gets OKAY.
class ScriptMaster : public Master {
 public:
  ScriptMaster(bool retry, const SparseMem& background) : Master(background), retry_(retry) {}

  void reset() override {
    Master::reset();
    queue_.clear();
    gap_left_ = 0;
    retries_ = 0;
  }
  void push(const Op& op) { queue_.push_back(op); }
  // Present the first queued address phase in this cycle.
  void kick() {
    if (!(cur_.htrans & 2u) && gap_left_ == 0 && !dp_valid_) load_next();
  }
  bool idle() const {
    return queue_.empty() && !(cur_.htrans & 2u) && gap_left_ == 0 && !dp_valid_;
  }

  TmoBusIn drive() override {
    TmoBusIn out = cur_;
    out.hwdata = (dp_valid_ && dp_write_) ? dp_wdata_ : 0;
    return out;
  }

  std::string observe(bool hready, bool hresp, uint64_t hrdata, Events& events) override {
    std::string error;
    const bool first_error = dp_valid_ && !hready && hresp;
    if (dp_valid_ && hready) {
      error = end_data_phase(hresp, hrdata, events);
      if (!hresp) {
        if (retries_ > 0) events.retry_ok++;
        retries_ = 0;
      }
    }
    if (retry_ && first_error) {
      cur_ = retry_phase(kHburstSingle);
      cur_wdata_ = dp_wdata_;
      retries_++;
      events.retries++;
    }
    if (hready && (cur_.htrans & 2u)) {
      start_data_phase(cur_wdata_);
      cur_.htrans = kHtransIdle;
      if (!retry_) load_next();
      return error;
    }
    if (!(cur_.htrans & 2u)) {
      if (gap_left_ > 0) {
        if (--gap_left_ == 0) load_next();
      } else if (!retry_ || !dp_valid_) {
        load_next();
      }
    }
    return error;
  }

 private:
  void load_next() {
    if (queue_.empty()) return;
    const Op op = queue_.front();
    queue_.pop_front();
    if (op.gap) {
      cur_.htrans = kHtransIdle;
      gap_left_ = op.cycles;
      return;
    }
    cur_.hsel = true;
    cur_.haddr = op.addr;
    cur_.htrans = op.htrans;
    cur_.hwrite = op.write;
    cur_.hsize = kWordBytes == 8 ? kHsize64 : kHsize32;
    cur_.hburst = op.hburst;
    cur_.hprot = kHprotData;
    cur_.hmaster = op.hmaster;
    cur_wdata_ = op.wdata;
  }

  bool retry_;
  std::deque<Op> queue_;
  unsigned gap_left_ = 0;
  unsigned retries_ = 0;
  uint64_t cur_wdata_ = 0;
};

// One hang of a directed episode: the wait cycles of one of the slave's data phases, then OKAY
// or ERROR.
struct Hang {
  uint64_t waits;
  bool error;
};

// A directed episode: transfer 0 and the slave's hangs on its next data phases, in turn.
struct Episode {
  std::vector<Hang> hangs;
  unsigned gap = 0;  // keeping master: IDLE cycles after transfer 0
  bool write0 = true;
};

// What the specification gives the bus for one hung data phase accepted in cycle a, with the
// block as the only slave. Cycles are offsets from a. The slave's HREADYOUT is low for the wait
// cycles and, with ERROR, the first ERROR cycle; when those reach TIMEOUT_CYC the block answers
// with its own ERROR, whose first cycle is TIMEOUT_CYC + 1, or TIMEOUT_CYC when the count ends in
// the slave's own first ERROR cycle. The slave is pending up to and including the cycle it ends
// the phase. The next transfer is presented from offset present; it is accepted at the earliest
// in the second ERROR cycle, and each refusal (two cycles of ERROR) moves the next acceptance two
// cycles on. A transfer accepted while the slave is pending is refused.
struct HangOutcome {
  bool bus_error;
  unsigned refused;
};
HangOutcome page_outcome(const Hang& hang, uint64_t present) {
  HangOutcome out{hang.error, 0};
  const uint64_t low = hang.waits + (hang.error ? 1 : 0);
  if (low < kTimeout) return out;
  out.bus_error = true;
  const bool straight = hang.error && hang.waits + 1 == kTimeout;
  const uint64_t first_error = straight ? kTimeout : kTimeout + 1;
  const uint64_t end = hang.waits + (hang.error ? 2 : 1);
  const uint64_t first_accept = std::max(present, first_error + 1);
  if (end >= first_accept) out.refused = static_cast<unsigned>((end - first_accept) / 2 + 1);
  return out;
}

// The bus side's expected response in data-phase cycle number cycle (1 in the first) of a block
// transfer: refused, the block's two-cycle ERROR; forwarded, the slave's response until the wait
// count reaches TIMEOUT_CYC, then the block's ERROR. Returns false after the last cycle.
bool expected_response(bool forwarded, uint64_t waits, bool error, uint64_t cycle,
                       bool& hreadyout, bool& hresp) {
  if (!forwarded) {
    hreadyout = cycle == 2;
    hresp = true;
    return cycle <= 2;
  }
  const uint64_t low = waits >= kHangForever - 1 ? waits : waits + (error ? 1 : 0);
  if (low < kTimeout) {
    if (cycle <= waits) {
      hreadyout = false;
      hresp = false;
      return true;
    }
    if (!error) {
      hreadyout = true;
      hresp = false;
      return cycle == waits + 1;
    }
    hreadyout = cycle == waits + 2;
    hresp = true;
    return cycle <= waits + 2;
  }
  const bool straight = error && waits + 1 == kTimeout;
  const uint64_t first_error = straight ? kTimeout : kTimeout + 1;
  hreadyout = cycle == first_error + 1;
  hresp = cycle >= first_error;
  return cycle <= first_error + 1;
}

template <typename T>
void set_wdata(T& port, uint64_t value) {
  port = static_cast<T>(value);
}

class Bench {
 public:
  Bench(const std::string& name, const Knobs& knobs, VerilatedContext* context, uint64_t seed)
      : name_(name),
        knobs_(knobs),
        rng_(seed * 0x9e3779b97f4a7c15ULL + 3),
        slave_(kHdataW, seed),
        model_(kTimeout),
        dut_(new Vzdma_ahb_timeout(context, "dut")) {
    if (knobs_.directed == Directed::kNone) {
      random_master_ = new BusMaster(rng_, knobs_, slave_.mem());
      master_.reset(random_master_);
    } else {
      script_master_ = new ScriptMaster(knobs_.directed == Directed::kRetry, slave_.mem());
      master_.reset(script_master_);
      make_episodes();
    }
    slave_.set_wait(knobs.wait_prob, knobs.max_waits);
    for (unsigned index = 0; index < knobs.hang_addrs; index++) {
      const uint32_t addr = kBlockBase + (rng_() % kPool) * kWordBytes;
      slave_.set_hang(addr, knobs.hang_waits[index % knobs.hang_waits.size()]);
    }
    for (unsigned index = 0; index < knobs.error_addrs; index++) {
      const uint32_t addr = kBlockBase + (rng_() % kPool) * kWordBytes;
      slave_.set_error(addr);
      if (!knobs.error_waits.empty() && !slave_.is_hang(addr))
        slave_.set_hang(addr, knobs.error_waits[index % knobs.error_waits.size()]);
    }
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  int run() {
    uint64_t since_progress = 0;
    uint64_t dp_len = 0;
    unsigned reset_left = 3;  // power-up reset from the random initial state
    bool checking = false;
    uint64_t blocked_run = 0;
    for (cycle_ = 0; cycle_ < knobs_.cycles && !episodes_done_; cycle_++) {
      if (reset_left == 0 && knobs_.reset_prob > 0 && unit_(rng_) < knobs_.reset_prob) {
        reset_left = 1 + rng_() % 3;
        events_.resets++;
      }
      if (reset_left == 0 && knobs_.reset_when_blocked && blocked_run > 4 * kTimeout + 40) {
        reset_left = 2;
        events_.resets++;
        blocked_run = 0;
      }
      const bool in_reset = reset_left > 0;
      if (checking && !in_reset && script_master_ && !next_episode()) return finish(false);
      const TmoSlaveIn slave_out = slave_.drive(in_reset);
      TmoBusIn bus = master_->drive();
      const bool other_ready = other_waits_ == 0;
      const bool clear = unit_(rng_) < knobs_.clear_prob;

      dut_->rst_n = !in_reset;
      dut_->s_hsel = bus.hsel;
      dut_->s_haddr = bus.haddr;
      dut_->s_htrans = bus.htrans;
      dut_->s_hwrite = bus.hwrite;
      dut_->s_hsize = bus.hsize;
      dut_->s_hburst = bus.hburst;
      dut_->s_hprot = bus.hprot;
      set_wdata(dut_->s_hwdata, bus.hwdata);
      dut_->s_hmaster = bus.hmaster;
      dut_->m_hreadyout = slave_out.hreadyout;
      dut_->m_hresp = slave_out.hresp;
      set_wdata(dut_->m_hrdata, slave_out.hrdata);
      dut_->timeout_clear = clear;
      dut_->s_hready = 1;
      dut_->eval();
      // The bus's HREADY multiplexer: the other slave's while it has the data phase.
      bus.hready = master_->other_owns() ? other_ready : dut_->s_hreadyout;
      dut_->s_hready = bus.hready;
      dut_->eval();

      const bool check_now = !in_reset && checking;
      const TmoOut expect = model_.outputs(bus, slave_out);
      const TimeoutModel::State state_now = model_.state();
      // The slave's own view of this cycle, before its clock edge.
      const bool slave_pending = slave_.busy();
      if (check_now) {
        if (!compare(expect, bus)) return finish(false);
        if (model_.pending() != slave_pending) {
          std::printf("cycle %llu: the model's pending slave is %d, the slave's own view %d\n",
                      static_cast<unsigned long long>(cycle_), model_.pending(), slave_pending);
          return finish(false);
        }
        count_events(expect, slave_out, clear);
      }
      blocked_run = (!in_reset && dut_->blocked) ? blocked_run + 1 : 0;

      // Watchdogs: a data phase of the block longer than TIMEOUT_CYC + 2, a bus that stops, and
      // a bus that moves but never gets the block's OKAY (a livelock).
      const bool bus_hready = bus.hready;
      if (!in_reset && master_->dp_to_block() && !bus_hready) {
        if (++dp_len > kTimeout + 1) {
          std::printf("cycle %llu: watchdog: data phase longer than TIMEOUT_CYC + 2\n",
                      static_cast<unsigned long long>(cycle_));
          return finish(false);
        }
      } else {
        dp_len = 0;
      }
      since_progress = (bus_hready || in_reset) ? 0 : since_progress + 1;
      if (since_progress > kTimeout + knobs_.other_max_waits + 16) {
        std::printf("cycle %llu: watchdog: HREADY low for %llu cycles\n",
                    static_cast<unsigned long long>(cycle_),
                    static_cast<unsigned long long>(since_progress));
        return finish(false);
      }
      if (check_now && master_->wants_block()) since_ok_++;
      if (livelock_limit() > 0 && since_ok_ > livelock_limit()) {
        std::printf("cycle %llu: watchdog: %llu cycles of block traffic with no OKAY (livelock)\n",
                    static_cast<unsigned long long>(cycle_),
                    static_cast<unsigned long long>(since_ok_));
        return finish(false);
      }

      // Clock edge: the models take this cycle's values.
      model_.step(bus, slave_out, clear, !in_reset);
      slave_.observe(cycle_, dut_->m_hsel, dut_->m_haddr, dut_->m_htrans, dut_->m_hwrite,
                     dut_->m_hready, static_cast<uint64_t>(dut_->m_hwdata), in_reset);
      if (in_reset) {
        prev_state_ = TimeoutModel::kPass;
        master_->reset();
        other_waits_ = 0;
        other_dp_ = false;
        block_dp_ = BlockDp();
        slave_txn_ = SlaveTxn();
        if (script_master_ && checking) {
          std::printf("cycle %llu: reset in a directed episode\n",
                      static_cast<unsigned long long>(cycle_));
          return finish(false);
        }
      } else {
        if (other_dp_ && bus_hready) other_dp_ = false;
        if (other_dp_ && other_waits_ > 0) other_waits_--;
        if (checking) {
          if (!check_forwarding(bus, slave_pending, state_now)) return finish(false);
          if (!check_response(bus_hready)) return finish(false);
        }
        const uint64_t ok_before = events_.ok;
        const std::string read_error = master_->observe(
            bus_hready, dut_->s_hresp, static_cast<uint64_t>(dut_->s_hrdata), events_);
        if (events_.ok != ok_before) since_ok_ = 0;
        if (!read_error.empty()) {
          std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_),
                      read_error.c_str());
          return finish(false);
        }
        if (checking && !track_slave(state_now)) return finish(false);
        if (bus_hready && bus.hsel && (bus.htrans & 2u)) {
          block_dp_ = BlockDp();
          block_dp_.active = true;
          block_dp_.forwarded = slave_.last_step().sampled;
          block_dp_.waits = slave_.last_step().waits;
          block_dp_.error = slave_.last_step().error;
          block_dp_.id = slave_txn_.id;
        }
        if (bus_hready && !bus.hsel && (bus.htrans & 2u)) {
          other_dp_ = true;
          other_waits_ = rng_() % (knobs_.other_max_waits + 1);
        }
      }
      dut_->clk = 1;
      dut_->eval();
      dut_->clk = 0;
      dut_->eval();
      if (in_reset) {
        reset_left--;
        if (reset_left == 0) checking = true;
      }
      if (!slave_.violations().empty()) {
        std::printf("%s\n", slave_.violations()[0].c_str());
        return finish(false);
      }
    }
    return finish(expectations());
  }

 private:
  // The bus side's data phase of a block transfer, as the bench follows it.
  struct BlockDp {
    bool active = false;
    bool forwarded = false;
    uint64_t waits = 0;
    bool error = false;
    uint64_t cycle = 0;
    uint64_t id = 0;
  };
  // The slave's data phase and the bus transfer it belongs to.
  struct SlaveTxn {
    bool valid = false;
    uint64_t id = 0;
    bool write = false;
    uint64_t wdata = 0;
    bool bus_error = false;
  };

  uint64_t livelock_limit() const {
    return script_master_ ? episode_livelock_ : knobs_.livelock_cycles;
  }

  // A transfer accepted on the bus reaches the slave in that cycle when the block is in PASS (the
  // slave's data phase, if any, is the bus's and ends in this cycle) or the slave is not pending
  // in the slave's own view; else it must not, and the block refuses it.
  bool check_forwarding(const TmoBusIn& bus, bool slave_pending, TimeoutModel::State state_now) {
    const SlaveStep& step = slave_.last_step();
    const bool accepted = TimeoutModel::accepted(bus);
    const bool expect_forward = accepted && (state_now == TimeoutModel::kPass || !slave_pending);
    if (accepted) events_.accepted++;
    if (expect_forward) {
      events_.forwarded++;
      expected_by_addr_[bus.haddr]++;
      if (state_now == TimeoutModel::kToErr2) events_.forwarded_to_err2++;
      if (state_now == TimeoutModel::kBlkErr2) events_.forwarded_blk_err2++;
    } else if (accepted) {
      events_.refused++;
    }
    if (step.sampled != expect_forward || (step.sampled && (step.addr != bus.haddr ||
                                                            step.write != (bus.hwrite != 0)))) {
      std::printf(
          "cycle %llu: transfer %s 0x%08x accepted %d with the slave %s in %s: the slave %s\n",
          static_cast<unsigned long long>(cycle_), bus.hwrite ? "write" : "read", bus.haddr,
          accepted, slave_pending ? "pending" : "not pending",
          TimeoutModel::state_name(state_now),
          step.sampled ? ("sampled 0x" + hex(step.addr)).c_str() : "sampled nothing");
      return false;
    }
    return true;
  }

  // Each cycle of a block data phase against the response the specification gives it.
  bool check_response(bool bus_hready) {
    if (!block_dp_.active) return true;
    block_dp_.cycle++;
    bool want_ready = false;
    bool want_resp = false;
    const bool in_phase = expected_response(block_dp_.forwarded, block_dp_.waits, block_dp_.error,
                                            block_dp_.cycle, want_ready, want_resp);
    const bool got_ready = dut_->s_hreadyout;
    const bool got_resp = dut_->s_hresp;
    if (!in_phase || got_ready != want_ready || got_resp != want_resp) {
      std::printf(
          "cycle %llu: %s transfer (slave waits %llu, %s), data-phase cycle %llu: HREADYOUT %d "
          "HRESP %d, the specification gives %s\n",
          static_cast<unsigned long long>(cycle_),
          block_dp_.forwarded ? "forwarded" : "refused",
          static_cast<unsigned long long>(block_dp_.waits), block_dp_.error ? "ERROR" : "OKAY",
          static_cast<unsigned long long>(block_dp_.cycle), got_ready, got_resp,
          in_phase ? (std::string("HREADYOUT ") + (want_ready ? "1" : "0") + " HRESP " +
                      (want_resp ? "1" : "0"))
                         .c_str()
                   : "the data phase ended before");
      return false;
    }
    if (bus_hready) {
      if (block_dp_.forwarded && slave_txn_.valid && slave_txn_.id == block_dp_.id)
        slave_txn_.bus_error = got_resp;
      if (script_master_) {
        if (got_resp)
          episode_errors_++;
        else
          episode_oks_++;
      }
      block_dp_.active = false;
    }
    return true;
  }

  // The slave's data phases: a write lands with the data of its own transfer, and an abandoned
  // write that lands makes its word known again to the master.
  bool track_slave(TimeoutModel::State state_now) {
    const SlaveStep& step = slave_.last_step();
    if (step.ended && slave_txn_.valid) {
      if (step.ended_write && !step.ended_error && step.ended_wdata != slave_txn_.wdata) {
        std::printf("cycle %llu: the slave's write of 0x%08x landed with 0x%llx, its transfer's "
                    "data is 0x%llx\n",
                    static_cast<unsigned long long>(cycle_), step.ended_addr,
                    static_cast<unsigned long long>(step.ended_wdata),
                    static_cast<unsigned long long>(slave_txn_.wdata));
        return false;
      }
      if (state_now != TimeoutModel::kPass) events_.ended_in[state_now]++;
      if (step.ended_write && !step.ended_error && slave_txn_.bus_error)
        master_->learn(step.ended_addr, step.ended_wdata);
      slave_txn_.valid = false;
    }
    if (step.sampled) {
      slave_txn_ = SlaveTxn();
      slave_txn_.valid = true;
      slave_txn_.id = ++txn_count_;
      slave_txn_.write = step.write;
      slave_txn_.wdata = master_->dp_wdata() & word_mask();
    }
    return true;
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%08x", value);
    return text;
  }

  uint32_t pool_addr(unsigned word) const { return kBlockBase + word * kWordBytes; }

  // The directed episodes: every completion cycle of the abandoned data phase from just below the
  // limit to some cycles past it, ERROR endings, a timeout straight to TO_ERR2, two hangs in a
  // row, and for the keeping master IDLE gaps after transfer 0 so that the slave ends in BLOCKED;
  // then some at random. The order is shuffled on the seed.
  void make_episodes() {
    const uint64_t limit = kTimeout;
    auto okay = [](uint64_t waits) { return Hang{waits, false}; };
    auto fail = [](uint64_t waits) { return Hang{waits, true}; };
    std::vector<Episode> list;
    for (uint64_t waits = limit - 1; waits <= limit + 9; waits++) list.push_back({{okay(waits)}});
    list.push_back({{okay(limit + 15)}});
    list.push_back({{okay(2 * limit + 1)}});
    for (uint64_t waits = limit - 2; waits <= limit + 3; waits++) list.push_back({{fail(waits)}});
    list.push_back({{okay(limit), okay(limit + 1)}});
    list.push_back({{okay(limit + 1), okay(limit + 3)}});
    list.push_back({{okay(limit + 2), okay(limit)}});
    list.push_back({{fail(limit - 1), okay(limit + 2)}});
    if (knobs_.directed == Directed::kKeep) {
      list.push_back({{okay(limit + 2)}, static_cast<unsigned>(limit)});
      for (uint64_t waits = limit + 2; waits <= limit + 6; waits++)
        list.push_back({{okay(waits)}, static_cast<unsigned>(limit + 3)});
      list.push_back({{okay(limit + 3)}, static_cast<unsigned>(limit + 6)});
      list.push_back({{fail(limit + 3)}, static_cast<unsigned>(limit + 4)});
    }
    for (unsigned index = 0; index < 8; index++) {
      Episode episode;
      const bool error = rng_() % 4 == 0;
      episode.hangs.push_back({limit - 2 + rng_() % 23, error});
      if (knobs_.directed == Directed::kKeep && rng_() % 3 == 0)
        episode.gap = static_cast<unsigned>(rng_() % (limit + 8));
      list.push_back(episode);
    }
    for (Episode& episode : list)
      episode.write0 = knobs_.directed == Directed::kKeep || (rng_() & 1) != 0;
    for (size_t index = list.size(); index > 1; index--)
      std::swap(list[index - 1], list[rng_() % index]);
    episodes_ = list;
  }

  Op make_op(unsigned word, bool write, unsigned htrans, unsigned hburst) {
    Op op;
    op.addr = pool_addr(word);
    op.write = write;
    op.htrans = htrans;
    op.hburst = hburst;
    op.hmaster = rng_() % 16;
    op.wdata = rng_() & word_mask();
    return op;
  }

  // Between episodes: the bus idle, the block in PASS and the slave idle. Checks the episode that
  // ended against the specification's counts and starts the next one. False on a mismatch.
  bool next_episode() {
    if (episodes_done_) return true;
    if (!script_master_->idle() || dut_->blocked || slave_.busy() || block_dp_.active) return true;
    if (episode_index_ > 0) {
      const Episode& done = episodes_[episode_index_ - 1];
      if (episode_errors_ != expect_errors_ || episode_oks_ != expect_oks_ || slave_.planned()) {
        std::printf("cycle %llu: episode %zu (gap %u, hangs",
                    static_cast<unsigned long long>(cycle_), episode_index_ - 1, done.gap);
        for (const Hang& hang : done.hangs)
          std::printf(" %llu%s", static_cast<unsigned long long>(hang.waits),
                      hang.error ? " ERROR" : "");
        std::printf("): %llu ERROR and %llu OKAY responses, the specification gives %llu and "
                    "%llu%s\n",
                    static_cast<unsigned long long>(episode_errors_),
                    static_cast<unsigned long long>(episode_oks_),
                    static_cast<unsigned long long>(expect_errors_),
                    static_cast<unsigned long long>(expect_oks_),
                    slave_.planned() ? "; a planned hang was never reached" : "");
        return false;
      }
      events_.episodes++;
    }
    if (episode_index_ == episodes_.size()) {
      episodes_done_ = true;
      return true;
    }
    const Episode& episode = episodes_[episode_index_++];
    const bool keep = knobs_.directed == Directed::kKeep;
    // The page's counts: each hang's ERRORs (its own, if the bus sees one, and the transfers
    // refused while the slave is pending), and one response per transfer.
    uint64_t errors = 0;
    uint64_t hang_sum = 0;
    unsigned needed = 0;
    for (size_t index = 0; index < episode.hangs.size(); index++) {
      const uint64_t present = (keep && index == 0) ? 1 + episode.gap : 0;
      const HangOutcome outcome = page_outcome(episode.hangs[index], present);
      errors += (outcome.bus_error ? 1 : 0) + outcome.refused;
      needed += outcome.refused + 1;
      hang_sum += episode.hangs[index].waits + 8;
      slave_.plan(episode.hangs[index].waits, episode.hangs[index].error);
    }
    episode_livelock_ = hang_sum + 64;
    const unsigned word0 = rng_() % kPool;
    script_master_->push(make_op(word0, episode.write0, kHtransNonseq, kHburstSingle));
    uint64_t transfers = 1;
    if (keep) {
      // Back to back after transfer 0 (after its gap): singles and INCR4 bursts, enough to reach
      // the recovered slave, ending with a read of transfer 0's word.
      if (episode.gap > 0) {
        Op gap;
        gap.gap = true;
        gap.cycles = episode.gap;
        script_master_->push(gap);
      }
      const unsigned min_count = kTimeout >= 256 ? 40 : (kTimeout >= 16 ? 16 : 8);
      const unsigned count = std::max(min_count, needed + 4);
      unsigned issued = 0;
      while (issued + 1 < count) {
        if (rng_() % 3 == 0 && issued + 5 <= count) {
          const unsigned first = rng_() % (kPool - 3);
          const bool write = rng_() & 1;
          for (unsigned beat = 0; beat < 4; beat++)
            script_master_->push(make_op(first + beat, write,
                                         beat == 0 ? kHtransNonseq : kHtransSeq, kHburstIncr4));
          issued += 4;
        } else {
          script_master_->push(
              make_op(rng_() % kPool, rng_() & 1, kHtransNonseq, kHburstSingle));
          issued++;
        }
      }
      script_master_->push(make_op(word0, false, kHtransNonseq, kHburstSingle));
      issued++;
      transfers += issued;
      expect_errors_ = errors;
      expect_oks_ = transfers - errors;
    } else {
      // Transfer 0 until OKAY, a read of its word, and one more transfer.
      script_master_->push(make_op(word0, false, kHtransNonseq, kHburstSingle));
      script_master_->push(make_op(rng_() % kPool, rng_() & 1, kHtransNonseq, kHburstSingle));
      transfers = 3;
      expect_errors_ = errors;
      expect_oks_ = transfers;
    }
    Op rest;
    rest.gap = true;
    rest.cycles = 1 + rng_() % 4;
    script_master_->push(rest);
    script_master_->kick();
    episode_errors_ = 0;
    episode_oks_ = 0;
    since_ok_ = 0;
    return true;
  }

  template <typename A, typename B>
  bool check(const char* what, A got, B expect) {
    if (static_cast<uint64_t>(got) == static_cast<uint64_t>(expect)) return true;
    std::printf("cycle %llu: %s is 0x%llx, the model expects 0x%llx (model state %s)\n",
                static_cast<unsigned long long>(cycle_), what,
                static_cast<unsigned long long>(got), static_cast<unsigned long long>(expect),
                TimeoutModel::state_name(model_.state()));
    return false;
  }

  bool compare(const TmoOut& expect, const TmoBusIn& bus) {
    bool ok = check("s_hreadyout", dut_->s_hreadyout, expect.s_hreadyout);
    ok = ok && check("s_hresp", dut_->s_hresp, expect.s_hresp);
    ok = ok && check("s_hrdata", dut_->s_hrdata, expect.s_hrdata);
    ok = ok && check("m_hsel", dut_->m_hsel, expect.m_hsel);
    ok = ok && check("m_htrans", dut_->m_htrans, expect.m_htrans);
    ok = ok && check("m_haddr", dut_->m_haddr, bus.haddr);
    ok = ok && check("m_hwrite", dut_->m_hwrite, bus.hwrite);
    ok = ok && check("m_hsize", dut_->m_hsize, bus.hsize);
    ok = ok && check("m_hburst", dut_->m_hburst, bus.hburst);
    ok = ok && check("m_hprot", dut_->m_hprot, bus.hprot);
    if (expect.wdata_valid) ok = ok && check("m_hwdata", dut_->m_hwdata, expect.m_hwdata);
    ok = ok && check("m_hready", dut_->m_hready, expect.m_hready);
    ok = ok && check("blocked", dut_->blocked, expect.blocked);
    ok = ok && check("timeout_flag", dut_->timeout_flag, model_.flag());
    ok = ok && check("timeout_count", dut_->timeout_count, model_.count());
    ok = ok && check("timeout_addr", dut_->timeout_addr, model_.cap_addr());
    ok = ok && check("timeout_write", dut_->timeout_write, model_.cap_write());
    ok = ok && check("timeout_master", dut_->timeout_master, model_.cap_master());
    return ok;
  }

  void count_events(const TmoOut& expect, const TmoSlaveIn& slave, bool clear) {
    const auto state = model_.state();
    if (state == TimeoutModel::kPass && slave.hresp && slave.hreadyout) events_.slave_errors++;
    if (state == TimeoutModel::kToErr2 && clear) events_.clears_in_timeout++;
    if (state == TimeoutModel::kToErr2 && model_.count() == 255) events_.saturated = true;
    if (expect.first_forwarded) events_.first_forwards++;
    if (expect.refused_on_recovery) events_.refused_on_recovery++;
    // An abandoned write that the slave ends while blocked: it lands with the data checked here.
    if (expect.blocked && expect.wdata_valid && model_.pending() && slave.hreadyout)
      events_.abandoned_writes++;
    if (prev_state_ == TimeoutModel::kPass && state == TimeoutModel::kToErr1) events_.timeouts++;
    if (prev_state_ == TimeoutModel::kPass && state == TimeoutModel::kToErr2) {
      events_.timeouts++;
      events_.direct_to_err2++;
    }
    if (state == TimeoutModel::kBlkErr1 && prev_state_ != TimeoutModel::kBlkErr1)
      events_.blk_errors++;
    if (prev_state_ != TimeoutModel::kPass && prev_state_ != TimeoutModel::kToErr1 &&
        prev_state_ != TimeoutModel::kBlkErr1 && state == TimeoutModel::kPass)
      events_.recoveries++;
    prev_state_ = state;
  }

  bool expectations() {
    bool ok = true;
    auto need = [&](const char* what, uint64_t got, uint64_t want) {
      if (got < want) {
        std::printf("expectation: %s %llu, at least %llu wanted\n", what,
                    static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
        ok = false;
      }
    };
    need("OKAY transfers", events_.ok, knobs_.min_ok);
    need("timeouts", events_.timeouts, knobs_.min_timeouts);
    need("timeouts entering TO_ERR2 at once", events_.direct_to_err2, knobs_.min_direct_to_err2);
    need("blocked ERROR responses", events_.blk_errors, knobs_.min_blk_errors);
    need("recoveries", events_.recoveries, knobs_.min_recoveries);
    need("slave ERROR responses passed", events_.slave_errors, knobs_.min_slave_errors);
    need("resets in operation", events_.resets, knobs_.min_resets);
    need("first transfers forwarded after a timeout", events_.first_forwards,
         knobs_.min_first_forwards);
    need("transfers refused as the slave recovers", events_.refused_on_recovery,
         knobs_.min_refused_on_recovery);
    need("abandoned writes ended while blocked", events_.abandoned_writes,
         knobs_.min_abandoned_writes);
    need("transfers forwarded from TO_ERR2", events_.forwarded_to_err2,
         knobs_.min_forwarded_to_err2);
    need("transfers forwarded from BLK_ERR2", events_.forwarded_blk_err2,
         knobs_.min_forwarded_blk_err2);
    need("transfers refused", events_.refused, knobs_.min_refused);
    need("retried transfers ending OKAY", events_.retry_ok, knobs_.min_retry_ok);
    for (unsigned state : knobs_.end_states) {
      const std::string what =
          std::string("abandoned data phases ended in ") + TimeoutModel::state_name(state);
      need(what.c_str(), events_.ended_in[state], 1);
    }
    if (script_master_) need("directed episodes checked", events_.episodes, episodes_.size());
    if (knobs_.no_timeouts && events_.timeouts != 0) {
      std::printf("expectation: no timeout, %llu seen\n",
                  static_cast<unsigned long long>(events_.timeouts));
      ok = false;
    }
    if (knobs_.expect_saturated && !events_.saturated) {
      std::printf("expectation: timeout_count saturated at 255, not reached\n");
      ok = false;
    }
    // Address phases the slave sampled against the accepted transfers the rule forwards.
    if (slave_.sampled_by_addr() != expected_by_addr_) {
      std::printf("expectation: the slave's address phases by address differ from the forwarded "
                  "transfers\n");
      ok = false;
    }
    return ok;
  }

  int finish(bool ok) {
    std::printf(
        "%s: %llu cycles, %llu OKAY, %llu timeouts (%llu at once to TO_ERR2), %llu blocked "
        "ERRORs, %llu recoveries, %llu first forwarded after one, %llu refused as the slave "
        "recovers, %llu abandoned writes ended, %llu slave ERRORs, %llu resets, %llu clears in "
        "TO_ERR2, count %u\n",
        name_.c_str(), static_cast<unsigned long long>(cycle_),
        static_cast<unsigned long long>(events_.ok),
        static_cast<unsigned long long>(events_.timeouts),
        static_cast<unsigned long long>(events_.direct_to_err2),
        static_cast<unsigned long long>(events_.blk_errors),
        static_cast<unsigned long long>(events_.recoveries),
        static_cast<unsigned long long>(events_.first_forwards),
        static_cast<unsigned long long>(events_.refused_on_recovery),
        static_cast<unsigned long long>(events_.abandoned_writes),
        static_cast<unsigned long long>(events_.slave_errors),
        static_cast<unsigned long long>(events_.resets),
        static_cast<unsigned long long>(events_.clears_in_timeout), model_.count());
    std::printf(
        "%s: %llu accepted, %llu forwarded (%llu from TO_ERR2, %llu from BLK_ERR2), %llu refused, "
        "%llu retries (%llu ending OKAY), %llu episodes; abandoned phases ended in TO_ERR1 %llu "
        "TO_ERR2 %llu BLOCKED %llu BLK_ERR1 %llu BLK_ERR2 %llu\n",
        name_.c_str(), static_cast<unsigned long long>(events_.accepted),
        static_cast<unsigned long long>(events_.forwarded),
        static_cast<unsigned long long>(events_.forwarded_to_err2),
        static_cast<unsigned long long>(events_.forwarded_blk_err2),
        static_cast<unsigned long long>(events_.refused),
        static_cast<unsigned long long>(events_.retries),
        static_cast<unsigned long long>(events_.retry_ok),
        static_cast<unsigned long long>(events_.episodes),
        static_cast<unsigned long long>(events_.ended_in[TimeoutModel::kToErr1]),
        static_cast<unsigned long long>(events_.ended_in[TimeoutModel::kToErr2]),
        static_cast<unsigned long long>(events_.ended_in[TimeoutModel::kBlocked]),
        static_cast<unsigned long long>(events_.ended_in[TimeoutModel::kBlkErr1]),
        static_cast<unsigned long long>(events_.ended_in[TimeoutModel::kBlkErr2]));
    if (ok) {
      std::printf("PASS %s\n", name_.c_str());
      return 0;
    }
    std::printf("FAIL %s\n", name_.c_str());
    return 1;
  }

  std::string name_;
  Knobs knobs_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  HangSlave slave_;
  std::unique_ptr<Master> master_;
  BusMaster* random_master_ = nullptr;
  ScriptMaster* script_master_ = nullptr;
  TimeoutModel model_;
  Vzdma_ahb_timeout* dut_;
  Events events_;
  uint64_t cycle_ = 0;
  unsigned other_waits_ = 0;
  bool other_dp_ = false;
  unsigned prev_state_ = TimeoutModel::kPass;
  BlockDp block_dp_;
  SlaveTxn slave_txn_;
  uint64_t txn_count_ = 0;
  std::unordered_map<uint32_t, uint64_t> expected_by_addr_;
  uint64_t since_ok_ = 0;
  std::vector<Episode> episodes_;
  size_t episode_index_ = 0;
  bool episodes_done_ = false;
  uint64_t episode_errors_ = 0;
  uint64_t episode_oks_ = 0;
  uint64_t expect_errors_ = 0;
  uint64_t expect_oks_ = 0;
  uint64_t episode_livelock_ = 0;
};

// Scenarios: waits and hangs around TIMEOUT_CYC, slave ERRORs, resets, the count's saturation,
// masters that keep or retry through ERROR.
bool make_knobs(const std::string& scenario, Knobs& knobs) {
  const uint64_t limit = kTimeout;
  if (scenario == "normal") {
    knobs.max_waits = limit - 1;
    knobs.wait_prob = 0.3;
    knobs.no_timeouts = true;
    knobs.min_ok = 300;
    knobs.cycles = 20000 + 100 * limit;
  } else if (scenario == "waits_above") {
    knobs.max_waits = 2 * limit + 4;
    knobs.wait_prob = 0.2;
    knobs.min_timeouts = 5;
    knobs.min_recoveries = 5;
    knobs.min_blk_errors = 1;
    knobs.min_first_forwards = 1;
  } else if (scenario == "hang_finite") {
    knobs.hang_addrs = 7;
    knobs.hang_waits = {limit - 1, limit, limit + 1, limit + 2, limit + 3, 3 * limit, 10 * limit};
    knobs.min_timeouts = 5;
    knobs.min_recoveries = 5;
    knobs.min_blk_errors = 1;
    knobs.min_first_forwards = 1;
    knobs.min_refused_on_recovery = 1;
    knobs.min_abandoned_writes = 1;
    knobs.cycles = 20000 + 200 * limit;
  } else if (scenario == "hang_forever") {
    knobs.hang_addrs = 1;
    knobs.hang_waits = {kHangForever};
    knobs.reset_when_blocked = true;
    knobs.min_timeouts = 3;
    knobs.min_resets = 3;
    knobs.min_blk_errors = 3;
    knobs.cycles = 20000 + 100 * limit;
  } else if (scenario == "slave_error") {
    knobs.error_addrs = 10;
    knobs.error_waits = {0, 1, limit - 2, limit - 1, limit, limit + 1};
    knobs.max_waits = limit - 1;
    knobs.min_slave_errors = 20;
    knobs.min_direct_to_err2 = 1;
    knobs.min_timeouts = 1;
    knobs.cycles = 20000 + 100 * limit;
  } else if (scenario == "reset") {
    knobs.hang_addrs = 4;
    knobs.hang_waits = {limit + 1, 2 * limit, kHangForever};
    knobs.max_waits = limit + 2;
    knobs.reset_prob = 0.002;
    knobs.reset_when_blocked = true;
    knobs.min_resets = 10;
    knobs.min_timeouts = 2;
    knobs.cycles = 30000 + 100 * limit;
  } else if (scenario == "saturate") {
    knobs.hang_addrs = 24;
    knobs.hang_waits = {limit, limit + 1, limit + 2};
    knobs.max_waits = 2;
    knobs.idle_prob = 0.0;
    knobs.other_prob = 0.0;
    knobs.clear_prob = 0.05;
    knobs.expect_saturated = true;
    knobs.cycles = 400 * (limit + 40);
  } else if (scenario == "random") {
    knobs.hang_addrs = 5;
    knobs.hang_waits = {limit - 1, limit, limit + 1, limit + 2, 4 * limit};
    knobs.error_addrs = 6;
    knobs.error_waits = {0, limit - 2, limit - 1, limit};
    knobs.max_waits = limit + 3;
    knobs.wait_prob = 0.25;
    knobs.reset_prob = 0.0005;
    knobs.min_timeouts = 3;
    knobs.min_recoveries = 3;
    knobs.cycles = 40000 + 100 * limit;
  } else if (scenario == "random_keep") {
    // Random traffic whose master, on an ERROR, cancels, retries at once or keeps its next
    // address phase; fewer IDLE cycles, so that transfers meet the block's ERROR back to back.
    // Hangs of exactly TIMEOUT_CYC end the abandoned phase in TO_ERR1, the one case that lets a
    // kept or retried transfer reach the slave from TO_ERR2.
    knobs.hang_addrs = 10;
    knobs.hang_waits = {limit, limit + 1, limit, limit + 2, limit + 3, limit, 2 * limit, limit + 1,
                        limit, limit + 4};
    knobs.error_addrs = 6;
    knobs.error_waits = {0, limit - 2, limit - 1, limit};
    knobs.max_waits = limit + 3;
    knobs.wait_prob = 0.25;
    knobs.idle_prob = 0.1;
    knobs.cancel_prob = 0.3;
    knobs.retry_prob = 0.5;
    knobs.max_retries = 6;
    knobs.reset_prob = 0.0005;
    knobs.livelock_cycles = (knobs.max_retries + 4) * (2 * limit + 16) + 256;
    knobs.min_timeouts = 5;
    knobs.min_recoveries = 3;
    knobs.min_refused = 1;
    knobs.min_forwarded_to_err2 = 1;
    knobs.min_forwarded_blk_err2 = 1;
    knobs.min_retry_ok = 1;
    knobs.cycles = 40000 + 100 * limit;
  } else if (scenario == "keep_through_error" || scenario == "retry_at_once") {
    // The two directed masters share their episodes; each has its own minimum of its own kind.
    const bool keep = scenario == "keep_through_error";
    knobs.directed = keep ? Directed::kKeep : Directed::kRetry;
    knobs.max_waits = 0;
    knobs.wait_prob = 0.0;
    knobs.other_prob = 0.0;
    knobs.cycles = 1000000;
    knobs.min_ok = 50;
    knobs.min_direct_to_err2 = 1;
    knobs.min_refused_on_recovery = 1;
    knobs.min_forwarded_to_err2 = 1;
    knobs.min_forwarded_blk_err2 = 1;
    if (keep) {
      knobs.min_abandoned_writes = 1;
      knobs.end_states = {TimeoutModel::kToErr1, TimeoutModel::kToErr2, TimeoutModel::kBlocked,
                          TimeoutModel::kBlkErr1, TimeoutModel::kBlkErr2};
    } else {
      knobs.min_retry_ok = 10;
      knobs.end_states = {TimeoutModel::kToErr1, TimeoutModel::kToErr2, TimeoutModel::kBlkErr1,
                          TimeoutModel::kBlkErr2};
    }
  } else {
    return false;
  }
  return true;
}

}  // namespace
}  // namespace zdma_tb

int main(int argc, char** argv) {
  using namespace zdma_tb;
  VerilatedContext context;
  context.commandArgs(argc, argv);
  std::vector<std::string> words;
  for (int index = 1; index < argc; index++)
    if (argv[index][0] != '+') words.push_back(argv[index]);
  if (words.size() != 3) {
    std::printf("arguments: scenario seed name\n");
    return 2;
  }
  Knobs knobs;
  if (!make_knobs(words[0], knobs)) {
    std::printf("unknown scenario %s\n", words[0].c_str());
    return 2;
  }
  Bench bench(words[2], knobs, &context, std::strtoull(words[1].c_str(), nullptr, 0));
  return bench.run();
}
