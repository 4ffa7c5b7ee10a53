// Unit tests of zdma_trace with its bound checker, against the reference model of trace_model.h:
// the state and the APB outputs are compared every cycle, every APB response with the model's,
// and after DONE the whole trace is read out over APB and compared entry by entry, with STATUS
// and TRIG_POS. The APB master steps at APB edges, pclken high once every K cycles or at random.
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../coverage_dump.h"
#include "Vzdma_trace.h"
#include "apb_master.h"
#include "trace_model.h"
#include "verilated.h"

using namespace trace_tb;

static const unsigned kWidth = TB_WIDTH;
static const unsigned kDepth = TB_DEPTH;
static const unsigned kDeltaW = TB_DELTA_W;
static const uint32_t kWidthMask = kWidth >= 32 ? 0xffffffffu : ((1u << kWidth) - 1u);
// Cycle watchdog: no test runs longer; no APB transfer waits longer.
static const uint64_t kCycleLimit = 3000000;
static const unsigned kWaitLimit = 8;

struct Result {
  bool pslverr = false;
  uint32_t rdata = 0;
  unsigned waits = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv)
      : context_(new VerilatedContext), model_(kWidth, kDepth, kDeltaW), apb_(seed * 7 + 1),
        rng_(seed) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vzdma_trace(context_.get()));
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }
  ~Bench() {
    dut_->final();
    zdma_write_coverage(context_.get());
  }

  std::mt19937_64& rng() { return rng_; }
  const TraceModel& model() const { return model_; }
  ApbMaster& apb() { return apb_; }
  uint64_t now() const { return cycle_; }
  unsigned errors() const { return errors_; }
  bool watchdog() const { return watchdog_; }
  unsigned dut_state() const { return dut_->state; }
  // Stimulus timing that assumes an APB transfer of a few cycles scales with the APB edges'
  // spacing (1 with pclken high in every cycle).
  uint64_t slow() const { return apb_.max_gap(); }
  // The cycle of the last completed transfer's ACCESS edge, and the DUT's state there and at its
  // SETUP edge (with that edge's cycle).
  uint64_t completed_at() const { return completed_at_; }
  unsigned state_at_setup() const { return state_at_setup_; }
  uint64_t setup_at() const { return setup_at_; }
  unsigned state_at_access() const { return state_at_access_; }
  // Arms answered OKAY, and entries into ARMED seen on the state pins: equal when each arm is
  // taken exactly once.
  uint64_t armed_entries() const { return armed_entries_; }
  void check_arm_count(const std::string& what) {
    check(arms_ok_ == armed_entries_, what + ": " + std::to_string(arms_ok_) +
                                          " arms answered OKAY, ARMED entered " +
                                          std::to_string(armed_entries_) + " times");
  }

  // Probe and ext_trig of each cycle come from the stimulus, called once per cycle.
  std::function<void(uint64_t, uint32_t&, bool&)> stimulus = [](uint64_t, uint32_t&, bool&) {};

  void check(bool ok, const std::string& what) {
    if (!ok) {
      if (errors_ < 40)
        std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
      ++errors_;
    }
  }

  // Reset with the master idle.
  void reset(unsigned cycles) {
    rst_n_ = false;
    apb_.abandon();
    for (unsigned index = 0; index < cycles; ++index) tick();
    rst_n_ = true;
  }
  // Reset from the next cycle on, with the pins as the master drives them: a transfer in flight
  // is dropped at the first reset edge, as the bridge drops PSEL at once.
  void reset_in_flight(unsigned cycles) {
    rst_n_ = false;
    for (unsigned index = 0; index < cycles; ++index) tick();
    rst_n_ = true;
    done_ = true;
  }

  void tick() {
    if (cycle_ >= kCycleLimit) {
      if (!watchdog_) check(false, "cycle watchdog expired");
      watchdog_ = true;
      return;
    }
    stimulus(cycle_, probe_, ext_);
    probe_ &= kWidthMask;
    const bool pclken = apb_.pclken();
    const ApbPins pins = apb_.pins();
    dut_->rst_n = rst_n_;
    dut_->probe = probe_;
    dut_->ext_trig = ext_;
    dut_->pclken = pclken;
    dut_->s_psel = pins.psel;
    dut_->s_penable = pins.penable;
    dut_->s_paddr = pins.paddr;
    dut_->s_pwrite = pins.pwrite;
    dut_->s_pwdata = pins.pwdata;
    dut_->s_pstrb = pins.pstrb;
    dut_->s_pprot = pins.pprot;
    dut_->eval();
    ApbCycle in;
    in.pclken = pclken;
    in.psel = pins.psel;
    in.penable = pins.penable;
    in.paddr = pins.paddr;
    in.pwrite = pins.pwrite;
    in.pwdata = pins.pwdata;
    in.pstrb = pins.pstrb;
    if (rst_n_ && model_valid_) {
      check(dut_->state == model_.state(), "state " + std::to_string(dut_->state) +
                                               ", model " + std::to_string(model_.state()));
      const ApbRequest& req = apb_.request();
      // The slave's outputs in every cycle (Register details, APB timing).
      const ApbExpect want = model_.expect_apb(in);
      check(bool(dut_->s_pready) == want.pready,
            "PREADY " + std::to_string(dut_->s_pready) + ", model " + std::to_string(want.pready) +
                (pins.psel ? " during " + describe(req) : std::string(" outside a transfer")));
      if (want.pslverr_fixed && !want.completes)
        check(!dut_->s_pslverr, "PSLVERR outside the ACCESS edge of a transfer's answer");
      if (want.prdata_fixed && dut_->s_prdata != want.prdata) {
        char text[160];
        std::snprintf(text, sizeof text, "PRDATA 0x%08x in ACCESS of %s, model 0x%08x",
                      unsigned(dut_->s_prdata), describe(req).c_str(), want.prdata);
        check(false, text);
      }
      Access probe_acc;
      probe_acc.write = req.write;
      probe_acc.addr = req.addr;
      probe_acc.wdata = req.data;
      probe_acc.strb = req.strb;
      // The master's own view: read data is decided at the SETUP edge, the answer taken at the
      // ACCESS edge with PREADY high.
      if (pclken && apb_.phase() == ApbMaster::kSetup) {
        setup_resp_ = model_.respond(probe_acc);
        state_at_setup_ = dut_->state;
        setup_at_ = cycle_;
      }
      if (pclken && apb_.phase() == ApbMaster::kAccess && dut_->s_pready) {
        check(want.completes, "transfer completes at an edge where the model's does not");
        state_at_access_ = dut_->state;
        const bool pslverr = dut_->s_pslverr;
        check(pslverr == want.pslverr, "PSLVERR " + std::to_string(pslverr) + " on " +
                                           describe(req) + ", model " +
                                           std::to_string(want.pslverr));
        if (!req.write) {
          char text[160];
          std::snprintf(text, sizeof text, "PRDATA 0x%08x on %s, model 0x%08x",
                        unsigned(dut_->s_prdata), describe(req).c_str(), setup_resp_.rdata);
          check(dut_->s_prdata == setup_resp_.rdata, text);
        }
        const bool entry = req.addr >= kEntryBase;
        if (!req.write && entry)
          check(apb_.waits() == 1, "readout read with " + std::to_string(apb_.waits()) +
                                       " wait states (one expected)");
        if (req.write && (req.addr & 0xffcu) == kCtrl && (req.data & kArm) &&
            !(req.data & kDisarm) && !pslverr)
          ++arms_ok_;
      }
      if (pclken && apb_.phase() == ApbMaster::kAccess && !dut_->s_pready &&
          apb_.waits() >= kWaitLimit)
        check(false, "APB transfer waits past the limit");
    }
    const bool pready = dut_->s_pready;
    const bool pslverr = dut_->s_pslverr;
    const uint32_t prdata = dut_->s_prdata;
    const unsigned state_before = dut_->state;
    // The inputs settle a time step before the edge, so that assertions sample them.
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    // The state register after this edge: an entry into ARMED out of reset.
    if (rst_n_ && model_valid_ && dut_->state == kArmed && state_before != kArmed)
      ++armed_entries_;
    context_->timeInc(1);
    model_.step_apb(rst_n_, probe_, ext_, in);
    if (!rst_n_) model_valid_ = true;
    if (rst_n_) {
      if (apb_.edge(pready, pslverr, prdata)) {
        const ApbResult& res = apb_.result();
        last_.pslverr = res.pslverr;
        last_.rdata = res.prdata;
        last_.waits = res.waits;
        done_ = true;
        completed_at_ = cycle_;
      }
    } else {
      apb_.reset_edge();
    }
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  // One transfer, with a random gap of 0 to 2 idle cycles before it.
  Result transfer(const ApbRequest& req) {
    const unsigned gap = unsigned(rng_() % 3);
    for (unsigned index = 0; index < gap; ++index) tick();
    apb_.start(req);
    done_ = false;
    while (!done_ && !watchdog_) tick();
    return last_;
  }
  // Starts a transfer and returns at once; finish() runs it to its end.
  void begin(const ApbRequest& req) {
    apb_.start(req);
    done_ = false;
  }
  Result finish() {
    while (!done_ && !watchdog_) tick();
    return last_;
  }
  Result write(uint32_t addr, uint32_t data, unsigned strb = 0xF) {
    ApbRequest req;
    req.write = true;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    return transfer(req);
  }
  Result read(uint32_t addr) {
    ApbRequest req;
    req.addr = addr;
    return transfer(req);
  }
  static ApbRequest write_req(uint32_t addr, uint32_t data) {
    ApbRequest req;
    req.write = true;
    req.addr = addr;
    req.data = data;
    return req;
  }

  void idle(uint64_t cycles) {
    for (uint64_t index = 0; index < cycles && !watchdog_; ++index) tick();
  }
  // Idle until the state is want or the limit passes.
  bool wait_state(unsigned want, uint64_t limit) {
    for (uint64_t index = 0; index < limit && !watchdog_; ++index) {
      if (dut_->state == want) return true;
      tick();
    }
    return dut_->state == want;
  }

  // PRE and POST in an order that fits whatever was there, the trigger registers, then CTRL.
  void configure(uint32_t ctrl, uint32_t mask, uint32_t match, uint32_t edge, uint32_t pre,
                 uint32_t post) {
    check(!write(kPost, 0).pslverr, "POST 0 refused");
    check(!write(kPre, pre).pslverr, "PRE refused");
    check(!write(kPost, post).pslverr, "POST refused");
    check(!write(kMask, mask).pslverr, "MASK refused");
    check(!write(kMatch, match).pslverr, "MATCH refused");
    check(!write(kEdge, edge).pslverr, "EDGE refused");
    check(!write(kCtrl, ctrl).pslverr, "CTRL refused");
  }

  // After DONE: STATUS, TRIG_POS and the whole window, each compared with the model by the bench;
  // here the entries' own rules are checked against the model's capture as well.
  void readout(const std::string& what) {
    check(dut_->state == kDone, what + ": readout not in DONE");
    const std::vector<Entry> kept = model_.kept();
    const Result status = read(kStatus);
    check((status.rdata >> 16) == kept.size(), what + ": STATUS entries kept");
    const Result pos = read(kTrigPos);
    check((pos.rdata & 0xffffu) == model_.trig_index(), what + ": TRIG_POS index");
    unsigned marks = 0;
    for (unsigned index = 0; index < kDepth; ++index) {
      const Result lo = read(kEntryBase + 8 * index);
      const Result hi = read(kEntryBase + 8 * index + 4);
      if (index < kept.size()) {
        if (hi.rdata >> 31) ++marks;
      } else {
        check(lo.rdata == 0 && hi.rdata == 0, what + ": entry past the count not 0");
      }
    }
    check(marks == 1, what + ": " + std::to_string(marks) + " marked entries read out");
    // With nothing overwritten and no saturation, the stamp is the sum of the deltas up to the
    // trigger entry (Register details).
    if (model_.pre_stores() <= model_.pre() && !model_.overflow() && model_.trig_stamp() < 0xffff) {
      uint32_t sum = 0;
      for (unsigned index = 0; index <= model_.trig_index() && index < kept.size(); ++index)
        sum += kept[index].delta;
      check(sum == (pos.rdata >> 16), what + ": stamp is not the sum of the deltas");
    }
    // The model's own window rules, so that a model fault cannot hide one in the design.
    check(model_.trig_index() <= model_.pre(), what + ": more than PRE entries before the trigger");
    check(kept.size() == model_.trig_index() + 1 + model_.post(),
          what + ": not exactly POST entries after the trigger");
    if (errors_ == 0)
      std::printf("%s: %u entries, trigger at %u, stamp %u, overflow %u\n", what.c_str(),
                  unsigned(kept.size()), model_.trig_index(), model_.trig_stamp(),
                  unsigned(model_.overflow()));
  }

  std::string describe(const ApbRequest& req) const {
    char text[96];
    std::snprintf(text, sizeof text, "%s 0x%03x data 0x%08x strb 0x%x",
                  req.write ? "write" : "read", req.addr, req.data, req.strb);
    return text;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vzdma_trace> dut_;
  TraceModel model_;
  ApbMaster apb_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool model_valid_ = false;
  bool done_ = false;
  bool watchdog_ = false;
  uint32_t probe_ = 0;
  bool ext_ = false;
  Result last_;
  Response setup_resp_;
  unsigned errors_ = 0;
  uint64_t completed_at_ = 0;
  unsigned state_at_setup_ = 0, state_at_access_ = 0;
  uint64_t setup_at_ = 0;
  uint64_t arms_ok_ = 0, armed_entries_ = 0;
};

// A probe that changes some bits with probability 1/period each cycle.
static std::function<void(uint64_t, uint32_t&, bool&)> random_probe(Bench& bench, unsigned period,
                                                                     uint32_t bits = 0xffffffffu) {
  return [&bench, period, bits](uint64_t, uint32_t& probe, bool& ext) {
    if (bench.rng()() % period == 0) probe ^= uint32_t(bench.rng()()) & bits;
    ext = false;
  };
}

static uint32_t rand_pre(Bench& bench) { return uint32_t(bench.rng()() % (kDepth - 1)); }

// One capture with a given configuration: arm, wait for DONE, read out.
static void capture(Bench& bench, const std::string& what, uint32_t ctrl, uint32_t mask,
                    uint32_t match, uint32_t edge, uint32_t pre, uint32_t post, uint64_t limit) {
  bench.configure(ctrl | kArm, mask, match, edge, pre, post);
  bench.check(bench.wait_state(kDone, limit), what + ": no DONE within the limit");
  bench.readout(what);
}

// Trigger kinds.
static void scenario_match(Bench& bench) {
  for (unsigned round = 0; round < 6; ++round) {
    const uint32_t mask = (1u << (bench.rng()() % kWidth)) | (1u << (bench.rng()() % kWidth));
    const uint32_t match = uint32_t(bench.rng()()) & kWidthMask;
    bench.stimulus = random_probe(bench, 3);
    const uint32_t pre = rand_pre(bench);
    capture(bench, "match " + std::to_string(round), kEnMatch, mask, match, 0, pre,
            uint32_t(bench.rng()() % (kDepth - pre)), 200000);
  }
}

static void scenario_edge(Bench& bench) {
  for (unsigned round = 0; round < 6; ++round) {
    const uint32_t edge_bit = 1u << (bench.rng()() % kWidth);
    // Other bits change often, the edge bit rarely.
    bench.stimulus = [&bench, edge_bit](uint64_t, uint32_t& probe, bool& ext) {
      if (bench.rng()() % 2 == 0) probe ^= uint32_t(bench.rng()()) & ~edge_bit;
      if (bench.rng()() % 150 == 0) probe ^= edge_bit;
      ext = false;
    };
    const uint32_t pre = rand_pre(bench);
    capture(bench, "edge " + std::to_string(round), kEnEdge, 0, 0, edge_bit, pre,
            uint32_t(bench.rng()() % (kDepth - pre)), 200000);
  }
  // An edge in the first armed cycle is not one: the probe toggles every cycle, so the trigger
  // comes in the second armed cycle.
  bench.stimulus = [](uint64_t, uint32_t& probe, bool& ext) {
    probe ^= 1u;
    ext = false;
  };
  capture(bench, "edge every cycle", kEnEdge, 0, 0, 1, 0, 0, 1000);
  bench.check(bench.model().trig_stamp() == 1, "edge every cycle: trigger not in the second cycle");
}

static void scenario_ext(Bench& bench) {
  for (unsigned round = 0; round < 6; ++round) {
    const uint64_t at = bench.now() + 40 + bench.rng()() % 400;
    bench.stimulus = [&bench, at](uint64_t cycle, uint32_t& probe, bool& ext) {
      if (bench.rng()() % 4 == 0) probe ^= uint32_t(bench.rng()());
      ext = cycle == at;
    };
    const uint32_t pre = rand_pre(bench);
    capture(bench, "ext " + std::to_string(round), kEnExt, 0, 0, 0, pre,
            uint32_t(bench.rng()() % (kDepth - pre)), 200000);
  }
  // ext held high: not taken in the first armed cycle, taken in the second; a probe that never
  // changes stores the first entry and the trigger entry only.
  bench.stimulus = [](uint64_t, uint32_t& probe, bool& ext) {
    probe = 0x5;
    ext = true;
  };
  capture(bench, "ext held", kEnExt, 0, 0, 0, 3, 0, 1000);
  bench.check(bench.model().trig_stamp() == 1 && bench.model().kept().size() == 2,
              "ext held: trigger not in the second cycle after one entry");
}

// AND and OR of match, edge and ext.
static void scenario_combine(Bench& bench) {
  static const uint32_t kSets[] = {kEnMatch | kEnExt, kEnMatch | kEnEdge, kEnEdge | kEnExt,
                                   kEnMatch | kEnEdge | kEnExt};
  for (unsigned set = 0; set < 4; ++set) {
    for (unsigned and_mode = 0; and_mode < 2; ++and_mode) {
      const uint32_t mask = 1u << (bench.rng()() % kWidth);
      const uint32_t edge = 1u << (bench.rng()() % kWidth);
      // Sources true rarely each: AND needs them together.
      bench.stimulus = [&bench](uint64_t, uint32_t& probe, bool& ext) {
        if (bench.rng()() % 3 == 0) probe ^= uint32_t(bench.rng()()) & uint32_t(bench.rng()());
        ext = bench.rng()() % 6 == 0;
      };
      const uint32_t ctrl = kSets[set] | (and_mode ? kCombineAnd : 0u);
      const uint32_t pre = rand_pre(bench);
      capture(bench, std::string(and_mode ? "and " : "or ") + std::to_string(set), ctrl, mask,
              uint32_t(bench.rng()()) & kWidthMask, edge, pre,
              uint32_t(bench.rng()() % (kDepth - pre)), 400000);
    }
  }
}

// No source enabled: nothing triggers, in either combine mode; disarm ends it.
static void scenario_none(Bench& bench) {
  for (unsigned and_mode = 0; and_mode < 2; ++and_mode) {
    bench.stimulus = [&bench](uint64_t, uint32_t& probe, bool& ext) {
      if (bench.rng()() % 2 == 0) probe ^= uint32_t(bench.rng()());
      ext = bench.rng()() % 2 == 0;
    };
    bench.configure(kArm | (and_mode ? kCombineAnd : 0u), 0, 0, kWidthMask, 2, 2);
    bench.idle(3000);
    bench.check(bench.model().state() == kArmed, "no source: the model left ARMED");
    bench.check(!bench.write(kCtrl, kDisarm).pslverr, "disarm refused");
    bench.idle(2);
    bench.check(bench.model().state() == kIdle, "no source: disarm did not reach IDLE");
  }
}

// PRE and POST at both ends of their range, with a trigger early (few entries) and late (the ring
// wrapped several times).
static void scenario_window(Bench& bench) {
  const uint32_t pairs[][2] = {{0, 0},         {kDepth - 2, 0}, {kDepth - 2, 1}, {0, kDepth - 1},
                               {1, kDepth - 2}, {kDepth / 2, kDepth / 2 - 1}};
  for (const auto& pair : pairs) {
    for (unsigned late = 0; late < 2; ++late) {
      const uint64_t at = bench.now() + (late ? 6 * kDepth + 100 * bench.slow() : 12);
      bench.stimulus = [&bench, at](uint64_t cycle, uint32_t& probe, bool& ext) {
        if (bench.rng()() % 2 == 0) probe ^= uint32_t(bench.rng()()) | 1u;
        ext = cycle >= at;
      };
      capture(bench,
              "PRE " + std::to_string(pair[0]) + " POST " + std::to_string(pair[1]) +
                  (late ? " late" : " early"),
              kEnExt, 0, 0, 0, pair[0], pair[1], 100000);
    }
  }
}

// A probe that holds for hold cycles between changes; with POST entries after the trigger too.
static void saturate_run(Bench& bench, const std::string& what, uint64_t hold, bool expect_over) {
  const uint64_t start = bench.now();
  bench.stimulus = [start, hold](uint64_t cycle, uint32_t& probe, bool& ext) {
    probe = uint32_t((cycle - start) / hold) & 0xffu;
    ext = false;
  };
  // Match on the value 3: the trigger on the fourth value; two entries after it.
  capture(bench, what, kEnMatch, 0xff, 3, 0, 2, 2, 20 * hold + 2000);
  bench.check(bench.model().overflow() == expect_over, what + ": model overflow not as planned");
}

static void scenario_saturate(Bench& bench) {
  const uint64_t top = (1u << kDeltaW) - 1u;
  saturate_run(bench, "hold 2^DELTA_W-1 (no saturation)", top, false);
  saturate_run(bench, "hold 2^DELTA_W (saturates)", top + 1, true);
  saturate_run(bench, "hold 2^DELTA_W+7 (saturates)", top + 8, true);
  // Overflow clears on the next arm.
  saturate_run(bench, "hold 5 after a saturation", 5, false);
  // A saturated delta on the trigger entry alone: the probe never changes, ext triggers.
  const uint64_t at = bench.now() + top + 40;
  bench.stimulus = [at](uint64_t cycle, uint32_t& probe, bool& ext) {
    probe = 0x1;
    ext = cycle == at;
  };
  capture(bench, "saturated trigger entry", kEnExt, 0, 0, 0, 1, 0, top + 200);
  bench.check(bench.model().overflow() && bench.model().kept().size() == 2,
              "saturated trigger entry: model overflow or entries not as planned");
}

// Re-arm from DONE without reset, and arm again from IDLE after a disarm.
static void scenario_rearm(Bench& bench) {
  bench.stimulus = random_probe(bench, 2);
  for (unsigned round = 0; round < 4; ++round) {
    const uint32_t pre = rand_pre(bench);
    capture(bench, "capture " + std::to_string(round), kEnMatch, 0x3, 0x2, 0, pre,
            uint32_t(bench.rng()() % (kDepth - pre)), 100000);
    // Arm straight from DONE with the same configuration.
    bench.check(!bench.write(kCtrl, kEnMatch | kArm).pslverr, "re-arm from DONE refused");
    bench.check(bench.wait_state(kDone, 100000), "re-armed capture did not end");
    bench.readout("re-armed " + std::to_string(round));
  }
}

// Disarm in ARMED and in TRIGGERED; configuration is taken again in IDLE.
static void scenario_disarm(Bench& bench) {
  bench.stimulus = random_probe(bench, 5);
  bench.configure(kEnMatch | kArm, kWidthMask, 0xffffffffu & kWidthMask, 0, 1, 1);
  bench.idle(50);
  bench.check(!bench.write(kCtrl, kDisarm).pslverr, "disarm in ARMED refused");
  bench.check(bench.wait_state(kIdle, 3), "disarm in ARMED: not IDLE");
  // Disarming keeps the entries and STATUS: the capture that never triggered reads out (each
  // word compared with the model).
  bench.check((bench.read(kStatus).rdata >> 16) == bench.model().kept().size() &&
                  !bench.model().kept().empty(),
              "disarm in ARMED: STATUS lost the entries");
  for (unsigned index = 0; index < kDepth; ++index) {
    bench.read(kEntryBase + 8 * index);
    bench.read(kEntryBase + 8 * index + 4);
  }
  // A long POST and a slow probe keep the capture in TRIGGERED.
  const uint64_t at = bench.now() + 60 * bench.slow();
  bench.stimulus = [&bench, at](uint64_t cycle, uint32_t& probe, bool& ext) {
    if (bench.rng()() % 40 == 0) probe ^= 1u;
    ext = cycle == at;
  };
  bench.configure(kEnExt | kArm, 0, 0, 0, 1, kDepth - 2);
  bench.check(bench.wait_state(kTriggered, 400 * bench.slow()), "no TRIGGERED before the disarm");
  bench.idle(20);
  bench.check(!bench.write(kCtrl, kDisarm).pslverr, "disarm in TRIGGERED refused");
  bench.check(bench.wait_state(kIdle, 3), "disarm in TRIGGERED: not IDLE");
  bench.check(!bench.write(kMask, 0x1).pslverr, "MASK refused in IDLE after disarm");
  // Disarm in DONE.
  bench.stimulus = random_probe(bench, 2);
  capture(bench, "before disarm in DONE", kEnMatch, 0x1, 0x1, 0, 2, 2, 10000);
  bench.check(!bench.write(kCtrl, kDisarm).pslverr, "disarm in DONE refused");
  bench.check(bench.wait_state(kIdle, 3), "disarm in DONE: not IDLE");
  capture(bench, "after disarm", kEnMatch, 0x1, 0x1, 0, 2, 2, 10000);
}

// Refused writes: PSLVERR and nothing changes (the model checks both through later reads).
static void scenario_pslverr(Bench& bench) {
  bench.stimulus = random_probe(bench, 2);
  bench.configure(kEnMatch, 0x3, 0x1, 0x2, 1, 1);
  const uint32_t refused_addrs[] = {kStatus, kTrigPos, kEntryBase, kEntryBase + 4,
                                    kEntryBase + 8 * (kDepth - 1) + 4, 0x024, 0x040, 0x100, 0x7fc,
                                    0xffc};
  for (uint32_t addr : refused_addrs) {
    bench.check(bench.write(addr, 0xffffffffu).pslverr, "write not refused");
  }
  // Reads outside the map return 0 with no PSLVERR.
  const uint32_t unmapped[] = {0x024, 0x040, 0x100, 0x7fc};
  for (uint32_t addr : unmapped) {
    const Result res = bench.read(addr);
    bench.check(!res.pslverr && res.rdata == 0, "read outside the map not 0 without PSLVERR");
  }
  // WINDOW: pages of 256 entries, one page at DEPTH 256 or less.
  const uint32_t pages = kDepth > 256 ? kDepth / 256 : 1;
  bench.check(bench.write(kWindow, pages).pslverr, "WINDOW past the last page not refused");
  bench.check(!bench.write(kWindow, pages - 1).pslverr, "WINDOW last page refused");
  bench.check(!bench.write(kWindow, 0).pslverr, "WINDOW 0 refused");
  // s_paddr[1:0] is ignored: these land on MASK and MATCH.
  bench.check(!bench.write(kMask + 1, 0x5).pslverr, "MASK at offset 1 refused");
  bench.check(!bench.write(kMatch + 3, 0x4).pslverr, "MATCH at offset 3 refused");
  bench.read(kMask + 2);
  // Bits above WIDTH are ignored and read 0.
  bench.check(!bench.write(kEdge, 0xffffffffu).pslverr, "EDGE refused");
  bench.read(kEdge);
  static const unsigned kStrobes[] = {0x0, 0x1, 0x7, 0xe, 0x8};
  for (unsigned strb : kStrobes) {
    bench.check(bench.write(kMask, 0x0, strb).pslverr, "partial strobe not refused");
    bench.check(bench.write(kPre, 0x0, strb).pslverr, "partial strobe not refused");
  }
  bench.check(bench.write(kPre, kDepth - 1).pslverr, "PRE DEPTH-1 not refused");
  bench.check(bench.write(kPre, 0x10000 | 1).pslverr, "PRE with high bits not refused");
  bench.check(bench.write(kPost, kDepth - 1).pslverr, "POST not fitting PRE 1 not refused");
  bench.check(bench.write(kPost, kDepth | 1).pslverr, "POST with high bits not refused");
  bench.check(!bench.write(kPost, kDepth - 2).pslverr, "POST DEPTH-2 with PRE 1 refused");
  bench.check(bench.write(kPre, 2).pslverr, "PRE not fitting POST not refused");
  bench.check(!bench.write(kPost, 0).pslverr, "POST 0 refused");
  bench.check(!bench.write(kPre, kDepth - 2).pslverr, "PRE DEPTH-2 refused");
  bench.check(bench.write(kPost, 2).pslverr, "POST 2 with PRE DEPTH-2 not refused");
  // Every readable register reads back unchanged (compared with the model).
  const uint32_t regs[] = {kCtrl, kMask, kMatch, kEdge, kPre, kPost, kStatus, kTrigPos};
  for (uint32_t addr : regs) bench.read(addr);
  // While armed, configuration is refused, CTRL with arm too; disarm alone is taken.
  bench.configure(kEnMatch | kArm, 0x3, 0x1, 0x2, 1, 1);
  bench.stimulus = [](uint64_t, uint32_t& probe, bool& ext) {
    probe = 0;
    ext = false;
  };
  const uint32_t cfg_addrs[] = {kMask, kMatch, kEdge, kPre, kPost};
  for (uint32_t addr : cfg_addrs) bench.check(bench.write(addr, 0).pslverr, "write while ARMED");
  bench.check(bench.write(kCtrl, kEnExt).pslverr, "CTRL while ARMED not refused");
  bench.check(bench.write(kCtrl, kEnExt | kArm).pslverr, "arm while ARMED not refused");
  for (uint32_t addr : regs) bench.read(addr);
  // Disarm with arm: disarm wins, taken while ARMED; the enables stay as they were.
  bench.check(!bench.write(kCtrl, kDisarm | kArm | kEnEdge).pslverr, "disarm with arm refused");
  bench.check(bench.wait_state(kIdle, 3), "disarm with arm: not IDLE");
  for (uint32_t addr : regs) bench.read(addr);
  // In IDLE a CTRL write with disarm writes the enables too.
  bench.check(!bench.write(kCtrl, kDisarm | kEnEdge | kCombineAnd).pslverr, "disarm refused");
  for (uint32_t addr : regs) bench.read(addr);
}

// Reset in ARMED, in TRIGGERED, in DONE and in the middle of an APB transfer; each followed by a
// full capture.
static void scenario_reset(Bench& bench) {
  for (unsigned where = 0; where < 4; ++where) {
    const uint64_t at = bench.now() + 50 * bench.slow();
    bench.stimulus = [&bench, at](uint64_t cycle, uint32_t& probe, bool& ext) {
      if (bench.rng()() % 3 == 0) probe ^= uint32_t(bench.rng()());
      ext = cycle == at;
    };
    bench.configure(kEnExt | kArm, 0, 0, 0, 3, kDepth - 5);
    if (where == 1) bench.wait_state(kTriggered, 200 * bench.slow());
    if (where == 2) {
      bench.stimulus = random_probe(bench, 1);
      bench.wait_state(kDone, 5000);
    }
    if (where == 3) {
      // A readout read, reset in its ACCESS cycle.
      ApbRequest req;
      req.addr = kEntryBase + 4;
      bench.begin(req);
      bench.tick();
    }
    bench.idle(bench.rng()() % 5);
    bench.reset(1 + unsigned(bench.rng()() % 3));
    bench.check(bench.model().state() == kIdle, "model not IDLE after reset");
    bench.tick();
    bench.stimulus = random_probe(bench, 2);
    capture(bench, "after reset " + std::to_string(where), kEnMatch, 0x1, 0x1, 0, 4, 3, 10000);
  }
}

// Random configurations, probes and reads during the capture, several captures in a row.
static void scenario_random(Bench& bench) {
  for (unsigned round = 0; round < 24; ++round) {
    const unsigned period = 1 + unsigned(bench.rng()() % 6);
    const unsigned ext_period = 20 + unsigned(bench.rng()() % 400);
    bench.stimulus = [&bench, period, ext_period](uint64_t, uint32_t& probe, bool& ext) {
      if (bench.rng()() % period == 0) probe ^= uint32_t(bench.rng()()) & uint32_t(bench.rng()());
      ext = bench.rng()() % ext_period == 0;
    };
    uint32_t ctrl = (uint32_t(bench.rng()()) & (kEnMatch | kEnEdge | kCombineAnd)) | kEnExt;
    const uint32_t pre = rand_pre(bench);
    const uint32_t post = uint32_t(bench.rng()() % (kDepth - pre));
    bench.configure(ctrl | kArm, uint32_t(bench.rng()()) & uint32_t(bench.rng()()),
                    uint32_t(bench.rng()()), uint32_t(bench.rng()()) & uint32_t(bench.rng()()),
                    pre, post);
    // STATUS, TRIG_POS and entry reads during the capture, compared with the model.
    for (unsigned index = 0; index < 400 && bench.model().state() != kDone; ++index) {
      const unsigned pick = unsigned(bench.rng()() % 8);
      if (pick == 0) bench.read(kStatus);
      else if (pick == 1) bench.read(kTrigPos);
      else if (pick == 2) bench.read(kEntryBase + 8 * unsigned(bench.rng()() % kDepth) +
                                     4 * unsigned(bench.rng()() % 2));
      else bench.tick();
    }
    if (bench.model().state() != kDone && (ctrl & kCombineAnd)) {
      bench.check(!bench.write(kCtrl, kDisarm).pslverr, "disarm refused");
      continue;
    }
    bench.check(bench.wait_state(kDone, 200000), "random capture did not end");
    bench.readout("random " + std::to_string(round));
  }
}

// A probe that holds before cycle from, then counts up by one every cycle from base, and holds
// again after cycle until.
struct Ramp {
  uint64_t from = ~0ull;
  uint64_t until = ~0ull;
  uint32_t base = 0;
  uint32_t hold = 0;
};
static std::function<void(uint64_t, uint32_t&, bool&)> ramp_probe(std::shared_ptr<Ramp> ramp) {
  return [ramp](uint64_t cycle, uint32_t& probe, bool& ext) {
    ext = false;
    if (cycle < ramp->from) {
      probe = ramp->hold;
      return;
    }
    const uint64_t at = cycle < ramp->until ? cycle : ramp->until;
    probe = ramp->base + uint32_t(at - ramp->from);
  };
}

// STATUS (DONE), TRIG_POS and the entries read out against values worked out from the page by
// hand; each entry's delta is given as its true cycle count. The bench compares every read with
// the model as well.
static void expect_capture(Bench& bench, const std::string& what, const std::vector<Entry>& want,
                           unsigned trig, uint32_t stamp) {
  const uint32_t delta_max = (1u << kDeltaW) - 1u;
  bool overflow = false;
  for (const Entry& entry : want) overflow = overflow || entry.delta > delta_max;
  const uint32_t status = bench.read(kStatus).rdata;
  const uint32_t want_status = kDone | (overflow ? 1u << 4 : 0u) | (uint32_t(want.size()) << 16);
  char text[160];
  std::snprintf(text, sizeof text, "%s: STATUS 0x%08x, expected 0x%08x", what.c_str(), status,
                want_status);
  bench.check(status == want_status, text);
  const uint32_t pos = bench.read(kTrigPos).rdata;
  std::snprintf(text, sizeof text, "%s: TRIG_POS 0x%08x, expected 0x%08x", what.c_str(), pos,
                trig | (stamp << 16));
  bench.check(pos == (trig | (stamp << 16)), text);
  for (unsigned index = 0; index <= want.size() && index < kDepth; ++index) {
    const uint32_t lo = bench.read(kEntryBase + 8 * index).rdata;
    const uint32_t hi = bench.read(kEntryBase + 8 * index + 4).rdata;
    uint32_t want_lo = 0, want_hi = 0;
    if (index < want.size()) {
      want_lo = want[index].sample & kWidthMask;
      want_hi = (want[index].delta > delta_max ? delta_max : want[index].delta) |
                (want[index].mark ? 1u << 31 : 0u);
    }
    std::snprintf(text, sizeof text, "%s: entry %u reads 0x%08x 0x%08x, expected 0x%08x 0x%08x",
                  what.c_str(), index, lo, hi, want_lo, want_hi);
    bench.check(lo == want_lo && hi == want_hi, text);
  }
}

// A capture that triggers and finishes while a transfer's phases are held, pclken high once
// every K cycles (K at least 4): each write is taken once, at its ACCESS edge, with the busy
// check of that edge. Every transfer here starts straight after an APB edge e, so its SETUP edge
// is e + K and its ACCESS edge e + 2K.
static void scenario_held(Bench& bench) {
  const uint64_t k = bench.apb().period();
  if (bench.apb().random_pclken() || k < 4) {
    bench.check(false, "held: needs pclken high once every K cycles, K at least 4");
    return;
  }
  const uint32_t v = 0x40;
  auto ramp = std::make_shared<Ramp>();
  ramp->hold = 0x10;
  bench.stimulus = ramp_probe(ramp);
  bench.check(!bench.write(kPost, 0).pslverr, "POST 0 refused");
  bench.check(!bench.write(kPre, 4).pslverr, "PRE 4 refused");
  bench.check(!bench.write(kPost, 1).pslverr, "POST 1 refused");
  bench.check(!bench.write(kMask, kWidthMask).pslverr, "MASK refused");
  bench.check(!bench.write(kMatch, v).pslverr, "MATCH refused");

  // A: arm with CTRL 0x11, the probe stepping by one every cycle and reaching v two cycles after
  // the first armed cycle, the cycle after the arm's ACCESS edge: trigger there, the POST entry
  // in the next cycle, DONE from the one after.
  uint64_t edge = bench.completed_at();
  uint64_t first = edge + 2 * k + 1;
  ramp->from = edge + 1;
  ramp->base = v - 2 - uint32_t(first - ramp->from);
  bench.begin(Bench::write_req(kCtrl, kArm | kEnMatch));
  Result res = bench.finish();
  bench.check(!res.pslverr, "A: arm answered PSLVERR");
  bench.check(bench.completed_at() + 1 == first, "A: arm's ACCESS edge not 2K cycles on");
  bench.check(bench.state_at_access() == kIdle, "A: not IDLE at the arm's ACCESS edge");
  for (unsigned offset = 0; offset <= 5; ++offset) {
    const unsigned want = offset < 3 ? kArmed : offset == 3 ? kTriggered : kDone;
    bench.check(bench.dut_state() == want, "A: state " + std::to_string(bench.dut_state()) +
                                               " in armed cycle " + std::to_string(offset) +
                                               ", expected " + std::to_string(want));
    bench.tick();
  }
  expect_capture(bench, "A", {{v - 2, 0, false}, {v - 1, 1, false}, {v, 1, true}, {v + 1, 1, false}},
                 2, 2);
  bench.readout("A: arm held over K cycles per phase");
  bench.check_arm_count("A");

  // B: arm again from DONE, then at once a MATCH write: its SETUP edge finds the capture ARMED,
  // and in its held ACCESS the capture triggers (first ACCESS cycle) and finishes, so its ACCESS
  // edge finds DONE and takes it.
  edge = bench.completed_at();
  bench.check(bench.now() == edge + 1, "B: not straight after an APB edge");
  first = edge + 2 * k + 1;
  const uint64_t trig_b = first + k;
  ramp->from = edge + 1;
  ramp->base = v - uint32_t(trig_b - ramp->from);
  bench.begin(Bench::write_req(kCtrl, kArm | kEnMatch));
  res = bench.finish();
  bench.check(!res.pslverr, "B: arm from DONE answered PSLVERR");
  const uint32_t other = 0x5a & kWidthMask;
  bench.begin(Bench::write_req(kMatch, other));
  res = bench.finish();
  bench.check(!res.pslverr, "B: MATCH write whose ACCESS edge finds DONE answered PSLVERR");
  bench.check(bench.state_at_setup() == kArmed, "B: not ARMED at the MATCH write's SETUP edge");
  bench.check(bench.state_at_access() == kDone, "B: not DONE at the MATCH write's ACCESS edge");
  bench.check(bench.read(kMatch).rdata == other, "B: MATCH not taken");
  // PRE 4 of the entries stepping by one, the trigger entry, the POST entry.
  std::vector<Entry> want_b;
  for (uint32_t back = 4; back >= 1; --back) want_b.push_back({v - back, 1, false});
  if (k == 4) want_b[0].delta = 0;
  want_b.push_back({v, 1, true});
  want_b.push_back({v + 1, 1, false});
  expect_capture(bench, "B", want_b, 4, uint32_t(k));
  bench.readout("B: capture within a held ACCESS");
  bench.check_arm_count("B");

  // D: arm, then at once a second arm: its SETUP edge finds TRIGGERED, its ACCESS edge DONE, so
  // it is taken there, once, and a new capture starts after it.
  bench.check(!bench.write(kMatch, v).pslverr, "D: MATCH refused in DONE");
  edge = bench.completed_at();
  first = edge + 2 * k + 1;
  const uint64_t trig_d = edge + 3 * k - 1;
  const uint64_t first2 = edge + 4 * k + 1;
  ramp->from = edge + 1;
  ramp->base = v - uint32_t(trig_d - ramp->from);
  ramp->until = first2 - 1;
  const uint32_t held = ramp->base + uint32_t(ramp->until - ramp->from);
  bench.begin(Bench::write_req(kCtrl, kArm | kEnMatch));
  res = bench.finish();
  bench.check(!res.pslverr, "D: first arm answered PSLVERR");
  bench.begin(Bench::write_req(kCtrl, kArm | kEnMatch));
  res = bench.finish();
  bench.check(!res.pslverr, "D: arm whose ACCESS edge finds DONE answered PSLVERR");
  bench.check(bench.state_at_setup() == kTriggered, "D: not TRIGGERED at the second arm's SETUP");
  bench.check(bench.state_at_access() == kDone, "D: not DONE at the second arm's ACCESS edge");
  bench.check(bench.now() == first2 && bench.dut_state() == kArmed, "D: second arm not taken");
  bench.check_arm_count("D");
  // The new capture: the probe holds, then v (the trigger) and v + 1 (the POST entry).
  auto ramp2 = std::make_shared<Ramp>();
  ramp2->hold = held;
  ramp2->from = first2 + 20;
  ramp2->base = v;
  bench.stimulus = ramp_probe(ramp2);
  bench.check(bench.wait_state(kDone, 40), "D: second capture did not end");
  expect_capture(bench, "D", {{held, 0, false}, {v, 20, true}, {v + 1, 1, false}}, 1, 20);
  bench.readout("D: arm taken at an ACCESS edge in DONE");

  // C: the arm as an APB slave that acts in every ACCESS cycle would see it: the probe reaches
  // v two cycles after that slave's first armed cycle (the one after the first ACCESS cycle),
  // steps once more and holds. Taken at the ACCESS edge, the capture starts after that and sees
  // no match until the probe returns to v.
  edge = bench.completed_at();
  first = edge + 2 * k + 1;
  const uint64_t early = edge + k + 2;
  auto ramp3 = std::make_shared<Ramp>();
  ramp3->hold = held;
  ramp3->from = early;
  ramp3->base = v - 2;
  ramp3->until = early + 3;
  bench.stimulus = ramp_probe(ramp3);
  bench.begin(Bench::write_req(kCtrl, kArm | kEnMatch));
  res = bench.finish();
  bench.check(!res.pslverr, "C: arm answered PSLVERR");
  bench.idle(30);
  bench.check(bench.dut_state() == kArmed, "C: not ARMED with no match since the ACCESS edge");
  const uint32_t status = bench.read(kStatus).rdata;
  bench.check(status == (kArmed | (1u << 16)), "C: STATUS not ARMED with one entry");
  const uint32_t pos = bench.read(kTrigPos).rdata;
  bench.check(pos == uint32_t((bench.setup_at() - first) << 16),
              "C: TRIG_POS not the running count from the first armed cycle");
  auto ramp4 = std::make_shared<Ramp>();
  ramp4->hold = v + 1;
  ramp4->from = bench.now() + 10;
  ramp4->base = v;
  bench.stimulus = ramp_probe(ramp4);
  const uint64_t trig_c = ramp4->from;
  bench.check(bench.wait_state(kDone, 40), "C: capture did not end");
  expect_capture(bench, "C", {{v + 1, 0, false}, {v, uint32_t(trig_c - first), true},
                              {v + 1, 1, false}},
                 1, uint32_t(trig_c - first));
  bench.readout("C: arm taken at its ACCESS edge only");
  bench.check_arm_count("C");
}

// Reset between APB edges and at one, in each phase of a transfer and during a capture, with the
// master's pins as they were: the transfer is dropped and nothing it carried takes effect, every
// register reads 0, PREADY is high; each followed by a capture.
static void scenario_reset_edge(Bench& bench) {
  if (bench.apb().max_gap() < 2) {
    bench.check(false, "reset_edge: needs cycles with pclken low");
    return;
  }
  struct Case {
    const char* what;
    bool transfer;
    bool write;
    uint32_t addr;
    uint32_t data;
    ApbMaster::Phase phase;
    unsigned waits;
    bool at_edge;
    unsigned cycles;
    uint32_t arm;  // 0, kArm: ARMED, kArm | kEnExt: TRIGGERED
  };
  const uint32_t entry = kEntryBase + 8;
  const Case cases[] = {
      {"arm, ACCESS between edges", true, true, kCtrl, kArm | kEnMatch, ApbMaster::kAccess, 0,
       false, 1, 0},
      {"arm, at its ACCESS edge", true, true, kCtrl, kArm | kEnMatch, ApbMaster::kAccess, 0, true,
       1, 0},
      {"PRE write, SETUP between edges", true, true, kPre, 3, ApbMaster::kSetup, 0, false, 1, 0},
      {"WINDOW write, ACCESS edge, two cycles", true, true, kWindow, 0, ApbMaster::kAccess, 0,
       true, 2, 0},
      {"ENTRY read, SETUP between edges", true, false, entry, 0, ApbMaster::kSetup, 0, false, 1,
       0},
      {"ENTRY read, at its SETUP edge", true, false, entry, 0, ApbMaster::kSetup, 0, true, 1, 0},
      {"ENTRY read, wait state between edges", true, false, entry, 0, ApbMaster::kAccess, 0, false,
       1, 0},
      {"ENTRY read, at its wait state's edge", true, false, entry + 4, 0, ApbMaster::kAccess, 0,
       true, 1, 0},
      {"ENTRY read, second ACCESS between edges", true, false, entry + 4, 0, ApbMaster::kAccess, 1,
       false, 1, 0},
      {"disarm in ARMED, ACCESS between edges", true, true, kCtrl, kDisarm, ApbMaster::kAccess, 0,
       false, 1, kArm},
      {"ARMED, between edges, three cycles", false, false, 0, 0, ApbMaster::kIdlePhase, 0, false, 3,
       kArm},
      {"TRIGGERED, MASK write, ACCESS between edges", true, true, kMask, 1, ApbMaster::kAccess, 0,
       false, 1, kArm | kEnExt},
  };
  for (const Case& item : cases) {
    const std::string what = item.what;
    // Configuration that a reset must clear; ext held high and a constant probe keep a capture
    // TRIGGERED (POST not reached), ext low keeps it ARMED.
    const bool ext_high = item.arm & kEnExt;
    bench.stimulus = [ext_high](uint64_t, uint32_t& probe, bool& ext) {
      probe = 0x3;
      ext = ext_high;
    };
    // A disarm takes the capture of the case before from DONE to IDLE.
    bench.configure(kEnExt | (item.arm ? item.arm : kDisarm), 0x3, 0x1, 0x2, 2, 3);
    bench.check(!bench.write(kWindow, 0).pslverr, what + ": WINDOW refused");
    if (item.arm) bench.idle(4);
    const unsigned want_state = item.arm == 0 ? kIdle : ext_high ? kTriggered : kArmed;
    bench.check(bench.dut_state() == want_state, what + ": not in the state planned");
    if (item.transfer) {
      ApbRequest req;
      req.write = item.write;
      req.addr = item.addr;
      req.data = item.data;
      bench.begin(req);
    }
    // Run to the planned cycle: the phase on the pins, pclken high or low, the waits so far. A
    // random pclken may hold a phase for one cycle only: then the transfer is made again.
    bool found = false;
    for (unsigned index = 0; index < 400 && !found; ++index) {
      ApbMaster& apb = bench.apb();
      found = apb.phase() == item.phase && apb.pclken() == item.at_edge &&
              (!item.transfer || apb.waits() == item.waits);
      if (found) break;
      bench.tick();
      if (item.transfer && !apb.busy()) {
        ApbRequest req;
        req.write = item.write;
        req.addr = item.addr;
        req.data = item.data;
        // An arm that was taken is undone first, so that the next one finds the state planned.
        if (item.write && item.addr == kCtrl && (item.data & kArm))
          bench.check(!bench.write(kCtrl, kDisarm).pslverr, what + ": disarm refused");
        bench.begin(req);
      }
    }
    bench.check(found, what + ": the planned cycle never came");
    bench.reset_in_flight(item.cycles);
    bench.check(bench.model().state() == kIdle, what + ": model not IDLE after reset");
    bench.tick();
    bench.check(bench.dut_state() == kIdle, what + ": not IDLE after reset");
    // Every register 0 after reset (Register details), each read compared with the model too.
    const uint32_t regs[] = {kCtrl, kMask, kMatch, kEdge, kPre, kPost, kStatus, kTrigPos, kWindow};
    for (uint32_t addr : regs)
      bench.check(bench.read(addr).rdata == 0, what + ": register not 0 after reset");
    bench.stimulus = random_probe(bench, 2);
    capture(bench, "after reset: " + what, kEnMatch, 0x1, 0x1, 0, 4, 3, 10000);
  }
  bench.check_arm_count("reset between APB edges");
}

// Every write takes effect once, at its ACCESS edge: random writes to every writable register,
// each read back and compared with the values taken (worked out here from the page) as well as
// with the model; arms from IDLE and from DONE whose captures end within the next transfer's
// held phases, each entering ARMED exactly once.
static void scenario_once(Bench& bench) {
  const uint32_t pages = kDepth > 256 ? kDepth / 256 : 1;
  // The values taken so far; every register 0 after reset.
  uint32_t ctrl = 0, mask = 0, match = 0, edge = 0, pre = 0, post = 0, window = 0;
  bool armed_now = false;
  for (unsigned round = 0; round < 60; ++round) {
    const unsigned pick = unsigned(bench.rng()() % 10);
    bench.stimulus = random_probe(bench, 2);
    if (pick < 7) {
      // One register write in IDLE or DONE.
      static const uint32_t kAddrs[] = {kMask, kMatch, kEdge, kPre, kPost, kWindow, kCtrl};
      const uint32_t addr = kAddrs[pick];
      uint32_t value = uint32_t(bench.rng()());
      if (addr == kPre || addr == kPost) value = uint32_t(bench.rng()() % (kDepth + 2));
      if (addr == kWindow) value = uint32_t(bench.rng()() % (pages + 1));
      if (addr == kCtrl) value &= kCtrlCfgBits;
      bool fits = true;
      if (addr == kPre) fits = value <= kDepth - 2 && post <= kDepth - 1 - value;
      if (addr == kPost) fits = value <= kDepth - 1 - pre;
      if (addr == kWindow) fits = value < pages;
      const Result res = bench.write(addr, value);
      bench.check(res.pslverr == !fits, "write answer not as the page's rules give");
      if (!res.pslverr) {
        switch (addr) {
          case kMask: mask = value & kWidthMask; break;
          case kMatch: match = value & kWidthMask; break;
          case kEdge: edge = value & kWidthMask; break;
          case kPre: pre = value; break;
          case kPost: post = value; break;
          case kWindow: window = value; break;
          default: ctrl = value & kCtrlCfgBits; break;
        }
      }
      const uint32_t want = addr == kMask ? mask : addr == kMatch ? match : addr == kEdge ? edge
                          : addr == kPre ? pre : addr == kPost ? post : addr == kWindow ? window
                                                                                         : ctrl;
      bench.check(bench.read(addr).rdata == want, "read-back not the value taken");
    } else if (pick < 9) {
      // Arm from IDLE or DONE with ext high: the trigger in the second armed cycle, DONE two
      // cycles later when POST is 0; at once a write of WINDOW, whose phases span that capture.
      if (post != 0) {
        bench.check(!bench.write(kPost, 0).pslverr, "POST 0 refused");
        post = 0;
      }
      bench.stimulus = [](uint64_t, uint32_t& probe, bool& ext) {
        probe = 0x1;
        ext = true;
      };
      const uint64_t before = bench.armed_entries();
      const Result res = bench.write(kCtrl, kArm | kEnExt);
      bench.check(!res.pslverr, "arm refused in IDLE or DONE");
      ctrl = kEnExt;
      bench.begin(Bench::write_req(kWindow, 0));
      bench.check(!bench.finish().pslverr, "WINDOW 0 refused");
      window = 0;
      bench.check(bench.wait_state(kDone, 20), "capture with ext held did not end");
      bench.check(bench.armed_entries() == before + 1, "one arm entered ARMED " +
                                                           std::to_string(bench.armed_entries() -
                                                                          before) +
                                                           " times");
      armed_now = true;
    } else {
      bench.read(kStatus);
      bench.read(kTrigPos);
    }
    bench.check_arm_count("round " + std::to_string(round));
  }
  // The last capture's entries, each compared with the model.
  if (armed_now)
    for (unsigned index = 0; index < kDepth; ++index) {
      bench.read(kEntryBase + 8 * index);
      bench.read(kEntryBase + 8 * index + 4);
    }
  const uint32_t regs[] = {kCtrl, kMask, kMatch, kEdge, kPre, kPost, kWindow};
  const uint32_t wants[] = {ctrl, mask, match, edge, pre, post, window};
  for (unsigned index = 0; index < 7; ++index)
    bench.check(bench.read(regs[index]).rdata == wants[index], "final read-back");
}

int main(int argc, char** argv) {
  // Line-buffered, so that the log keeps every message up to a crash.
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  // Verilator's own +arguments may come anywhere.
  std::vector<std::string> args;
  for (int index = 1; index < argc; ++index)
    if (argv[index][0] != '+') args.push_back(argv[index]);
  if (args.size() < 3 || args.size() > 4) {
    std::printf("usage: %s <scenario> <seed> <test name> [pclken=K|pclken=random]\n", argv[0]);
    return 2;
  }
  const std::string scenario = args[0];
  const uint64_t seed = std::stoull(args[1]);
  const std::string name = args[2];
  Bench bench(seed, argc, argv);
  // pclken: high in every cycle unless the test gives K or a random pattern.
  std::string pclken_text = "1";
  if (args.size() == 4) {
    const std::string arg = args[3];
    if (arg.rfind("pclken=", 0) != 0) {
      std::printf("unknown argument %s\n", arg.c_str());
      return 2;
    }
    pclken_text = arg.substr(7);
    if (pclken_text == "random") {
      bench.apb().set_random();
    } else {
      const unsigned period = unsigned(std::stoul(pclken_text));
      if (period < 1) {
        std::printf("pclken period must be 1 or more\n");
        return 2;
      }
      bench.apb().set_period(period);
    }
  }
  std::printf("%s: WIDTH %u DEPTH %u DELTA_W %u, scenario %s, seed %llu, pclken %s\n",
              name.c_str(), kWidth, kDepth, kDeltaW, scenario.c_str(), (unsigned long long)seed,
              pclken_text.c_str());
  bench.reset(3);
  if (scenario == "match") scenario_match(bench);
  else if (scenario == "edge") scenario_edge(bench);
  else if (scenario == "ext") scenario_ext(bench);
  else if (scenario == "combine") scenario_combine(bench);
  else if (scenario == "none") scenario_none(bench);
  else if (scenario == "window") scenario_window(bench);
  else if (scenario == "saturate") scenario_saturate(bench);
  else if (scenario == "rearm") scenario_rearm(bench);
  else if (scenario == "disarm") scenario_disarm(bench);
  else if (scenario == "pslverr") scenario_pslverr(bench);
  else if (scenario == "reset") scenario_reset(bench);
  else if (scenario == "random") scenario_random(bench);
  else if (scenario == "held") scenario_held(bench);
  else if (scenario == "reset_edge") scenario_reset_edge(bench);
  else if (scenario == "once") scenario_once(bench);
  else bench.check(false, "unknown scenario " + scenario);
  bench.idle(4);
  bench.check_arm_count("end of test");
  std::printf("%llu cycles, %u errors\n", (unsigned long long)bench.now(), bench.errors());
  if (bench.errors() || bench.watchdog() || Verilated::gotError()) {
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
