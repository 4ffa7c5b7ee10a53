// Unit tests of zdma_ahb_timeout: an AHB-Lite master and a second slave on the bus side, the hang
// slave behind the block, the reference model checked against every output in every cycle, and
// the master's read data checked against a shadow of the writes that completed with OKAY.
#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>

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

struct Knobs {
  uint64_t cycles = 20000;
  double wait_prob = 0.3;
  unsigned max_waits = 3;
  double idle_prob = 0.2;
  double busy_prob = 0.05;
  double other_prob = 0.15;
  unsigned other_max_waits = 3;
  double cancel_prob = 0.5;
  double reset_prob = 0.0;
  double clear_prob = 0.02;
  unsigned hang_addrs = 0;
  std::vector<uint64_t> hang_waits;  // wait cycles of the hang addresses, in turn
  unsigned error_addrs = 0;
  std::vector<uint64_t> error_waits;  // wait cycles before the ERROR, in turn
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
  bool saturated = false;
};

// An AHB-Lite master: SINGLE, INCR and INCR4/8 bursts with BUSY and IDLE cycles, to the block
// (HSEL high) or to the other slave. It holds the address phase while HREADY is low, and after
// the first cycle of an ERROR it cancels the rest of the burst or goes on, at random.
class BusMaster {
 public:
  BusMaster(std::mt19937_64& rng, const Knobs& knobs, const SparseMem& background)
      : rng_(rng), knobs_(knobs), background_(background) {}

  void reset() {
    cur_ = TmoBusIn();
    beats_left_ = 0;
    if (dp_valid_ && dp_hsel_ && dp_write_) unknown_.insert(dp_addr_);
    dp_valid_ = false;
  }

  TmoBusIn drive() {
    TmoBusIn out = cur_;
    out.hwdata = (dp_valid_ && dp_write_) ? dp_wdata_ : (rng_() & mask());
    return out;
  }

  // Data phase owner: the other slave answers this cycle.
  bool other_owns() const { return dp_valid_ && !dp_hsel_; }
  bool dp_to_block() const { return dp_valid_ && dp_hsel_; }

  // The bus's response of this cycle; returns an error text on a wrong read.
  std::string observe(bool hready, bool hresp, uint64_t hrdata, Events& events) {
    std::string error;
    const bool first_error = dp_valid_ && !hready && hresp;
    if (dp_valid_ && hready) {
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
            if ((hrdata & mask()) != expect) {
              char text[160];
              std::snprintf(text, sizeof text, "read of 0x%08x returned 0x%llx, expected 0x%llx",
                            dp_addr_, static_cast<unsigned long long>(hrdata & mask()),
                            static_cast<unsigned long long>(expect));
              error = text;
            }
          }
        }
      }
      dp_valid_ = false;
    }
    if (hready && (cur_.htrans & 2u)) {
      dp_valid_ = true;
      dp_hsel_ = cur_.hsel;
      dp_addr_ = cur_.haddr;
      dp_write_ = cur_.hwrite;
      dp_wdata_ = rng_() & mask();
    }
    if (hready) {
      next_phase();
    } else if (first_error && cur_.htrans != kHtransIdle && unit_(rng_) < knobs_.cancel_prob) {
      cur_.htrans = kHtransIdle;
      beats_left_ = 0;
    } else if (cur_.htrans == kHtransIdle && unit_(rng_) < 0.3) {
      new_burst();
    }
    return error;
  }

 private:
  uint64_t mask() const { return kHdataW == 64 ? ~0ULL : 0xffffffffULL; }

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
    const unsigned pool = kPoolWords / (kWordBytes / 4);
    const unsigned first = rng_() % (pool - beats + 1);
    cur_.hsel = to_block;
    cur_.haddr = (to_block ? kBlockBase : kOtherBase) + first * kWordBytes;
    cur_.htrans = kHtransNonseq;
    cur_.hwrite = rng_() & 1;
    cur_.hsize = kWordBytes == 8 ? kHsize64 : kHsize32;
    cur_.hburst = hburst;
    cur_.hprot = kHprotData;
    cur_.hmaster = rng_() % 16;
    beats_left_ = beats - 1;
  }

  std::mt19937_64& rng_;
  const Knobs& knobs_;
  const SparseMem& background_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  TmoBusIn cur_;
  unsigned beats_left_ = 0;
  bool dp_valid_ = false;
  bool dp_hsel_ = false;
  uint32_t dp_addr_ = 0;
  bool dp_write_ = false;
  uint64_t dp_wdata_ = 0;
  std::unordered_map<uint32_t, uint64_t> shadow_;
  std::unordered_set<uint32_t> unknown_;
};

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
        master_(rng_, knobs_, slave_.mem()),
        model_(kTimeout),
        dut_(new Vzdma_ahb_timeout(context, "dut")) {
    slave_.set_wait(knobs.wait_prob, knobs.max_waits);
    const unsigned pool = kPoolWords / (kWordBytes / 4);
    for (unsigned index = 0; index < knobs.hang_addrs; index++) {
      const uint32_t addr = kBlockBase + (rng_() % pool) * kWordBytes;
      slave_.set_hang(addr, knobs.hang_waits[index % knobs.hang_waits.size()]);
    }
    for (unsigned index = 0; index < knobs.error_addrs; index++) {
      const uint32_t addr = kBlockBase + (rng_() % pool) * kWordBytes;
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
    for (cycle_ = 0; cycle_ < knobs_.cycles; cycle_++) {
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
      const TmoSlaveIn slave_out = slave_.drive(in_reset);
      TmoBusIn bus = master_.drive();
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
      bus.hready = master_.other_owns() ? other_ready : dut_->s_hreadyout;
      dut_->s_hready = bus.hready;
      dut_->eval();

      if (!in_reset && checking) {
        const TmoOut expect = model_.outputs(bus, slave_out);
        if (!compare(expect, bus)) return finish(false);
        count_events(expect, slave_out, clear);
      }
      blocked_run = (!in_reset && dut_->blocked) ? blocked_run + 1 : 0;

      // Watchdogs: a data phase of the block longer than TIMEOUT_CYC + 2, and a bus that stops.
      const bool bus_hready = bus.hready;
      if (!in_reset && master_.dp_to_block() && !bus_hready) {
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

      // Clock edge: the models take this cycle's values.
      model_.step(bus, slave_out, clear, !in_reset);
      slave_.observe(cycle_, dut_->m_hsel, dut_->m_haddr, dut_->m_htrans, dut_->m_hwrite,
                     dut_->m_hready, static_cast<uint64_t>(dut_->m_hwdata), in_reset);
      if (in_reset) {
        prev_state_ = TimeoutModel::kPass;
        master_.reset();
        other_waits_ = 0;
        other_dp_ = false;
      } else {
        if (other_dp_ && bus_hready) other_dp_ = false;
        if (other_dp_ && other_waits_ > 0) other_waits_--;
        const std::string read_error = master_.observe(
            bus_hready, dut_->s_hresp, static_cast<uint64_t>(dut_->s_hrdata), events_);
        if (!read_error.empty()) {
          std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_),
                      read_error.c_str());
          return finish(false);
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
    if (expect.address_valid) {
      ok = ok && check("m_haddr", dut_->m_haddr, bus.haddr);
      ok = ok && check("m_hwrite", dut_->m_hwrite, bus.hwrite);
      ok = ok && check("m_hsize", dut_->m_hsize, bus.hsize);
      ok = ok && check("m_hburst", dut_->m_hburst, bus.hburst);
      ok = ok && check("m_hprot", dut_->m_hprot, bus.hprot);
    }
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
    need("first transfers forwarded after a recovery", events_.first_forwards,
         knobs_.min_first_forwards);
    need("transfers refused as the slave recovers", events_.refused_on_recovery,
         knobs_.min_refused_on_recovery);
    need("abandoned writes ended while blocked", events_.abandoned_writes,
         knobs_.min_abandoned_writes);
    if (knobs_.no_timeouts && events_.timeouts != 0) {
      std::printf("expectation: no timeout, %llu seen\n",
                  static_cast<unsigned long long>(events_.timeouts));
      ok = false;
    }
    if (knobs_.expect_saturated && !events_.saturated) {
      std::printf("expectation: timeout_count saturated at 255, not reached\n");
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
  BusMaster master_;
  TimeoutModel model_;
  Vzdma_ahb_timeout* dut_;
  Events events_;
  uint64_t cycle_ = 0;
  unsigned other_waits_ = 0;
  bool other_dp_ = false;
  unsigned prev_state_ = TimeoutModel::kPass;
};

// Scenarios: waits and hangs around TIMEOUT_CYC, slave ERRORs, resets, the count's saturation.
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
