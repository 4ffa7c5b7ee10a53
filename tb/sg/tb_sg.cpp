// Unit tests of zdma_sg with its channel on one arbiter and one master multiplexer: directed and
// random walks, each compared with the walk reference model and checked cycle by cycle against the
// fetcher's specification; each test ends with "PASS <name>" or "FAIL <name>".
#include <verilated.h>

#include <algorithm>
#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <type_traits>
#include <unordered_map>
#include <vector>

#include "../coverage_dump.h"
#include "Vzdma_sg_tb.h"
#include "sg_model.h"

#ifndef TB_HDATA_W
#define TB_HDATA_W 32
#endif
#ifndef TB_BURST_MAX
#define TB_BURST_MAX 16
#endif
#ifndef TB_GATE_DIV
#define TB_GATE_DIV 2
#endif
#ifndef TB_COMPLETED_W
#define TB_COMPLETED_W 16
#endif

namespace zdma_tb {
namespace {

constexpr unsigned kHdataW = TB_HDATA_W;
constexpr unsigned kBurstMax = TB_BURST_MAX;
constexpr unsigned kGateDiv = TB_GATE_DIV;
constexpr unsigned kCompletedW = TB_COMPLETED_W;
constexpr unsigned kWordBytes = kHdataW / 8;
constexpr unsigned kFetchBeats = kHdataW == 64 ? 2 : 4;
constexpr unsigned kFetchHburst = kHdataW == 64 ? kHburstIncr : kHburstIncr4;
constexpr uint64_t kCompletedMax = (1ULL << kCompletedW) - 1;
constexpr uint64_t kWalkBudget = 400000;
// Regions of the address space: descriptors, copy sources, copy destinations.
constexpr uint32_t kDescBase = 0x00100000u;
constexpr uint32_t kSrcBase = 0x01000000u;
constexpr uint32_t kDstBase = 0x02000000u;
// Initial contents of a descriptor's STATUS word and reserved words, to see what is written.
constexpr uint32_t kStatusFill = 0x5a5a5a50u;
constexpr uint32_t kReservedFill = 0xa5a5a5a0u;

class TestFail : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

class Args {
 public:
  Args(int argc, char** argv) {
    for (int arg = 1; arg < argc; arg++) {
      std::string text = argv[arg];
      if (text.size() < 2 || text[0] != '+' || text.rfind("+verilator+", 0) == 0) continue;
      const size_t eq = text.find('=');
      if (eq == std::string::npos)
        values_[text.substr(1)] = "1";
      else
        values_[text.substr(1, eq - 1)] = text.substr(eq + 1);
    }
  }
  std::string get(const std::string& key, const std::string& fallback = "") const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : found->second;
  }
  uint64_t num(const std::string& key, uint64_t fallback) const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : std::strtoull(found->second.c_str(), nullptr, 0);
  }
  double real(const std::string& key, double fallback) const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : std::strtod(found->second.c_str(), nullptr);
  }

 private:
  std::map<std::string, std::string> values_;
};

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// What the monitors saw of one walk, from its accepted start to its ending.
struct JobObs {
  bool handback = true;  // a grant handed back: no beat on the bus
  SgJobKind kind = kSgJobFetch;
  uint32_t desc = 0;
  uint64_t start = 0;  // first and last cycle the fetcher owns the bus
  uint64_t end = 0;
  bool ended = false;
  bool error = false;
  unsigned waits = 0;
  unsigned beats_addr = 0;
  unsigned beats_done = 0;
};

struct BurstObs {
  uint32_t addr = 0;
  unsigned hburst = 0;
  bool write = false;
  unsigned beats = 0;
  bool error = false;
  uint64_t start = 0;
};

struct HandObs {
  uint64_t start = 0;  // s_k
  uint64_t end = 0;    // d_k
  bool ended = false;
  unsigned chan_status = 0;
  bool chan_done = false;
  bool chan_error = false;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t count = 0;
  uint32_t desc_addr = 0;
};

struct WbObs {
  uint32_t desc = 0;
  uint64_t data = 0;
  uint64_t cycle = 0;
};

struct WalkObs {
  uint64_t start = 0;
  uint32_t head = 0;
  bool abort_at_start = false;
  int64_t abort_cycle = -1;
  unsigned abort_state = kSgIdle;
  int64_t stop_cycle = -1;
  std::vector<HandObs> hands;
  std::vector<JobObs> jobs;
  std::vector<BurstObs> bursts;
  std::vector<WbObs> wbs;
  unsigned irqs = 0;
  bool ended = false;
  bool reset_cut = false;
  uint64_t end = 0;
  bool done = false;
  bool error = false;
  unsigned status = 0;
  uint32_t desc_addr = 0;
  uint64_t completed = 0;
  unsigned start_ignored_pulses = 0;
  std::vector<uint64_t> reqs;  // cycles with the fetcher's requester in REQ
};

// One hand-off's figures: R = s_(k+1) - d_k, E = e_(k+1) - s_k, and the waits of its jobs.
struct HandoffLat {
  std::string where;
  uint64_t restart = 0;
  uint64_t prefetch = 0;
  uint64_t copy_cycles = 0;
  unsigned waits = 0;
  unsigned wb_waits = 0;
  bool with_wb = false;
};

struct DescSpec {
  uint32_t count = 4;
  bool irq = false;
  bool set_src = false;
  uint32_t src = 0;
  bool set_dst = false;
  uint32_t dst = 0;
  bool set_next = false;
  uint32_t next = 0;
  int last = -1;  // -1: LAST on the final descriptor only
  uint32_t reserved_ctrl = 0;
  uint32_t src_offset = 0;  // bytes past a 1 KB boundary, rounded down to the word
  uint32_t dst_offset = 0;
};

struct WalkOpts {
  bool abort_at_start = false;
};

struct Chain {
  uint32_t head = 0;
  std::vector<uint32_t> addrs;
  std::vector<SgDesc> descs;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, const Args& args)
      : ctx_(ctx),
        name_(args.get("name", "sg")),
        dut_(ctx, "sg"),
        slave_(kHdataW, args.num("seed", 1)),
        model_(kHdataW, kBurstMax, kCompletedW),
        rng_(args.num("seed", 1) * 7919 + 17) {
    trace_ = args.num("trace", 0) != 0;
    const std::string cg = args.get("cg", "rand");
    cg_mode_ = cg == "low" ? 0 : cg == "high" ? 1 : 2;
    slave_.set_wait(args.real("wait", 0.0), static_cast<unsigned>(args.num("maxwait", 3)));
    slave_.set_cut_allowed([this](unsigned master) {
      return master == 0 ? fetcher_cut_ok_ : chan_cut_ok_;
    });
    desc_next_ = kDescBase + static_cast<uint32_t>(rng_() % 64) * kSgDescBytes;
    src_next_ = kSrcBase;
    dst_next_ = kDstBase;
  }

  AhbSlave& slave() { return slave_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t checks() const { return checks_; }
  Vzdma_sg_tb& dut() { return dut_; }
  unsigned uniform(unsigned below) { return below ? static_cast<unsigned>(rng_() % below) : 0; }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }
  void set_wait(double prob, unsigned max_waits) { slave_.set_wait(prob, max_waits); }

  void expect(bool cond, const std::string& what) {
    checks_++;
    if (!cond) throw TestFail("cycle " + std::to_string(cycle_) + ": " + what);
  }

  // Inputs of the coming cycle; start and abort are pulses, cleared after each cycle.
  bool in_start = false;
  bool in_abort = false;
  bool in_reset = false;
  uint32_t in_head = 0;
  // Set by the monitor for the coming cycle: the fetcher's ERROR response is in its second cycle
  // (its burst_end), or its write-back's data phase is on (its burst_end at a zero-wait slave).
  bool error_end_next = false;
  bool wb_phase_next = false;
  // Called every cycle before the inputs are applied: tests place aborts, starts and resets.
  std::function<void(Bench&)> hook;

  // Registered outputs of the current cycle.
  unsigned state() const { return dut_.sg_state; }
  bool busy() const { return dut_.busy; }

  void power_up() {
    dut_.clk = 0;
    dut_.rst_n = 0;
    dut_.eval();
    in_reset = true;
    for (unsigned index = 0; index < 5; index++) step();
    in_reset = false;
    step();
  }

  void step() {
    if (hook) hook(*this);
    drive_cg();
    dut_.rst_n = !in_reset;
    dut_.start = in_start;
    dut_.__SYM__abort = in_abort;
    dut_.head_addr = in_head;
    const AhbSlaveSignals resp = slave_.drive(in_reset);
    dut_.m_hready = resp.hready;
    dut_.m_hresp = resp.hresp;
    dut_.m_hrdata = static_cast<std::remove_reference_t<decltype(dut_.m_hrdata)>>(resp.hrdata);
    dut_.eval();
    monitor(resp);
    AhbMasterSignals bus;
    bus.haddr = dut_.m_haddr;
    bus.htrans = dut_.m_htrans;
    bus.hburst = dut_.m_hburst;
    bus.hsize = dut_.m_hsize;
    bus.hwrite = dut_.m_hwrite;
    bus.hprot = dut_.m_hprot;
    bus.hwdata = static_cast<uint64_t>(dut_.m_hwdata);
    bus.hmaster = dut_.m_hmaster;
    slave_.observe(cycle_, bus, in_reset);
    if (!slave_.violations().empty()) throw TestFail(slave_.violations().front());
    dut_.clk = 1;
    dut_.eval();
    dut_.clk = 0;
    dut_.eval();
    ctx_->timeInc(1);
    if (ctx_->errorCount() > 0)
      throw TestFail("cycle " + std::to_string(cycle_) + ": a bound checker's assertion failed");
    prev_reset_ = in_reset;
    in_start = false;
    in_abort = false;
    cycle_++;
  }

  void idle(unsigned cycles) {
    for (unsigned index = 0; index < cycles; index++) step();
  }

  void wait_idle() {
    const uint64_t limit = cycle_ + kWalkBudget;
    while (busy() || in_reset) {
      if (cycle_ > limit) throw TestFail("watchdog: busy for " + std::to_string(kWalkBudget));
      step();
    }
  }

  // ---------------------------------------------------------------------------------------
  // Memory set-up: descriptors in their region, sources and destinations in theirs, each walk in
  // fresh areas so that earlier walks leave nothing it reads.
  uint32_t alloc_desc() {
    // Slots one to four descriptors apart.
    const uint32_t addr = desc_next_ + uniform(3) * kSgDescBytes;
    desc_next_ = addr + kSgDescBytes * (1 + uniform(2));
    return addr;
  }
  // An area that starts at a 1 KB boundary, the copy `offset` bytes into it.
  uint32_t alloc_data(uint32_t& next, uint32_t words, uint32_t offset) {
    const uint32_t area = (next + kKbBytes - 1) & ~(kKbBytes - 1);
    const uint32_t addr = area + offset / kWordBytes * kWordBytes;
    next = addr + words * kWordBytes + 0x40;
    return addr;
  }
  uint32_t fresh_src(uint32_t words, uint32_t offset) {
    return alloc_data(src_next_, words, offset);
  }
  uint32_t fresh_dst(uint32_t words, uint32_t offset) {
    return alloc_data(dst_next_, words, offset);
  }

  void write_desc(const SgDesc& desc) {
    SparseMem& mem = slave_.mem();
    sg_write32(mem, desc.addr + kSgOfsSrc, desc.src);
    sg_write32(mem, desc.addr + kSgOfsDst, desc.dst);
    sg_write32(mem, desc.addr + kSgOfsCtrl, desc.ctrl);
    sg_write32(mem, desc.addr + kSgOfsNext, desc.next);
    sg_write32(mem, desc.addr + kSgOfsStatus, kStatusFill | uniform(16));
    for (uint32_t ofs = 0x14; ofs < kSgDescBytes; ofs += 4)
      sg_write32(mem, desc.addr + ofs, kReservedFill | (ofs >> 2));
  }

  // cyclic: the last descriptor is not LAST and points back at the first (a walk only an abort
  // ends).
  Chain build_chain(const std::vector<DescSpec>& specs, bool cyclic = false) {
    Chain chain;
    for (size_t index = 0; index < specs.size(); index++) chain.addrs.push_back(alloc_desc());
    // Pointers forwards and backwards.
    std::shuffle(chain.addrs.begin(), chain.addrs.end(), rng_);
    for (size_t index = 0; index < specs.size(); index++) {
      const DescSpec& spec = specs[index];
      SgDesc desc;
      desc.addr = chain.addrs[index];
      desc.src = spec.set_src ? spec.src : fresh_src(spec.count, spec.src_offset);
      desc.dst = spec.set_dst ? spec.dst : fresh_dst(spec.count, spec.dst_offset);
      const bool last =
          cyclic ? false : spec.last < 0 ? index + 1 == specs.size() : spec.last != 0;
      desc.ctrl = (spec.count & 0xffffu) | (last ? kSgCtrlLast : 0) | (spec.irq ? kSgCtrlIrq : 0) |
                  (spec.reserved_ctrl & 0xfffc0000u);
      if (spec.set_next)
        desc.next = spec.next;
      else if (cyclic && index + 1 == specs.size())
        desc.next = chain.addrs[0];
      else if (index + 1 < specs.size())
        desc.next = chain.addrs[index + 1];
      else
        desc.next = alloc_desc();  // never followed: the last descriptor ends the walk
      write_desc(desc);
      chain.descs.push_back(desc);
    }
    chain.head = chain.addrs.empty() ? alloc_desc() : chain.addrs[0];
    return chain;
  }

  // Mixed counts: every burst shape, 1 KB splits, zero counts, single words.
  DescSpec random_spec(bool allow_zero) {
    DescSpec spec;
    const unsigned pick = uniform(10);
    if (pick == 0 && allow_zero)
      spec.count = 0;
    else if (pick <= 2)
      spec.count = 1 + uniform(4);
    else if (pick <= 5)
      spec.count = 4 * (1 + uniform(8));
    else if (pick <= 7)
      spec.count = 1 + uniform(48);
    else
      spec.count = 60 + uniform(200);
    spec.src_offset = uniform(1024);
    spec.dst_offset = uniform(1024);
    spec.irq = chance(0.3);
    return spec;
  }

  // ---------------------------------------------------------------------------------------
  // A walk: start it, run to its ending (or a reset), compare with the model.
  const WalkObs& run_walk(uint32_t head, const WalkOpts& opts = WalkOpts()) {
    wait_idle();
    pre_.clear();
    in_start = true;
    in_head = head;
    in_abort = opts.abort_at_start;
    step();
    expect(walk_active_, "the start in an idle cycle was accepted");
    const uint64_t limit = cycle_ + kWalkBudget;
    while (walk_active_) {
      if (cycle_ > limit)
        throw TestFail("watchdog: the walk from " + hex(head) + " has not ended after " +
                       std::to_string(kWalkBudget) + " cycles");
      step();
    }
    if (!walk_.reset_cut) finish_walk();
    walks_++;
    return walk_;
  }

  // Counters the tests require.
  unsigned compared() const { return compared_; }
  unsigned aborts_in(unsigned state) const { return aborts_in_[state & 7]; }
  unsigned endings(unsigned status) const { return endings_[status & 15]; }
  unsigned resets_in_walk() const { return resets_in_walk_; }
  const std::vector<HandoffLat>& latencies() const { return lats_; }
  unsigned bursts_of(unsigned hburst) const { return hburst_seen_[hburst & 7]; }
  unsigned kb_splits() const { return kb_splits_; }
  uint64_t completed_saturated() const { return saturated_; }

  // The hand-off and abort bounds, with T the longest tenure of the whole test.
  void check_latencies() {
    const unsigned lat_rg = sg_lat_rg(kGateDiv, longest_tenure_);
    const unsigned lat_ai = sg_lat_ai(kGateDiv, longest_tenure_);
    for (uint64_t cycles : abort_to_idle_)
      expect(cycles <= lat_ai + 2, "busy fell " + std::to_string(cycles) +
                                       " cycles after the abort, above L_AI + 2 = " +
                                       std::to_string(lat_ai + 2));
    for (const HandoffLat& lat : lats_) {
      const uint64_t e_bound =
          sg_prefetch_bound(lat_rg, kFetchBeats, lat.waits, lat.with_wb, lat.wb_waits);
      const uint64_t r_bound = sg_restart_bound(lat_rg, kFetchBeats, lat.waits);
      expect(lat.prefetch <= e_bound, lat.where + ": E = " + std::to_string(lat.prefetch) +
                                          " above its bound " + std::to_string(e_bound));
      expect(lat.restart <= r_bound, lat.where + ": R = " + std::to_string(lat.restart) +
                                         " above its bound " + std::to_string(r_bound));
      if (lat.copy_cycles >= e_bound)
        expect(lat.restart == 1, lat.where + ": the copy lasted at least E, R must be 1");
    }
  }

  std::string latency_summary() const {
    if (lats_.empty()) return "no hand-off";
    uint64_t rmin = ~0ULL, rmax = 0, emax = 0;
    unsigned ones = 0;
    for (const HandoffLat& lat : lats_) {
      rmin = std::min(rmin, lat.restart);
      rmax = std::max(rmax, lat.restart);
      emax = std::max(emax, lat.prefetch);
      ones += lat.restart == 1;
    }
    const unsigned lat_rg = sg_lat_rg(kGateDiv, longest_tenure_);
    return std::to_string(lats_.size()) + " hand-offs, R min " + std::to_string(rmin) + " max " +
           std::to_string(rmax) + " (" + std::to_string(ones) + " at 1), E max " +
           std::to_string(emax) + "; T " + std::to_string(longest_tenure_) + ", L_RG " +
           std::to_string(lat_rg) + ", R bound at W 0 " +
           std::to_string(sg_restart_bound(lat_rg, kFetchBeats, 0));
  }

  void print_summary() const {
    std::printf(
        "%s: %u walks (%u compared), %llu checks, %llu cycles, HDATA_W %u BURST_MAX %u "
        "GATE_DIV %u COMPLETED_W %u\n",
        name_.c_str(), walks_, compared_, static_cast<unsigned long long>(checks_),
        static_cast<unsigned long long>(cycle_), kHdataW, kBurstMax, kGateDiv, kCompletedW);
    std::printf("endings:");
    for (unsigned code = 0; code < 10; code++)
      if (endings_[code]) std::printf(" %s %u", sg_status_name(code), endings_[code]);
    std::printf("\naborts in the start cycle %u; by state:", aborts_at_start_);
    for (unsigned state = 0; state < 8; state++)
      if (aborts_in_[state]) std::printf(" %s %u", sg_state_name(state), aborts_in_[state]);
    std::printf("\nchannel bursts: SINGLE %u INCR %u INCR4 %u INCR8 %u INCR16 %u, 1 KB splits %u\n",
                hburst_seen_[kHburstSingle], hburst_seen_[kHburstIncr],
                hburst_seen_[kHburstIncr4], hburst_seen_[kHburstIncr8],
                hburst_seen_[kHburstIncr16], kb_splits_);
    std::printf("irq pulses %u, ignored starts %u, resets in a walk %u, wait cycles %u\n",
                irq_total_, ignored_total_, resets_in_walk_, wait_total_);
    std::printf("restart latency: %s\n", latency_summary().c_str());
    if (!abort_to_idle_.empty())
      std::printf("abort to idle: %zu aborts, max %llu cycles, bound L_AI + 2 = %u\n",
                  abort_to_idle_.size(),
                  static_cast<unsigned long long>(
                      *std::max_element(abort_to_idle_.begin(), abort_to_idle_.end())),
                  sg_lat_ai(kGateDiv, longest_tenure_) + 2);
  }

 private:
  void drive_cg() {
    if (cg_mode_ == 0) {
      dut_.cg_en = 0;
    } else if (cg_mode_ == 1) {
      dut_.cg_en = 1;
    } else {
      if (cg_hold_ == 0) {
        cg_level_ = !cg_level_;
        cg_hold_ = 1 + uniform(chance(0.5) ? 3 : 24);
      }
      cg_hold_--;
      dut_.cg_en = cg_level_;
    }
  }

  // The memory before the walk: the words it wrote have their old values in pre_.
  uint64_t base_read(uint32_t addr) {
    auto found = pre_.find(addr);
    return found == pre_.end() ? slave_.mem().read(addr) : found->second;
  }
  SgMemRead base_reader() {
    return [this](uint32_t addr) { return base_read(addr); };
  }

  bool irq_flag_of(uint32_t desc) {
    return (sg_read32(base_reader(), kWordBytes, desc + kSgOfsCtrl) & kSgCtrlIrq) != 0;
  }

  void begin_walk() {
    walk_ = WalkObs();
    walk_.start = cycle_;
    walk_.head = in_head;
    walk_.abort_at_start = in_abort;
    walk_active_ = true;
    fetcher_cut_ok_ = false;
    chan_cut_ok_ = false;
  }

  // Cycle checks of the pins against the specification, and the walk's record.
  void monitor(const AhbSlaveSignals& resp) {
    const bool busy_now = dut_.busy;
    const unsigned st = dut_.sg_state;
    const bool own0 = dut_.arb_own & 1u;
    const bool own1 = (dut_.arb_own >> 1) & 1u;
    const unsigned htrans = dut_.m_htrans;
    const uint32_t haddr = dut_.m_haddr;
    const uint64_t completed = dut_.completed;
    if (trace_)
      std::printf(
          "%6llu rst %d st %s busy %d own %u hs %u/%u cs %d cb %d cst %u | %s a %08x b %u w %d "
          "wd %llx | rdy %d resp %d rd %llx | done %d err %d status %u comp %llu irq %d\n",
          static_cast<unsigned long long>(cycle_), in_reset, sg_state_name(st), busy_now,
          static_cast<unsigned>(dut_.arb_own), static_cast<unsigned>(dut_.sg_hs_state),
          static_cast<unsigned>(dut_.chan_hs_state), dut_.chan_start, dut_.chan_busy,
          static_cast<unsigned>(dut_.chan_status),
          htrans == 0 ? "IDLE  " : htrans == 2 ? "NONSEQ" : htrans == 3 ? "SEQ   " : "BUSY  ",
          haddr, static_cast<unsigned>(dut_.m_hburst), dut_.m_hwrite,
          static_cast<unsigned long long>(dut_.m_hwdata), resp.hready, resp.hresp,
          static_cast<unsigned long long>(resp.hrdata), dut_.done, dut_.error,
          static_cast<unsigned>(dut_.status), static_cast<unsigned long long>(completed),
          dut_.irq);

    if (prev_reset_) {
      expect(st == kSgIdle, "IDLE the cycle after a reset cycle");
      expect(!busy_now && !dut_.done && !dut_.error && dut_.status == kSgStNone,
             "busy, done, error and status cleared by reset");
      expect(!dut_.start_ignored && !dut_.irq && completed == 0,
             "start_ignored, irq and completed cleared by reset");
      expect(htrans == kHtransIdle, "HTRANS IDLE the cycle after a reset cycle");
      expect(!dut_.chan_busy, "the channel idle after reset");
      exp_completed_ = 0;
      exp_irq_ = false;
      exp_start_ignored_ = false;
      exp_state_valid_ = false;
      dp_valid_ = false;
      prev_valid_ = false;
      own_run_[0] = own_run_[1] = 0;
      fetcher_job_open_ = false;
      chan_burst_open_ = false;
    }
    if (in_reset) {
      if (walk_active_) {
        walk_.reset_cut = true;
        walk_active_ = false;
        resets_in_walk_++;
      }
      prev_busy_ = false;
      prev_levels_valid_ = false;
      return;
    }

    // Expectations set in the previous cycle.
    if (prev_valid_) {
      expect(completed == exp_completed_, "completed is " + std::to_string(completed) +
                                              ", expected " + std::to_string(exp_completed_));
      expect(dut_.irq == exp_irq_, std::string("irq ") + (dut_.irq ? "high" : "low") +
                                       ", expected " + (exp_irq_ ? "a pulse" : "low"));
      expect(dut_.start_ignored == exp_start_ignored_, "start_ignored level");
      if (exp_state_valid_)
        expect(st == exp_state_,
               std::string("walk state ") + sg_state_name(st) + ", expected " +
                   sg_state_name(exp_state_));
    }
    exp_state_valid_ = false;
    exp_irq_ = false;
    expect(busy_now == (st != kSgIdle), "busy high exactly when the walk state is not IDLE");
    if (busy_now) {
      expect(!dut_.done && !dut_.error && dut_.status == kSgStNone,
             "done, error low and status NONE while a walk runs");
    } else if (prev_levels_valid_ && !prev_busy_) {
      expect(dut_.done == prev_done_ && dut_.error == prev_error_ && dut_.status == prev_status_,
             "done, error and status hold until the next accepted start");
    }
    if (!busy_now) {
      expect(!(dut_.done && dut_.error), "done and error never together");
      if (dut_.done) expect(dut_.status == kSgStOk || dut_.status == kSgStAborted, "done's code");
      if (dut_.error)
        expect(sg_status_is_error(dut_.status), "error's code is an error code");
      if (!dut_.done && !dut_.error) expect(dut_.status == kSgStNone, "no ending, no code");
    }

    // The ending: busy falls.
    if (walk_active_ && prev_busy_ && !busy_now) {
      expect(dut_.done != dut_.error, "exactly one of done and error at the ending");
      walk_.ended = true;
      walk_.end = cycle_;
      walk_.done = dut_.done;
      walk_.error = dut_.error;
      walk_.status = dut_.status;
      walk_.desc_addr = dut_.desc_addr;
      walk_.completed = completed;
      walk_active_ = false;
      endings_[walk_.status & 15]++;
    }

    // Starts: an accepted start, or one while busy.
    if (in_start && !busy_now) {
      begin_walk();
      exp_completed_ = 0;
      exp_start_ignored_ = false;
      exp_state_ = kSgCheck;
      exp_state_valid_ = true;
      check_cycle_ = cycle_ + 1;
    } else if (in_start && busy_now) {
      exp_start_ignored_ = true;
      ignored_total_++;
      if (walk_active_) walk_.start_ignored_pulses++;
    }
    if (walk_active_ && cycle_ == check_cycle_) {
      expect(st == kSgCheck, "CHECK the cycle after an accepted start");
      expect(dut_.desc_addr == walk_.head, "desc_addr is head_addr from the CHECK cycle");
    }

    // desc_addr: head_addr from the CHECK cycle, Dk's address from s_k, while the walk runs.
    if (walk_active_ && busy_now && cycle_ > walk_.start) {
      const uint32_t want = walk_.hands.empty() ? walk_.head : walk_.hands.back().desc_addr;
      if (!dut_.chan_start)
        expect(dut_.desc_addr == want, "desc_addr " + hex(dut_.desc_addr) +
                                           " while the walk runs, expected " + hex(want));
    }

    // Aborts while busy: the first one of the walk, and the state it came in.
    if (walk_active_ && in_abort && busy_now) {
      if (walk_.abort_cycle < 0) {
        walk_.abort_cycle = static_cast<int64_t>(cycle_);
        walk_.abort_state = st;
        aborts_in_[st]++;
      }
      // CHECK ends in IDLE (DESC_MISALIGNED first, else ABORTED); FETCH to LAST go to STOP.
      if (st == kSgCheck || (st >= kSgFetch && st <= kSgLast)) {
        exp_state_ = st == kSgCheck ? kSgIdle : kSgStop;
        exp_state_valid_ = true;
      }
      fetcher_cut_ok_ = true;
      chan_cut_ok_ = true;
    }
    if (!busy_now && in_abort && !in_start) aborts_in_[kSgIdle]++;
    if (!busy_now && in_abort && in_start) aborts_at_start_++;

    // STOP: the channel aborted in every cycle; IDLE once the channel and the requester are idle.
    if (st == kSgStop) {
      expect(dut_.chan_abort, "chan_abort high in every STOP cycle");
      if (walk_active_ && walk_.stop_cycle < 0) walk_.stop_cycle = static_cast<int64_t>(cycle_);
      if (!exp_state_valid_) {
        exp_state_ =
            (!dut_.chan_busy && dut_.sg_hs_state == ZDMA_HS_IDLE_CODE) ? kSgIdle : kSgStop;
        exp_state_valid_ = true;
      }
      fetcher_cut_ok_ = true;
      chan_cut_ok_ = true;
    }

    // The channel's pins: hand-offs and endings.
    if (dut_.chan_start) {
      expect(walk_active_, "chan_start only during a walk");
      expect(st == kSgStart, "chan_start only in START");
      expect(!dut_.chan_busy, "chan_start only with the channel idle");
      expect(!own0 && dut_.sg_hs_state == ZDMA_HS_IDLE_CODE,
             "the fetcher's bus side idle at every start");
      if (walk_active_) {
        expect(walk_.abort_cycle < 0 || static_cast<int64_t>(cycle_) <= walk_.abort_cycle,
               "no chan_start after the abort");
        HandObs hand;
        hand.start = cycle_;
        hand.src = dut_.chan_src_addr;
        hand.dst = dut_.chan_dst_addr;
        hand.count = dut_.chan_word_count;
        hand.desc_addr = dut_.desc_addr;
        walk_.hands.push_back(hand);
      }
    } else if (walk_active_ && !walk_.hands.empty() && !walk_.hands.back().ended &&
               cycle_ > walk_.hands.back().start && !dut_.chan_busy) {
      HandObs& hand = walk_.hands.back();
      hand.ended = true;
      hand.end = cycle_;
      hand.chan_status = dut_.chan_status;
      hand.chan_done = dut_.chan_done;
      hand.chan_error = dut_.chan_error;
    }

    // The fetcher's requests: none after an abort, none in STOP.
    if (dut_.sg_hs_state == ZDMA_HS_REQ_CODE) {
      expect(walk_active_, "the fetcher requests only during a walk");
      expect(st != kSgStop, "no request of the fetcher in STOP");
      if (walk_active_) {
        expect(walk_.abort_cycle < 0 || static_cast<int64_t>(cycle_) <= walk_.abort_cycle,
               "no request of the fetcher after the abort");
        walk_.reqs.push_back(cycle_);
      }
    }

    // Tenures: own runs for T, the fetcher's jobs and the channel's bursts.
    const bool owns[2] = {own0, own1};
    for (unsigned req = 0; req < 2; req++) {
      if (owns[req]) {
        own_run_[req]++;
        longest_tenure_ = std::max(longest_tenure_, own_run_[req]);
      } else {
        own_run_[req] = 0;
      }
    }
    const bool held = prev_bus_valid_ && prev_htrans_ != kHtransIdle && !prev_hready_;
    const bool new_phase = htrans != kHtransIdle && !held;
    if (!own0 && fetcher_job_open_) {
      JobObs& job = walk_.jobs.back();
      job.ended = true;
      job.end = cycle_ - 1;
      fetcher_job_open_ = false;
    }
    if (own0 && !fetcher_job_open_) {
      expect(walk_active_, "the fetcher owns the bus only during a walk");
      JobObs job;
      job.start = cycle_;
      walk_.jobs.push_back(job);
      fetcher_job_open_ = true;
    }
    if (own0) {
      JobObs& job = walk_.jobs.back();
      expect(dut_.sg_hprot == kHprotData, "the fetcher's HPROT is ZDMA_HPROT_DATA");
      if (!resp.hready) {
        job.waits++;
        wait_total_++;
      }
      if (new_phase) {
        if (walk_.abort_cycle >= 0)
          expect(static_cast<int64_t>(cycle_) <= walk_.abort_cycle,
                 "no new address phase of the fetcher after the abort");
        if (walk_.stop_cycle >= 0)
          expect(static_cast<int64_t>(cycle_) < walk_.stop_cycle,
                 "no new address phase of the fetcher in STOP");
        if (htrans == kHtransNonseq) {
          expect(job.handback, "one burst per tenure of the fetcher");
          job.handback = false;
          job.kind = dut_.m_hwrite ? kSgJobWriteBack : kSgJobFetch;
          job.desc = dut_.m_hwrite ? haddr - kSgOfsStatus : haddr;
          if (job.kind == kSgJobFetch) {
            expect(sg_aligned(haddr), "a fetch starts at a descriptor, multiple of 32");
            expect(dut_.m_hburst == kFetchHburst, "a fetch is INCR4 at 32 bits, INCR at 64");
          } else {
            expect(haddr % kSgDescBytes == kSgOfsStatus, "a write-back is at desc+0x10");
            expect(dut_.m_hburst == kHburstSingle, "a write-back is SINGLE");
          }
        } else {
          expect(htrans == kHtransSeq && !job.handback, "SEQ only inside the fetcher's burst");
          expect(job.kind == kSgJobFetch, "a write-back has one beat");
          expect(haddr == job.desc + job.beats_addr * kWordBytes, "fetch beats increment");
        }
        job.beats_addr++;
        expect(job.beats_addr <= (job.kind == kSgJobFetch ? kFetchBeats : 1u),
               "the fetcher's burst has its beats and no more");
      }
    }
    if (!own1) chan_burst_open_ = false;
    if (own1 && new_phase) {
      if (htrans == kHtransNonseq) {
        BurstObs burst;
        burst.addr = haddr;
        burst.hburst = dut_.m_hburst;
        burst.write = dut_.m_hwrite;
        burst.start = cycle_;
        if (walk_active_) walk_.bursts.push_back(burst);
        chan_burst_open_ = walk_active_;
        hburst_seen_[burst.hburst & 7]++;
        // A chunk shorter than BURST_MAX and than what is left ends at a 1 KB boundary.
      }
      if (chan_burst_open_) walk_.bursts.back().beats++;
    }

    // Data phases: the fetcher's beats, its STATUS words, the channel's ERROR beats; the old value
    // of every word a walk writes.
    if (dp_valid_ && resp.hready && dp_write_ && !resp.hresp) {
      expect(walk_active_, "a write only during a walk");
      if (!pre_.count(dp_addr_)) pre_[dp_addr_] = slave_.mem().read(dp_addr_);
    }
    if (dp_valid_ && resp.hready) {
      if (dp_owner_ == 0 && walk_active_ && !walk_.jobs.empty()) {
        JobObs& job = walk_.jobs.back();
        if (resp.hresp) {
          job.error = true;
        } else {
          job.beats_done++;
          if (dp_write_) {
            const uint64_t data = static_cast<uint64_t>(dut_.m_hwdata);
            walk_.wbs.push_back({dp_addr_ - kSgOfsStatus, data, cycle_});
            if (exp_completed_ == kCompletedMax) saturated_++;
            exp_completed_ = std::min<uint64_t>(exp_completed_ + 1, kCompletedMax);
            exp_irq_ = irq_flag_of(dp_addr_ - kSgOfsStatus);
          }
        }
      } else if (dp_owner_ == 1 && resp.hresp && chan_burst_open_ && !walk_.bursts.empty()) {
        walk_.bursts.back().error = true;
      }
      dp_valid_ = false;
    }
    if (htrans != kHtransIdle && resp.hready) {
      dp_valid_ = true;
      dp_owner_ = own0 ? 0 : 1;
      dp_addr_ = haddr;
      dp_write_ = dut_.m_hwrite;
    }
    if (dut_.irq) {
      irq_total_++;
      if (walk_active_ || walk_.ended) walk_.irqs++;
    }

    // For the race tests: this cycle's response tells what the next cycle is for the fetcher.
    error_end_next = own0 && resp.hresp && !resp.hready;
    wb_phase_next = own0 && new_phase && dut_.m_hwrite && resp.hready;
    prev_bus_valid_ = true;
    prev_htrans_ = htrans;
    prev_hready_ = resp.hready;
    prev_busy_ = busy_now;
    prev_done_ = dut_.done;
    prev_error_ = dut_.error;
    prev_status_ = dut_.status;
    prev_levels_valid_ = true;
    prev_valid_ = true;
  }

  static constexpr unsigned ZDMA_HS_IDLE_CODE = 0;
  static constexpr unsigned ZDMA_HS_REQ_CODE = 1;

  // ---------------------------------------------------------------------------------------
  // The comparison of a finished walk with the model.
  void compare_memory(const SgWalk& pred) {
    unsigned wrong = 0;
    std::string first;
    auto check_word = [&](uint32_t addr) {
      const uint64_t value = slave_.mem().read(addr);
      auto in_image = pred.image.find(addr);
      const uint64_t expected = in_image != pred.image.end() ? in_image->second : base_read(addr);
      auto in_maybe = pred.maybe.find(addr);
      const bool ok =
          value == expected || (in_maybe != pred.maybe.end() && value == in_maybe->second);
      if (!ok) {
        if (!wrong)
          first = "word " + hex(addr) + " is " + hex(value) + ", expected " + hex(expected);
        wrong++;
      }
    };
    // Every word the walk wrote on the bus, and every word the model says it writes.
    for (const auto& word : pre_) check_word(word.first);
    for (const auto& word : pred.image) check_word(word.first);
    for (const auto& word : pred.maybe) check_word(word.first);
    expect(wrong == 0, "memory after the walk: " + std::to_string(wrong) + " words differ; " +
                           first);
  }

  void compare_hand(size_t index, const HandObs& hand, const SgDesc& desc) {
    const std::string where = "hand-off " + std::to_string(index);
    expect(hand.desc_addr == desc.addr, where + ": desc_addr " + hex(hand.desc_addr) +
                                            " at s_k, expected " + hex(desc.addr));
    expect(hand.src == desc.src && hand.dst == desc.dst && hand.count == desc.count(),
           where + ": the channel's command is the descriptor's SRC, DST, COUNT");
  }

  void compare_bursts(const SgWalk& pred, size_t handed, bool last_cut) {
    // Channel tenures between s_k and d_k belong to Dk.
    size_t at = 0;
    for (size_t index = 0; index < handed; index++) {
      const HandObs& hand = walk_.hands[index];
      const std::vector<SgBurst>& want = pred.handed[index].bursts;
      std::vector<const BurstObs*> seen;
      for (; at < walk_.bursts.size(); at++) {
        const BurstObs& burst = walk_.bursts[at];
        if (burst.start < hand.start) continue;
        if (hand.ended && burst.start > hand.end) break;
        seen.push_back(&burst);
      }
      const bool cut = last_cut && index + 1 == handed;
      const std::string where = "descriptor " + std::to_string(index) + " at " +
                                hex(pred.handed[index].desc.addr);
      if (cut)
        expect(seen.size() <= want.size(), where + ": no more channel tenures than its copy");
      else
        expect(seen.size() == want.size(), where + ": " + std::to_string(seen.size()) +
                                               " channel tenures, expected " +
                                               std::to_string(want.size()));
      for (size_t burst = 0; burst < seen.size() && burst < want.size(); burst++) {
        const BurstObs& got = *seen[burst];
        const SgBurst& exp = want[burst];
        expect(got.addr == exp.addr && got.write == exp.write && got.hburst == exp.hburst,
               where + ": tenure " + std::to_string(burst) + " at " + hex(got.addr) + " " +
                   hburst_name(got.hburst) + (got.write ? " write" : " read") + ", expected " +
                   hex(exp.addr) + " " + hburst_name(exp.hburst) +
                   (exp.write ? " write" : " read"));
        const bool whole = !(cut && burst + 1 == seen.size()) && !exp.error;
        if (whole) expect(got.beats == exp.beats, where + ": beats of tenure " +
                                                      std::to_string(burst));
        if (!cut) expect(got.error == exp.error, where + ": ERROR in tenure " +
                                                     std::to_string(burst));
      }
      if (!cut) kb_splits_ += kb_splits_of(pred.handed[index].desc);
    }
  }

  // Chunks the 1 KB rule makes shorter than min(words left, BURST_MAX).
  static unsigned kb_splits_of(const SgDesc& desc) {
    if (validate_start(desc.src, desc.dst, desc.count(), false, kWordBytes) != kStNone) return 0;
    unsigned splits = 0;
    uint64_t left = desc.count();
    for (const Chunk& chunk : chunk_plan(desc.src, desc.dst, desc.count(), kWordBytes, kBurstMax)) {
      if (chunk.beats < std::min<uint64_t>(left, kBurstMax)) splits++;
      left -= chunk.beats;
    }
    return splits;
  }

  std::vector<const JobObs*> real_jobs() const {
    std::vector<const JobObs*> jobs;
    for (const JobObs& job : walk_.jobs)
      if (!job.handback) jobs.push_back(&job);
    return jobs;
  }

  void compare_jobs(const SgWalk& pred, bool prefix) {
    std::vector<const JobObs*> jobs = real_jobs();
    std::string seen_text, want_text;
    for (const JobObs* job : jobs)
      seen_text += " " + sg_job_text({job->kind, job->desc, job->error});
    for (const SgJob& job : pred.jobs) want_text += " " + sg_job_text(job);
    const std::string both = "; seen" + seen_text + "; expected" + want_text;
    if (prefix)
      expect(jobs.size() <= pred.jobs.size(), "more jobs than the walk has" + both);
    else
      expect(jobs.size() == pred.jobs.size(), "the fetcher's jobs" + both);
    for (size_t index = 0; index < jobs.size() && index < pred.jobs.size(); index++) {
      const JobObs& got = *jobs[index];
      const SgJob& want = pred.jobs[index];
      expect(got.kind == want.kind && got.desc == want.desc,
             "job " + std::to_string(index) + " in queue order" + both);
      const bool cut = prefix && index + 1 == jobs.size();
      if (!cut) {
        expect(got.error == want.error, "job " + std::to_string(index) + " ERROR" + both);
        if (!got.error)
          expect(got.beats_done == (got.kind == kSgJobFetch ? kFetchBeats : 1u),
                 "job " + std::to_string(index) + " completes all its beats");
      }
    }
    for (const JobObs& job : walk_.jobs)
      if (job.handback)
        expect(walk_.abort_cycle >= 0 || walk_.stop_cycle >= 0,
               "a grant handed back only after an abort or a stop");
  }

  void compare_writebacks(const SgWalk& pred, size_t count) {
    for (size_t index = 0; index < count; index++) {
      const WbObs& got = walk_.wbs[index];
      const SgWriteBack& want = pred.writebacks[index];
      expect(got.desc == want.desc && got.data == want.status,
             "STATUS write " + std::to_string(index) + ": " + hex(got.data) + " at " +
                 hex(got.desc) + ", expected " + hex(want.status) + " at " + hex(want.desc));
    }
  }

  // s_(k+1) = max(d_k, e_(k+1)) + 1 exactly; E and R kept for the bounds.
  void check_handoffs() {
    const std::vector<const JobObs*> jobs = real_jobs();
    for (size_t index = 0; index + 1 < walk_.hands.size(); index++) {
      const HandObs& cur = walk_.hands[index];
      const HandObs& nxt = walk_.hands[index + 1];
      const std::string where = name_ + " walk " + std::to_string(walks_) + " hand-off " +
                                std::to_string(index) + "->" + std::to_string(index + 1);
      expect(cur.ended && cur.end < nxt.start, where + ": D_k ended before D_(k+1) started");
      expect(cur.chan_status == kStOk || cur.chan_status == kStZero,
             where + ": a hand-off follows only OK or ZERO");
      const JobObs* fetch = nullptr;
      unsigned waits = 0, wb_waits = 0;
      bool with_wb = false;
      for (const JobObs* job : jobs) {
        if (job->start <= cur.start || job->start >= nxt.start) continue;
        expect(job->ended && job->end < nxt.start, where + ": the jobs of s_k end before s_(k+1)");
        waits += job->waits;
        if (job->kind == kSgJobFetch)
          fetch = job;
        else {
          with_wb = true;
          wb_waits += job->waits;
        }
      }
      expect(fetch != nullptr, where + ": the prefetch ran between the two starts");
      const uint64_t e_next = fetch->end;
      const uint64_t s_expect = std::max(cur.end, e_next) + 1;
      expect(nxt.start == s_expect, where + ": s_(k+1) = " + std::to_string(nxt.start) +
                                        ", expected max(d_k " + std::to_string(cur.end) +
                                        ", e_(k+1) " + std::to_string(e_next) + ") + 1");
      HandoffLat lat;
      lat.where = where;
      lat.restart = nxt.start - cur.end;
      lat.prefetch = e_next - cur.start;
      lat.copy_cycles = cur.end - cur.start;
      lat.waits = waits;
      lat.wb_waits = wb_waits;
      lat.with_wb = with_wb;
      expect(with_wb == (index >= 1),
             where + ": WB(k-1) among the jobs of s_k exactly when k >= 1");
      lats_.push_back(lat);
    }
  }

  void check_ending_time(const SgWalk& pred) {
    const std::vector<const JobObs*> jobs = real_jobs();
    const uint64_t f = walk_.end;
    if (pred.jobs.empty()) {
      // CHECK endings: misaligned head or abort, start+2, no bus traffic.
      expect(f == walk_.start + 2, "a CHECK ending is posted at start+2");
      expect(walk_.jobs.empty() && walk_.bursts.empty(), "no bus traffic for a CHECK ending");
      return;
    }
    if (jobs.empty()) return;
    const uint64_t e_last = jobs.back()->end;
    if (pred.handed.empty()) {
      expect(f == e_last + 1, "FETCH_ERROR of D0 posted the cycle after F(0)'s burst_end");
      return;
    }
    const SgJob& last_job = pred.jobs.back();
    const bool last_wb = last_job.kind == kSgJobWriteBack &&
                         last_job.desc == pred.handed.back().desc.addr;
    if (last_wb) {
      expect(f == e_last + 1, "the ending after LAST is posted the cycle after WB(k) ends");
      return;
    }
    if (pred.status == kSgStWbError) return;  // through STOP, checked every cycle
    // A channel rejection or copy error: the cycle after max(d_k, the last job's burst_end).
    const HandObs& hand = walk_.hands.back();
    uint64_t e_jobs = 0;
    for (const JobObs* job : jobs)
      if (job->start > hand.start) e_jobs = std::max(e_jobs, job->end);
    const uint64_t expected = std::max(hand.end, e_jobs) + 1;
    expect(f == expected, "a channel-error ending at " + std::to_string(f) + ", expected " +
                              std::to_string(expected) + " (max(d_k, last job's end) + 1)");
  }

  // Request timing: F(0) in REQ at start+3; the first job of s_k at s_k+1, the second two cycles
  // after the first one's burst_end; the final WB(k) two cycles after max(d_k, the last job's end).
  void check_requests(const SgWalk& pred) {
    const std::vector<const JobObs*> jobs = real_jobs();
    std::vector<uint64_t> want;
    if (pred.jobs.empty()) {
      expect(walk_.reqs.empty(), "no request for a CHECK ending");
      return;
    }
    want.push_back(walk_.start + 3);
    size_t at = jobs.empty() ? 0 : 1;
    for (size_t index = 0; index < walk_.hands.size(); index++) {
      const HandObs& hand = walk_.hands[index];
      const uint64_t next_start =
          index + 1 < walk_.hands.size() ? walk_.hands[index + 1].start : ~0ULL;
      std::vector<const JobObs*> of_start;
      for (; at < jobs.size() && jobs[at]->start < next_start; at++) {
        if (jobs[at]->start <= hand.start) continue;
        of_start.push_back(jobs[at]);
      }
      const bool final_wb = index + 1 == walk_.hands.size() && !of_start.empty() &&
                            of_start.back()->kind == kSgJobWriteBack &&
                            of_start.back()->desc == hand.desc_addr;
      std::vector<const JobObs*> queued = of_start;
      if (final_wb) queued.pop_back();
      for (size_t job = 0; job < queued.size(); job++)
        want.push_back(job == 0 ? hand.start + 1 : queued[job - 1]->end + 2);
      if (final_wb) {
        const uint64_t e_last = queued.empty() ? 0 : queued.back()->end;
        want.push_back(std::max(hand.end, e_last) + 2);
      }
    }
    std::string seen_text, want_text;
    for (uint64_t cycle : walk_.reqs) seen_text += " " + std::to_string(cycle);
    for (uint64_t cycle : want) want_text += " " + std::to_string(cycle);
    expect(walk_.reqs == want, "the fetcher's request cycles:" + seen_text + "; expected" +
                                   want_text);
  }

  void finish_walk() {
    expect(walk_.ended, "the walk ended");
    compared_++;
    auto is_error = [this](uint32_t addr, bool write) { return slave_.is_error_addr(addr, write); };
    const bool check_abort =
        walk_.abort_at_start ||
        (walk_.abort_cycle >= 0 && static_cast<uint64_t>(walk_.abort_cycle) == walk_.start + 1);
    const SgWalk full = model_.walk(base_reader(), is_error, walk_.head, check_abort);
    if (walk_.abort_cycle >= 0 && !check_abort)
      abort_to_idle_.push_back(walk_.end - static_cast<uint64_t>(walk_.abort_cycle));
    expect(full.valid, "the model can predict this walk: " + full.note);
    if (full.capped)
      expect(walk_.abort_cycle >= 0, "a walk longer than the model follows ends only by an abort");
    check_handoffs();
    for (size_t index = 0; index < walk_.hands.size() && index < full.handed.size(); index++)
      compare_hand(index, walk_.hands[index], full.handed[index].desc);
    const bool stopped_by_abort =
        !check_abort && walk_.abort_cycle >= 0 &&
        !(walk_.stop_cycle >= 0 && walk_.stop_cycle <= walk_.abort_cycle);
    if (!stopped_by_abort) {
      // The whole walk is cycle-independent: everything as the model says.
      expect(walk_.done == full.done && walk_.error == full.error && walk_.status == full.status,
             std::string("ending ") + sg_status_name(walk_.status) + ", expected " +
                 sg_status_name(full.status));
      expect(walk_.desc_addr == full.desc_addr,
             "desc_addr at the ending " + hex(walk_.desc_addr) + ", expected " +
                 hex(full.desc_addr));
      expect(walk_.completed == full.completed, "completed " + std::to_string(walk_.completed) +
                                                    ", expected " +
                                                    std::to_string(full.completed));
      expect(walk_.irqs == full.irq_pulses, "irq pulses " + std::to_string(walk_.irqs) +
                                                ", expected " + std::to_string(full.irq_pulses));
      expect(walk_.hands.size() == full.handed.size(),
             "descriptors handed over: " + std::to_string(walk_.hands.size()) + ", expected " +
                 std::to_string(full.handed.size()));
      const bool wb_cut = full.status == kSgStWbError && !full.handed.empty() &&
                          full.writebacks.size() < full.handed.size() &&
                          full.jobs.back().desc != full.handed.back().desc.addr;
      for (size_t index = 0; index < walk_.hands.size(); index++) {
        if (wb_cut && index + 1 == walk_.hands.size()) continue;
        expect(walk_.hands[index].chan_status == full.handed[index].chan_status,
               "descriptor " + std::to_string(index) + ": the channel ended " +
                   status_name(walk_.hands[index].chan_status) + ", expected " +
                   status_name(full.handed[index].chan_status));
      }
      compare_bursts(full, walk_.hands.size(), wb_cut);
      compare_jobs(full, false);
      expect(walk_.wbs.size() == full.writebacks.size(),
             "STATUS words written: " + std::to_string(walk_.wbs.size()) + ", expected " +
                 std::to_string(full.writebacks.size()));
      compare_writebacks(full, walk_.wbs.size());
      compare_memory(full);
      check_ending_time(full);
      check_requests(full);
      return;
    }
    // Stopped by an abort at a cycle of its own: the specification's invariants and the model's
    // walk cut at what was handed over and written back.
    const size_t handed = walk_.hands.size();
    const size_t written = walk_.wbs.size();
    expect(handed <= full.handed.size(), "no more hand-offs than the walk has");
    expect(written <= handed && written + 2 >= handed,
           "STATUS words written " + std::to_string(written) + " for " + std::to_string(handed) +
               " descriptors handed over (the jobs of the last start may be cut)");
    expect(written <= full.writebacks.size(), "no more STATUS words than the walk writes");
    compare_writebacks(full, std::min(written, full.writebacks.size()));
    compare_jobs(full, true);
    compare_bursts(full, std::min(handed, full.handed.size()), true);
    const SgWalk cut =
        model_.stopped(full, static_cast<unsigned>(handed), static_cast<unsigned>(written));
    expect(walk_.done && !walk_.error && walk_.status == kSgStAborted,
           std::string("an abort while busy ends done ABORTED, got ") +
               sg_status_name(walk_.status));
    expect(walk_.desc_addr == cut.desc_addr, "desc_addr after an abort " + hex(walk_.desc_addr) +
                                                 ", expected the last handed over " +
                                                 hex(cut.desc_addr));
    expect(walk_.completed == cut.completed,
           "completed " + std::to_string(walk_.completed) + " equals the STATUS words written (" +
               std::to_string(cut.completed) + ")");
    expect(walk_.irqs == cut.irq_pulses, "irq pulses of the written-back flagged descriptors");
    compare_memory(cut);
    expect(walk_.stop_cycle == walk_.abort_cycle + 1, "STOP the cycle after the abort");
    if (walk_.abort_state != kSgLast)
      expect(handed == 0 || written + 1 <= handed,
             "the descriptor in the channel is not written back after an abort");
  }

  VerilatedContext* ctx_;
  std::string name_;
  Vzdma_sg_tb dut_;
  AhbSlave slave_;
  SgModel model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  int cg_mode_ = 2;
  bool trace_ = false;
  bool cg_level_ = false;
  unsigned cg_hold_ = 0;
  bool fetcher_cut_ok_ = false;
  bool chan_cut_ok_ = false;

  uint32_t desc_next_ = kDescBase;
  uint32_t src_next_ = kSrcBase;
  uint32_t dst_next_ = kDstBase;

  std::unordered_map<uint32_t, uint64_t> pre_;
  WalkObs walk_;
  bool walk_active_ = false;
  uint64_t check_cycle_ = ~0ULL;

  bool prev_reset_ = false;
  bool prev_valid_ = false;
  bool prev_busy_ = false;
  bool prev_done_ = false;
  bool prev_error_ = false;
  unsigned prev_status_ = 0;
  bool prev_levels_valid_ = false;
  uint64_t exp_completed_ = 0;
  bool exp_irq_ = false;
  bool exp_start_ignored_ = false;
  unsigned exp_state_ = kSgIdle;
  bool exp_state_valid_ = false;

  bool prev_bus_valid_ = false;
  unsigned prev_htrans_ = 0;
  bool prev_hready_ = true;
  bool dp_valid_ = false;
  unsigned dp_owner_ = 0;
  uint32_t dp_addr_ = 0;
  bool dp_write_ = false;
  unsigned own_run_[2] = {0, 0};
  bool fetcher_job_open_ = false;
  bool chan_burst_open_ = false;

  unsigned walks_ = 0;
  unsigned compared_ = 0;
  unsigned aborts_in_[8] = {};
  unsigned aborts_at_start_ = 0;
  unsigned endings_[16] = {};
  unsigned irq_total_ = 0;
  unsigned ignored_total_ = 0;
  unsigned resets_in_walk_ = 0;
  unsigned hburst_seen_[8] = {};
  unsigned kb_splits_ = 0;
  uint64_t saturated_ = 0;
  unsigned longest_tenure_ = 0;
  unsigned wait_total_ = 0;
  std::vector<HandoffLat> lats_;
  std::vector<uint64_t> abort_to_idle_;
};

// ---------------------------------------------------------------------------------------------
// Tests. Each runs walks through run_walk, which compares every one with the model.

using TestFn = void (*)(Bench&, const Args&);

std::vector<DescSpec> random_specs(Bench& bench, unsigned count, bool allow_zero) {
  std::vector<DescSpec> specs;
  for (unsigned index = 0; index < count; index++) specs.push_back(bench.random_spec(allow_zero));
  return specs;
}

void require(Bench& bench, bool cond, const std::string& what) { bench.expect(cond, what); }

// Chains of n descriptors with mixed counts (every burst shape, 1 KB splits, zero counts).
void test_chain(Bench& bench, const Args& args) {
  const unsigned count = static_cast<unsigned>(args.num("n", 40));
  const unsigned walks = static_cast<unsigned>(args.num("walks", 1));
  for (unsigned walk = 0; walk < walks; walk++) {
    std::vector<DescSpec> specs = random_specs(bench, count, args.num("zero", 1) != 0);
    // Reserved CTRL bits are ignored.
    for (DescSpec& spec : specs)
      if (bench.chance(0.2)) spec.reserved_ctrl = static_cast<uint32_t>(bench.rng()());
    const Chain chain = bench.build_chain(specs);
    const WalkObs& obs = bench.run_walk(chain.head);
    require(bench, obs.status == kSgStOk, "the chain ends done OK");
  }
  require(bench, bench.endings(kSgStOk) == walks, "every chain ended OK");
}

// Counts and offsets that give every burst shape and 1 KB splits.
void test_shapes(Bench& bench, const Args&) {
  std::vector<DescSpec> specs;
  const uint32_t counts[] = {1, 2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 31, 32, 33, 64, 100};
  for (uint32_t count : counts) {
    DescSpec spec;
    spec.count = count;
    specs.push_back(spec);
  }
  // Across a 1 KB boundary of the source, of the destination, of both at different points.
  for (unsigned kind = 0; kind < 3; kind++) {
    DescSpec spec;
    spec.count = 40;
    spec.src_offset = kind != 1 ? 1024 - 3 * kWordBytes : 0;
    spec.dst_offset = kind != 0 ? 1024 - 5 * kWordBytes : 0;
    specs.push_back(spec);
  }
  DescSpec big;
  big.count = 1024 / kWordBytes * 2 + 7;
  big.src_offset = 12 * kWordBytes;
  big.dst_offset = 40 * kWordBytes;
  specs.push_back(big);
  // Overlapping ranges, copied forward chunk by chunk: destination above the source (words
  // already overwritten are copied as overwritten) and below it (a memmove).
  const uint32_t area = bench.fresh_src(200, 0);
  DescSpec up;
  up.count = 70;
  up.set_src = true;
  up.src = area;
  up.set_dst = true;
  up.dst = area + 5 * kWordBytes;
  specs.push_back(up);
  DescSpec down = up;
  down.src = area + 90 * kWordBytes;
  down.dst = area + 83 * kWordBytes;
  specs.push_back(down);
  // A copy that reads what the descriptor before it wrote.
  DescSpec first;
  first.count = 24;
  first.set_dst = true;
  first.dst = bench.fresh_dst(24, 0);
  specs.push_back(first);
  DescSpec second;
  second.count = 24;
  second.set_src = true;
  second.src = first.dst;
  specs.push_back(second);
  const Chain chain = bench.build_chain(specs);
  bench.run_walk(chain.head);
  require(bench, bench.endings(kSgStOk) == 1, "the chain ends done OK");
  require(bench, bench.bursts_of(kHburstSingle) > 0, "SINGLE seen");
  if (kBurstMax >= 4) {
    require(bench, bench.bursts_of(kHburstIncr) > 0, "INCR seen");
    require(bench, bench.bursts_of(kHburstIncr4) > 0, "INCR4 seen");
  }
  if (kBurstMax >= 8) require(bench, bench.bursts_of(kHburstIncr8) > 0, "INCR8 seen");
  if (kBurstMax >= 16) require(bench, bench.bursts_of(kHburstIncr16) > 0, "INCR16 seen");
  if (kBurstMax > 1) require(bench, bench.kb_splits() > 0, "1 KB splits seen");
}

// Zero counts: done ZERO from the channel, written back ZERO, the walk goes on.
void test_zero(Bench& bench, const Args&) {
  std::vector<DescSpec> all_zero(6);
  for (DescSpec& spec : all_zero) spec.count = 0;
  bench.run_walk(bench.build_chain(all_zero).head);
  std::vector<DescSpec> mixed = random_specs(bench, 12, true);
  for (size_t index = 0; index < mixed.size(); index += 2) mixed[index].count = 0;
  bench.run_walk(bench.build_chain(mixed).head);
  std::vector<DescSpec> one(1);
  one[0].count = 0;
  bench.run_walk(bench.build_chain(one).head);
  require(bench, bench.endings(kSgStOk) == 3, "every zero-count chain ends done OK");
}

void run_head_misaligned(Bench& bench) {
  const uint32_t offsets[] = {4, 8, 16, 28, 1, 2, 31};
  for (uint32_t offset : offsets) {
    std::vector<DescSpec> specs = random_specs(bench, 2, false);
    const Chain chain = bench.build_chain(specs);
    const WalkObs& obs = bench.run_walk(chain.head + offset);
    require(bench, obs.status == kSgStDescMisaligned && obs.desc_addr == chain.head + offset,
            "a misaligned head ends DESC_MISALIGNED at the pointer");
  }
}

void run_next_misaligned(Bench& bench) {
  const unsigned length = 5;
  for (unsigned pos = 0; pos < length; pos++) {
    std::vector<DescSpec> specs = random_specs(bench, length, true);
    specs[pos].set_next = true;
    specs[pos].next = bench.alloc_desc() + 4 * (1 + bench.uniform(7));
    specs[pos].last = 0;
    for (unsigned index = pos + 1; index < length; index++) specs[index].last = -1;
    const Chain chain = bench.build_chain(specs);
    const WalkObs& obs = bench.run_walk(chain.head);
    require(bench, obs.status == kSgStDescMisaligned, "a misaligned NEXT ends DESC_MISALIGNED");
  }
}

void run_fetch_error(Bench& bench) {
  const unsigned length = 4;
  for (unsigned pos = 0; pos < length; pos++) {
    for (unsigned beat = 0; beat < kFetchBeats; beat++) {
      const Chain chain = bench.build_chain(random_specs(bench, length, true));
      bench.slave().set_error(chain.addrs[pos] + beat * kWordBytes, true, false);
      const WalkObs& obs = bench.run_walk(chain.head);
      bench.slave().clear_errors();
      require(bench, obs.status == kSgStFetchError && obs.desc_addr == chain.addrs[pos],
              "a fetch ERROR ends FETCH_ERROR at the descriptor");
    }
  }
}

void run_wb_error(Bench& bench) {
  const unsigned length = 4;
  for (unsigned pos = 0; pos < length; pos++) {
    for (unsigned variant = 0; variant < 2; variant++) {
      std::vector<DescSpec> specs = random_specs(bench, length, false);
      // Variant 0: the next copy long, so the write-back ERROR comes while the channel copies it.
      if (pos + 1 < length) specs[pos + 1].count = variant == 0 ? 200 : 1;
      const Chain chain = bench.build_chain(specs);
      bench.slave().set_error(chain.addrs[pos] + kSgOfsStatus, false, true);
      const WalkObs& obs = bench.run_walk(chain.head);
      bench.slave().clear_errors();
      require(bench, obs.status == kSgStWbError && obs.desc_addr == chain.addrs[pos],
              "a write-back ERROR ends WB_ERROR at the descriptor");
    }
  }
}

void run_chan_reject(Bench& bench) {
  const unsigned length = 4;
  const uint32_t top = 0xffffff00u;
  for (unsigned pos = 0; pos < length; pos++) {
    for (unsigned kind = 0; kind < 5; kind++) {
      std::vector<DescSpec> specs = random_specs(bench, length, true);
      DescSpec& spec = specs[pos];
      if (spec.count == 0) spec.count = 3;
      unsigned expect_status = kSgStMisaligned;
      if (kind == 0) {
        spec.set_src = true;
        spec.src = bench.fresh_src(spec.count, 0) + kWordBytes / 2;
      } else if (kind == 1) {
        spec.set_dst = true;
        spec.dst = bench.fresh_dst(spec.count, 0) + 2;
      } else if (kind == 2) {
        spec.set_src = true;
        spec.src = top;
        spec.count = 0x100 / kWordBytes + 1 + bench.uniform(20);
        expect_status = kSgStRange;
      } else if (kind == 3) {
        spec.set_dst = true;
        spec.dst = top + 0x40;
        spec.count = 0xc0 / kWordBytes + 1;
        expect_status = kSgStRange;
      } else {
        // Misaligned and zero: misaligned first.
        spec.set_dst = true;
        spec.dst = bench.fresh_dst(1, 0) + 1;
        spec.count = 0;
      }
      const Chain chain = bench.build_chain(specs);
      // Sometimes the prefetch of the next fails too: its result is dropped.
      if (pos + 1 < length && bench.chance(0.3))
        bench.slave().set_error(chain.addrs[pos + 1], true, false);
      const WalkObs& obs = bench.run_walk(chain.head);
      bench.slave().clear_errors();
      require(bench, obs.status == expect_status && obs.desc_addr == chain.addrs[pos],
              "a rejected descriptor ends with the channel's code at its address");
    }
  }
}

void run_copy_error(Bench& bench) {
  const unsigned length = 4;
  for (unsigned pos = 0; pos < length; pos++) {
    for (unsigned side = 0; side < 2; side++) {
      std::vector<DescSpec> specs = random_specs(bench, length, false);
      specs[pos].count = 20 + bench.uniform(40);
      const Chain chain = bench.build_chain(specs);
      const SgDesc& desc = chain.descs[pos];
      const uint32_t word = bench.uniform(desc.count());
      if (side == 0)
        bench.slave().set_error(desc.src + word * kWordBytes, true, false);
      else
        bench.slave().set_error(desc.dst + word * kWordBytes, false, true);
      const WalkObs& obs = bench.run_walk(chain.head);
      bench.slave().clear_errors();
      require(bench, obs.status == kSgStBusError && obs.desc_addr == chain.addrs[pos],
              "an ERROR in the copy ends BUS_ERROR at the descriptor");
    }
  }
}

void test_head_misaligned(Bench& bench, const Args&) { run_head_misaligned(bench); }
void test_next_misaligned(Bench& bench, const Args&) { run_next_misaligned(bench); }
void test_fetch_error(Bench& bench, const Args&) { run_fetch_error(bench); }
void test_wb_error(Bench& bench, const Args&) { run_wb_error(bench); }
void test_chan_reject(Bench& bench, const Args&) { run_chan_reject(bench); }
void test_copy_error(Bench& bench, const Args&) { run_copy_error(bench); }
void test_errors(Bench& bench, const Args&) {
  run_head_misaligned(bench);
  run_next_misaligned(bench);
  run_fetch_error(bench);
  run_wb_error(bench);
  run_chan_reject(bench);
  run_copy_error(bench);
}

// An abort in the walk state `target`, at its skip-th cycle there (a second abort for STOP, after
// a first one in COPY or a write-back ERROR).
struct AbortPlan {
  unsigned target = kSgCopy;
  unsigned skip = 1;
  bool stop_by_wb_error = false;
  unsigned seen = 0;
  bool fired = false;
  bool first_fired = false;
};

std::vector<DescSpec> chain_for_state(Bench& bench, unsigned target) {
  std::vector<DescSpec> specs;
  switch (target) {
    case kSgWait:
      // Copies shorter than the prefetch: zero counts and single words.
      specs.resize(6);
      for (DescSpec& spec : specs) spec.count = bench.uniform(2);
      break;
    case kSgCopy:
    case kSgStop:
      specs.resize(4);
      for (DescSpec& spec : specs) spec.count = 40 + bench.uniform(80);
      break;
    default:
      specs = random_specs(bench, 2 + bench.uniform(5), true);
      break;
  }
  for (DescSpec& spec : specs) spec.irq = bench.chance(0.5);
  return specs;
}

void run_abort_state(Bench& bench, unsigned target, unsigned walks) {
  unsigned hit = 0;
  for (unsigned walk = 0; walk < walks; walk++) {
    auto plan = std::make_shared<AbortPlan>();
    plan->target = target;
    plan->stop_by_wb_error = target == kSgStop && (walk % 2 == 1);
    switch (target) {
      case kSgCheck: plan->skip = 1; break;
      case kSgStart: plan->skip = 1 + bench.uniform(4); break;
      case kSgCopy: plan->skip = 1 + bench.uniform(150); break;
      case kSgStop: plan->skip = 1 + bench.uniform(2); break;
      default: plan->skip = 1 + bench.uniform(4); break;
    }
    const Chain chain = bench.build_chain(chain_for_state(bench, target));
    if (plan->stop_by_wb_error) bench.slave().set_error(chain.addrs[0] + kSgOfsStatus, false, true);
    bench.hook = [plan](Bench& self) {
      if (!self.busy() || plan->fired) return;
      const unsigned state = self.state();
      if (plan->target == kSgStop && !plan->stop_by_wb_error && !plan->first_fired) {
        if (state == kSgCopy && self.chance(0.05)) {
          self.in_abort = true;
          plan->first_fired = true;
        }
        return;
      }
      if (state != plan->target) return;
      if (++plan->seen >= plan->skip) {
        self.in_abort = true;
        plan->fired = true;
      }
    };
    bench.run_walk(chain.head);
    bench.hook = nullptr;
    bench.slave().clear_errors();
    if (plan->fired) hit++;
  }
  require(bench, hit > 0, std::string("an abort landed in ") + sg_state_name(target));
  std::printf("aborts in %s: %u of %u walks\n", sg_state_name(target), hit, walks);
}

// Aborts while idle: before a start, in the cycle after an ending, between walks; ignored.
void run_abort_idle(Bench& bench) {
  for (unsigned walk = 0; walk < 4; walk++) {
    const Chain chain = bench.build_chain(random_specs(bench, 3, true));
    bench.in_abort = true;
    bench.step();
    bench.idle(bench.uniform(3));
    bench.in_abort = true;
    bench.step();
    const WalkObs& obs = bench.run_walk(chain.head);
    require(bench, obs.status == kSgStOk, "the walk after aborts while idle runs normally");
    // The cycle after the ending, then a few more: done, status and desc_addr hold.
    const uint32_t addr = bench.dut().desc_addr;
    bench.in_abort = true;
    bench.step();
    bench.idle(2);
    bench.in_abort = true;
    bench.step();
    require(bench, bench.dut().done && bench.dut().status == kSgStOk,
            "an abort while idle leaves the ending as it was");
    require(bench, bench.dut().desc_addr == addr, "an abort while idle leaves desc_addr");
  }
  require(bench, bench.aborts_in(kSgIdle) >= 16, "aborts while idle were applied");
}

// Aborts in the start cycle (busy low): done ABORTED at start+2 with no bus traffic.
void run_abort_start(Bench& bench) {
  for (unsigned walk = 0; walk < 3; walk++) {
    const Chain chain = bench.build_chain(random_specs(bench, 3, true));
    WalkOpts opts;
    opts.abort_at_start = true;
    const WalkObs& obs = bench.run_walk(chain.head, opts);
    require(bench, obs.status == kSgStAborted && obs.end == obs.start + 2,
            "an abort in the start cycle ends done ABORTED at start+2");
  }
}

unsigned state_of(const std::string& text) {
  for (unsigned state = 0; state < 8; state++)
    if (text == sg_state_name(state)) return state;
  std::string upper;
  for (char letter : text) upper += static_cast<char>(std::toupper(letter));
  for (unsigned state = 0; state < 8; state++)
    if (upper == sg_state_name(state)) return state;
  throw TestFail("unknown walk state " + text);
}

void test_abort(Bench& bench, const Args& args) {
  const std::string which = args.get("state", "all");
  const unsigned walks = static_cast<unsigned>(args.num("walks", 8));
  if (which == "all") {
    run_abort_idle(bench);
    run_abort_start(bench);
    for (unsigned state = kSgCheck; state <= kSgStop; state++)
      run_abort_state(bench, state, walks);
    return;
  }
  const unsigned state = state_of(which);
  if (state == kSgIdle) {
    run_abort_idle(bench);
  } else {
    if (state == kSgCheck) run_abort_start(bench);
    run_abort_state(bench, state, walks);
  }
}

// An abort in the very cycle of another event: it wins over an ERROR, a write-back's end or a
// channel ending in that cycle (zero-wait slave, so the burst_end cycles are known ahead).
void test_abort_race(Bench& bench, const Args& args) {
  const unsigned rounds = static_cast<unsigned>(args.num("walks", 3));
  const char* const kNames[] = {"F(0) ERROR",        "WB(k-1) ERROR", "F(k+1) ERROR",
                                "WB(k) ERROR in LAST", "WB(k) OKAY in LAST", "channel done",
                                "channel BUS_ERROR"};
  bench.set_wait(0.0, 0);
  for (unsigned variant = 0; variant < 7; variant++) {
    unsigned hit = 0;
    for (unsigned round = 0; round < rounds; round++) {
      std::vector<DescSpec> specs = random_specs(bench, 3, false);
      specs[1].count = 30 + bench.uniform(30);
      const Chain chain = bench.build_chain(specs);
      AhbSlave& slave = bench.slave();
      const uint32_t beat = kWordBytes * bench.uniform(kFetchBeats);
      if (variant == 0) slave.set_error(chain.head + beat, true, false);
      if (variant == 1) slave.set_error(chain.addrs[0] + kSgOfsStatus, false, true);
      if (variant == 2) slave.set_error(chain.addrs[2] + beat, true, false);
      if (variant == 3) slave.set_error(chain.addrs[2] + kSgOfsStatus, false, true);
      if (variant == 6)
        slave.set_error(chain.descs[1].dst + kWordBytes * bench.uniform(30), false, true);
      auto fired = std::make_shared<bool>(false);
      auto starts = std::make_shared<unsigned>(0);
      bench.hook = [variant, fired, starts](Bench& self) {
        if (self.dut().chan_start) (*starts)++;
        if (*fired || !self.busy()) return;
        bool now = false;
        switch (variant) {
          case 0: case 1: case 2: case 3: now = self.error_end_next; break;
          case 4: now = self.wb_phase_next && self.state() == kSgLast; break;
          default: now = self.state() == kSgCopy && !self.dut().chan_busy && *starts == 2; break;
        }
        if (now) {
          self.in_abort = true;
          *fired = true;
        }
      };
      const WalkObs& obs = bench.run_walk(chain.head);
      bench.hook = nullptr;
      slave.clear_errors();
      if (*fired) {
        hit++;
        require(bench, obs.status == kSgStAborted,
                std::string("the abort wins over ") + kNames[variant] + " in the same cycle");
      }
    }
    require(bench, hit > 0, std::string("an abort in the cycle of ") + kNames[variant]);
    std::printf("abort in the cycle of %s: %u of %u walks\n", kNames[variant], hit, rounds);
  }
}

// Aborts at a random cycle of the walk: the specification's invariants every time.
void test_abort_random(Bench& bench, const Args& args) {
  const unsigned walks = static_cast<unsigned>(args.num("walks", 30));
  for (unsigned walk = 0; walk < walks; walk++) {
    const bool cyclic = bench.chance(0.3);
    const Chain chain =
        bench.build_chain(random_specs(bench, 1 + bench.uniform(8), true), cyclic);
    const uint64_t at = bench.cycle() + 1 + bench.uniform(cyclic ? 3000 : 400);
    bench.hook = [at](Bench& self) {
      if (self.cycle() == at && self.busy()) self.in_abort = true;
    };
    const WalkObs& obs = bench.run_walk(chain.head);
    bench.hook = nullptr;
    if (cyclic) require(bench, obs.status == kSgStAborted, "a cyclic list runs until the abort");
  }
}

// Starts while busy: ignored and flagged, the walk goes on unchanged.
void test_start_busy(Bench& bench, const Args&) {
  for (unsigned walk = 0; walk < 6; walk++) {
    const Chain chain = bench.build_chain(random_specs(bench, 4, true));
    const Chain other = bench.build_chain(random_specs(bench, 2, true));
    const uint32_t other_head = other.head;
    bench.hook = [other_head](Bench& self) {
      if (!self.busy()) return;
      const bool in_check = self.state() == kSgCheck;
      if (in_check || self.chance(0.02)) {
        self.in_start = true;
        self.in_head = other_head;
      }
    };
    const WalkObs& obs = bench.run_walk(chain.head);
    bench.hook = nullptr;
    require(bench, obs.status == kSgStOk && obs.start_ignored_pulses > 0,
            "the walk ends OK with its starts while busy ignored");
    require(bench, bench.dut().start_ignored, "start_ignored holds after the ending");
  }
  // The next accepted start clears it.
  const Chain chain = bench.build_chain(random_specs(bench, 2, true));
  bench.run_walk(chain.head);
  require(bench, !bench.dut().start_ignored, "an accepted start clears start_ignored");
}

// Reset in operation at a random cycle; then a walk from scratch, compared whole.
void test_reset_op(Bench& bench, const Args& args) {
  const unsigned walks = static_cast<unsigned>(args.num("walks", 8));
  for (unsigned walk = 0; walk < walks; walk++) {
    const Chain chain = bench.build_chain(random_specs(bench, 2 + bench.uniform(6), true));
    const uint64_t at = bench.cycle() + 2 + bench.uniform(300);
    const unsigned hold = 1 + bench.uniform(3);
    auto left = std::make_shared<unsigned>(0);
    bench.hook = [at, hold, left](Bench& self) {
      if (self.cycle() == at) *left = hold;
      self.in_reset = *left > 0;
      if (*left > 0) (*left)--;
    };
    bench.run_walk(chain.head);
    bench.idle(hold + 2);
    bench.hook = nullptr;
    const Chain after = bench.build_chain(random_specs(bench, 3, true));
    const WalkObs& obs = bench.run_walk(after.head);
    require(bench, obs.status == kSgStOk, "a walk after a reset runs normally");
  }
  require(bench, bench.resets_in_walk() > 0, "a reset landed in a walk");
}

// Random walks: chains, errors, aborts, starts while busy, resets, waits and cg_en at random.
void test_random(Bench& bench, const Args& args) {
  const unsigned walks = static_cast<unsigned>(args.num("walks", 40));
  for (unsigned walk = 0; walk < walks; walk++) {
    const unsigned length = 1 + bench.uniform(10);
    std::vector<DescSpec> specs = random_specs(bench, length, true);
    const unsigned pos = bench.uniform(length);
    const unsigned fault = bench.chance(0.5) ? bench.uniform(8) : 99;
    if (fault == 0) {
      specs[pos].set_next = true;
      specs[pos].next = bench.alloc_desc() + 4 * (1 + bench.uniform(7));
      specs[pos].last = 0;
    } else if (fault == 1) {
      specs[pos].set_src = true;
      specs[pos].src = bench.fresh_src(specs[pos].count, 0) + 2;
    } else if (fault == 2) {
      specs[pos].set_dst = true;
      specs[pos].dst = 0xffffff00u;
      specs[pos].count = 0x100 / kWordBytes + 1;
    }
    const Chain chain = bench.build_chain(specs);
    uint32_t head = chain.head;
    const SgDesc& desc = chain.descs[pos];
    const uint32_t word = kWordBytes * bench.uniform(desc.count());
    AhbSlave& slave = bench.slave();
    const uint32_t beat = kWordBytes * bench.uniform(kFetchBeats);
    if (fault == 3) slave.set_error(desc.addr + beat, true, false);
    if (fault == 4) slave.set_error(desc.addr + kSgOfsStatus, false, true);
    if (fault == 5 && desc.count() > 0) slave.set_error(desc.src + word, true, false);
    if (fault == 6 && desc.count() > 0) slave.set_error(desc.dst + word, false, true);
    if (fault == 7) head += 8;
    WalkOpts opts;
    const unsigned action = bench.uniform(10);
    opts.abort_at_start = action == 0;
    const uint64_t abort_at = action <= 2 ? bench.cycle() + 1 + bench.uniform(500) : ~0ULL;
    // Or an abort in a chosen walk state, at its n-th cycle there.
    const unsigned abort_state = action == 3 ? kSgCheck + bench.uniform(6) : kSgIdle;
    const unsigned abort_skip = 1 + bench.uniform(4);
    auto abort_seen = std::make_shared<unsigned>(0);
    const uint64_t reset_at = action == 9 ? bench.cycle() + 2 + bench.uniform(300) : ~0ULL;
    const double start_prob = action == 8 ? 0.05 : 0.005;
    const unsigned abort_hold = bench.chance(0.3) ? 1 + bench.uniform(4) : 0;
    auto abort_left = std::make_shared<unsigned>(0);
    auto reset_left = std::make_shared<unsigned>(0);
    const uint32_t other = bench.alloc_desc();
    bench.hook = [abort_at, abort_state, abort_skip, abort_seen, abort_hold, abort_left,
                  reset_at, start_prob, reset_left, other](Bench& self) {
      bool abort_now = self.cycle() == abort_at && self.busy();
      if (abort_state != kSgIdle && self.busy() && self.state() == abort_state &&
          ++*abort_seen == abort_skip)
        abort_now = true;
      // An abort held for a few more cycles: through STOP and past the ending.
      if (abort_now) *abort_left = abort_hold;
      if (abort_now || *abort_left > 0) self.in_abort = true;
      if (!abort_now && *abort_left > 0) (*abort_left)--;
      // head_addr is registered at the accepted start: it may change at any time after.
      if (self.busy()) self.in_head = static_cast<uint32_t>(self.rng()());
      if (self.cycle() == reset_at) *reset_left = 1 + self.uniform(2);
      self.in_reset = *reset_left > 0;
      if (*reset_left > 0) (*reset_left)--;
      if (start_prob > 0 && self.busy() && self.chance(start_prob)) {
        self.in_start = true;
        self.in_head = other;
      }
      // Aborts while idle now and then.
      if (!self.busy() && !self.in_start && self.chance(0.01)) self.in_abort = true;
    };
    bench.run_walk(head, opts);
    bench.idle(3);
    bench.hook = nullptr;
    bench.slave().clear_errors();
    bench.set_wait(bench.chance(0.5) ? 0.3 : 0.0, 1 + bench.uniform(4));
  }
}

// completed saturates at its all-ones value; irq still pulses.
void test_saturate(Bench& bench, const Args&) {
  const unsigned length = static_cast<unsigned>(kCompletedMax) + 3;
  std::vector<DescSpec> specs = random_specs(bench, length, true);
  for (DescSpec& spec : specs) {
    spec.count = bench.uniform(6);
    spec.irq = true;
  }
  const WalkObs& obs = bench.run_walk(bench.build_chain(specs).head);
  require(bench, obs.completed == kCompletedMax, "completed saturated at its all-ones value");
  require(bench, obs.irqs == length, "an irq pulse per flagged descriptor past saturation");
  require(bench, bench.completed_saturated() > 0, "write-backs past saturation seen");
  // Exactly the all-ones count, then one short of it.
  const unsigned all_ones = static_cast<unsigned>(kCompletedMax);
  for (unsigned count : {all_ones, all_ones - 1}) {
    if (count == 0) continue;
    std::vector<DescSpec> exact = random_specs(bench, count, true);
    const WalkObs& run = bench.run_walk(bench.build_chain(exact).head);
    require(bench, run.completed == count, "completed counts each write-back");
  }
}

// irq on chosen descriptors: one pulse for each, at its write-back.
void test_irq(Bench& bench, const Args&) {
  std::vector<DescSpec> specs = random_specs(bench, 12, true);
  for (unsigned index = 0; index < specs.size(); index++)
    specs[index].irq = index == 0 || index == 3 || index == 4 || index == 11;
  const WalkObs& obs = bench.run_walk(bench.build_chain(specs).head);
  require(bench, obs.irqs == 4, "four irq pulses for four flagged descriptors");
  std::vector<DescSpec> none = random_specs(bench, 5, true);
  for (DescSpec& spec : none) spec.irq = false;
  const WalkObs& quiet = bench.run_walk(bench.build_chain(none).head);
  require(bench, quiet.irqs == 0, "no irq pulse without a flag");
  // A flagged descriptor that fails is not written back: no pulse for it.
  std::vector<DescSpec> fail = random_specs(bench, 3, false);
  for (DescSpec& spec : fail) spec.irq = true;
  fail[1].set_src = true;
  fail[1].src = bench.fresh_src(4, 0) + 2;
  const WalkObs& failed = bench.run_walk(bench.build_chain(fail).head);
  require(bench, failed.irqs == 1, "one pulse: the failing descriptor is not written back");
}

// Restart latency: long copies give R = 1 (the prefetch ends first); short ones, R above 1 and
// within the bound.
void test_restart(Bench& bench, const Args& args) {
  const bool long_copies = args.get("mode", "long") == "long";
  const unsigned walks = static_cast<unsigned>(args.num("walks", 3));
  for (unsigned walk = 0; walk < walks; walk++) {
    std::vector<DescSpec> specs(long_copies ? 10 : 16);
    for (DescSpec& spec : specs) {
      spec.count = long_copies ? 64 + bench.uniform(64) : bench.uniform(3);
      spec.src_offset = bench.uniform(1024);
      spec.dst_offset = bench.uniform(1024);
    }
    bench.run_walk(bench.build_chain(specs).head);
  }
  unsigned ones = 0;
  uint64_t worst = 0;
  for (const HandoffLat& lat : bench.latencies()) {
    ones += lat.restart == 1;
    worst = std::max(worst, lat.restart);
  }
  require(bench, !bench.latencies().empty(), "hand-offs measured");
  if (long_copies)
    require(bench, ones == bench.latencies().size(), "R = 1 at every hand-off of long copies");
  else
    require(bench, worst > 1, "short copies give hand-offs with R above 1");
}

const std::map<std::string, TestFn>& tests() {
  static const std::map<std::string, TestFn> kTests = {
      {"chain", test_chain},
      {"shapes", test_shapes},
      {"zero", test_zero},
      {"head_misaligned", test_head_misaligned},
      {"next_misaligned", test_next_misaligned},
      {"fetch_error", test_fetch_error},
      {"wb_error", test_wb_error},
      {"chan_reject", test_chan_reject},
      {"copy_error", test_copy_error},
      {"errors", test_errors},
      {"abort", test_abort},
      {"abort_random", test_abort_random},
      {"abort_race", test_abort_race},
      {"start_busy", test_start_busy},
      {"reset_op", test_reset_op},
      {"random", test_random},
      {"saturate", test_saturate},
      {"irq", test_irq},
      {"restart", test_restart},
  };
  return kTests;
}

}  // namespace
}  // namespace zdma_tb

int main(int argc, char** argv) {
  using namespace zdma_tb;
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  const Args args(argc, argv);
  const std::string name = args.get("name", "sg");
  const std::string test = args.get("test", "");
  auto found = tests().find(test);
  if (found == tests().end()) {
    std::printf("unknown test '%s'\nFAIL %s\n", test.c_str(), name.c_str());
    return 2;
  }
  Bench bench(&context, args);
  try {
    bench.power_up();
    found->second(bench, args);
    bench.wait_idle();
    bench.idle(4);
    bench.check_latencies();
    bench.expect(bench.compared() > 0, "at least one walk compared with the model");
  } catch (const TestFail& failure) {
    bench.print_summary();
    zdma_write_coverage(&context);
    std::printf("%s\nFAIL %s\n", failure.what(), name.c_str());
    return 1;
  }
  bench.print_summary();
  zdma_write_coverage(&context);
  if (bench.checks() == 0) {
    std::printf("no check ran\nFAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
