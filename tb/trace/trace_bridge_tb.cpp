// System test of zdma_apb_bridge with zdma_trace on its first APB slave, both checkers bound. An
// AHB-Lite master runs single NONSEQ transfers with pclken high once every K cycles or at random;
// every cycle the bridge's pins are compared with its cycle model and the trace's APB answers with
// the trace page's APB timing; every response and entry is compared with the trace's reference
// model, which takes a write at its ACCESS edge and gives read data as at the SETUP edge.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../apb_bridge/bridge_model.h"
#include "../coverage_dump.h"
#include "Vzdma_trace_bridge_sys.h"
#include "trace_model.h"
#include "verilated.h"

namespace {

using trace_tb::Access;
using trace_tb::TraceModel;

// The wrapper's build: the bridge and the trace at their defaults.
const unsigned kNapb = 4;
const unsigned kWidth = 32;
const unsigned kDepth = 64;
const unsigned kDeltaW = 16;
const uint32_t kRegionBase = 0x40000000u;
const uint32_t kRegionSize = 0x1000u;
// The trace is APB slave 0, so its registers sit at the start of the default map.
const unsigned kTraceSlave = 0;
const uint32_t kTraceBase = kRegionBase + kTraceSlave * kRegionSize;
const uint32_t kOffsetMask = kRegionSize - 1;

const unsigned kTransIdle = 0;
const unsigned kTransNonseq = 2;
const unsigned kSizeByte = 0;
const unsigned kSizeHalf = 1;
const unsigned kSizeWord = 2;
const unsigned kHprotData = 3;

// The scenario of the first part: PRE 4, POST 1, and a probe that reaches MATCH two cycles after
// the first armed cycle, so the capture keeps four entries with the trigger at index 2.
const uint32_t kScenarioPre = 4;
const uint32_t kScenarioPost = 1;
const uint32_t kRampLead = 2;
const size_t kScenarioEntries = 4;
const unsigned kScenarioTrigIndex = 2;
const unsigned kStatusPolls = 16;
const unsigned kRandomTransfers = 300;
const unsigned kRandomProbeValues = 8;
const unsigned kRandomGapMax = 8;
const unsigned kMaxIdleGap = 3;

// A data phase here lasts at most 4K + 1 cycles with K up to 8: up to K to a write's SETUP edge,
// SETUP and ACCESS, one APB wait state, PSLVERR's second ERROR cycle. Anything longer is a hang.
const uint64_t kDataPhaseLimit = 64;
const uint64_t kCycleLimit = 200000;
const unsigned kErrorPrintLimit = 40;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

struct Transfer {
  uint32_t addr = 0;
  bool write = false;
  unsigned size = kSizeWord;
  unsigned prot = kHprotData;
  uint32_t data = 0;
  // Idle cycles between the previous address phase and this one.
  unsigned gap = 0;
  // Results.
  uint64_t accept_cycle = 0;
  bool error = false;
  uint32_t rdata = 0;
};

// The trace's answer that the page gives for one cycle of its APB slave.
struct TraceAnswer {
  bool pready = true;
  bool pslverr = false;
  uint32_t prdata = 0;
};

// The answer of one transfer as the models give it.
struct Expect {
  bool valid = false;
  bool error = false;
  uint32_t rdata = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv, unsigned pclken_k, unsigned pclken_phase, uint64_t seed)
      : context_(new VerilatedContext),
        rng_(seed),
        map_(default_map()),
        bridge_(map_),
        trace_(kWidth, kDepth, kDeltaW),
        pclken_k_(pclken_k),
        pclken_phase_(pclken_phase) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vzdma_trace_bridge_sys(context_.get()));
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }
  ~Bench() {
    dut_->final();
    zdma_write_coverage(context_.get());
  }

  std::mt19937_64& rng() { return rng_; }
  const TraceModel& trace() const { return trace_; }
  unsigned errors() const { return errors_; }
  uint64_t now() const { return cycle_; }
  unsigned dut_arms() const { return dut_arms_; }
  unsigned model_arms() const { return model_arms_; }
  unsigned trace_refusals() const { return trace_refusals_; }
  unsigned bridge_refusals() const { return bridge_refusals_; }
  unsigned trace_accesses() const { return trace_accesses_; }
  unsigned transfers_done() const { return transfers_done_; }
  void set_verbose(bool verbose) { verbose_ = verbose; }
  void set_idle_noise(bool noise) { idle_noise_ = noise; }

  // The probe holds match - kRampLead, then steps by one a cycle from the first cycle in which
  // the trace shows ARMED on its state pin (the model must show ARMED in that same cycle), so it
  // equals match kRampLead cycles after arming.
  void start_ramp_probe(uint32_t match) {
    random_probe_ = false;
    ramp_waiting_ = true;
    ramp_started_ = false;
    ramp_base_ = match - kRampLead;
  }
  void start_random_probe() { random_probe_ = true; }

  void check(bool ok, const std::string& what) {
    if (ok) return;
    if (errors_ < kErrorPrintLimit)
      std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    ++errors_;
  }

  void reset(unsigned cycles) {
    for (unsigned index = 0; index < cycles; ++index) tick(false);
  }

  // Runs the transfers in order, each address phase presented as soon as its gap allows (with
  // no gap, during the previous data phase), and returns them with their results.
  std::vector<Transfer> run(const std::vector<Transfer>& transfers) {
    for (const Transfer& transfer : transfers) push(transfer);
    finished_.clear();
    while (!queue_.empty() || data_phase_) tick(true);
    return finished_;
  }
  Transfer run_one(const Transfer& transfer) { return run({transfer}).front(); }

 private:
  static BridgeMap default_map() {
    BridgeMap map;
    for (unsigned index = 0; index < kNapb; ++index) {
      map.base.push_back(kRegionBase + index * kRegionSize);
      map.size.push_back(kRegionSize);
    }
    return map;
  }

  void push(const Transfer& transfer) {
    if (queue_.empty()) {
      const uint64_t from = std::max<uint64_t>(last_accept_ + 1, cycle_);
      present_from_ = from + transfer.gap;
    }
    queue_.push_back(transfer);
  }

  bool pclken_now() {
    if (pclken_k_ > 0) return cycle_ % pclken_k_ == pclken_phase_;
    if (cycle_ < random_edge_) return false;
    random_edge_ = cycle_ + 1 + rng_() % kRandomGapMax;
    return true;
  }

  uint32_t probe_now(bool rst_n, unsigned pin_state) {
    if (random_probe_) {
      // Few values, so that random MATCH and EDGE settings trigger now and then.
      if (rng_() % 3 == 0) probe_ = uint32_t(rng_() % kRandomProbeValues);
      if (rng_() % 64 == 0) probe_ = uint32_t(rng_());
      return probe_;
    }
    if (rst_n && ramp_waiting_ && !ramp_started_ && pin_state == trace_tb::kArmed) {
      ramp_started_ = true;
      ramp_start_ = cycle_;
    }
    probe_ = ramp_started_ ? ramp_base_ + uint32_t(cycle_ - ramp_start_) : ramp_base_;
    return probe_;
  }

  bool ext_now() { return random_probe_ && rng_() % 64 == 0; }

  // The trace page's APB timing, from the model's APB pins: PREADY low through the first ACCESS
  // phase of an ENTRY read up to its first ACCESS edge, read data as decided at the SETUP edge,
  // a write's PSLVERR from the model at the ACCESS edge.
  TraceAnswer trace_answer(const CycleOut& pins) const {
    TraceAnswer answer;
    const bool selected = (pins.psel >> kTraceSlave) & 1u;
    const bool access = selected && pins.penable;
    answer.pready = !(access && entry_wait_);
    answer.prdata = setup_rdata_;
    if (access && pins.pwrite) answer.pslverr = trace_.respond(trace_access(pins)).pslverr;
    return answer;
  }

  static Access trace_access(const CycleOut& pins) {
    Access acc;
    acc.valid = true;
    acc.write = pins.pwrite;
    acc.addr = pins.paddr & kOffsetMask;
    acc.wdata = pins.pwdata;
    acc.strb = pins.pstrb;
    return acc;
  }

  void tick(bool rst_n) {
    if (cycle_ >= kCycleLimit) {
      check(false, "cycle watchdog: the test ran over its cycle limit");
      stop();
    }
    const bool pclken = pclken_now();
    // The state pin is a register: this cycle's state, before any input of the cycle.
    const unsigned pin_state = dut_->trace_state;
    const uint32_t probe = probe_now(rst_n, pin_state);
    const bool ext = ext_now();

    CycleIn in;
    in.rst_n = rst_n;
    in.pclken = pclken;
    const bool present = rst_n && !queue_.empty() && cycle_ >= present_from_;
    if (present) {
      const Transfer& next = queue_.front();
      in.hsel = true;
      in.haddr = next.addr;
      in.htrans = kTransNonseq;
      in.hwrite = next.write;
      in.hsize = next.size;
      in.hprot = next.prot;
    } else {
      in.hsel = idle_noise_ && (rng_() & 1);
      in.haddr = uint32_t(rng_());
      in.htrans = kTransIdle;
      in.hwrite = rng_() & 1;
      in.hsize = unsigned(rng_() % 3);
      in.hprot = unsigned(rng_() % 16);
    }
    in.hwdata = data_phase_ && dp_.write ? dp_.data : uint32_t(rng_());

    dut_->rst_n = rst_n;
    dut_->s_hsel = in.hsel;
    dut_->s_haddr = in.haddr;
    dut_->s_htrans = in.htrans;
    dut_->s_hwrite = in.hwrite;
    dut_->s_hsize = in.hsize;
    dut_->s_hburst = 0;
    dut_->s_hprot = in.hprot;
    dut_->s_hwdata = in.hwdata;
    dut_->pclken = pclken;
    dut_->probe = probe;
    dut_->ext_trig = ext;
    dut_->s_hready = 1;
    dut_->eval();
    // The bridge is the bus's only slave: HREADY is its HREADYOUT.
    in.hready = dut_->s_hreadyout;
    dut_->s_hready = in.hready;
    dut_->eval();

    // The models' view of this cycle: the bridge's APB pins are registers, so the trace's
    // answer follows from them before the bridge's response is computed.
    in.pready.assign(kNapb, true);
    in.pslverr.assign(kNapb, false);
    in.prdata.assign(kNapb, 0);
    const CycleOut pins = bridge_.outputs(in);
    const TraceAnswer answer = trace_answer(pins);
    in.pready[kTraceSlave] = answer.pready;
    in.pslverr[kTraceSlave] = answer.pslverr;
    in.prdata[kTraceSlave] = answer.prdata;
    const CycleOut want = bridge_.outputs(in);
    const bool selected = (pins.psel >> kTraceSlave) & 1u;
    const bool setup_edge = selected && !pins.penable && pclken;
    const bool access = selected && pins.penable;
    const bool access_edge = access && pclken;

    const bool compare = rst_n && model_valid_;
    if (compare) compare_pins(want, answer, access, access_edge);
    if (compare) count_arms(pin_state);

    Access acc;
    if (rst_n) {
      if (setup_edge) {
        // Read data and the readout's wait state are decided here, before this cycle's capture.
        Access read = trace_access(pins);
        setup_rdata_ = pins.pwrite ? 0 : trace_.respond(read).rdata;
        entry_wait_ = !pins.pwrite && (read.addr >= trace_tb::kEntryBase);
      }
      if (access_edge && answer.pready) {
        acc = trace_access(pins);
        s0_expect_.valid = true;
        s0_expect_.error = answer.pslverr;
        s0_expect_.rdata = pins.pwrite ? 0 : answer.prdata;
        ++trace_accesses_;
        if (answer.pslverr) ++trace_refusals_;
      } else if (access_edge) {
        entry_wait_ = false;
      }
      bookkeeping(in, present);
    } else {
      drop_for_reset();
    }

    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    bridge_.step(in);
    trace_.step(rst_n, probe, ext, acc);
    if (!rst_n) model_valid_ = true;
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void compare_pins(const CycleOut& want, const TraceAnswer& answer, bool access,
                    bool access_edge) {
    CycleOut seen;
    seen.hreadyout = dut_->s_hreadyout;
    seen.hresp = dut_->s_hresp;
    seen.psel = dut_->m_psel;
    seen.penable = dut_->m_penable;
    seen.paddr = dut_->m_paddr;
    seen.pwrite = dut_->m_pwrite;
    seen.pwdata = dut_->m_pwdata;
    seen.pstrb = dut_->m_pstrb;
    seen.pprot = dut_->m_pprot;
    // HRDATA means something only when a read completes; the transfer check compares it.
    seen.hrdata = want.hrdata;
    if (!(seen == want)) {
      char text[400];
      std::snprintf(text, sizeof text,
                    "bridge pins differ from the models: hreadyout %d/%d hresp %d/%d psel %x/%x "
                    "penable %d/%d paddr %08x/%08x pwrite %d/%d pwdata %08x/%08x pstrb %x/%x "
                    "pprot %x/%x (design/model)",
                    seen.hreadyout, want.hreadyout, seen.hresp, want.hresp, seen.psel, want.psel,
                    seen.penable, want.penable, seen.paddr, want.paddr, seen.pwrite, want.pwrite,
                    seen.pwdata, want.pwdata, seen.pstrb, want.pstrb, seen.pprot, want.pprot);
      check(false, text);
    }
    check(dut_->trace_state == trace_.state(),
          "trace state " + std::to_string(dut_->trace_state) + ", model " +
              std::to_string(trace_.state()));
    check(bool(dut_->trace_pready) == answer.pready,
          std::string("trace PREADY ") + (dut_->trace_pready ? "high" : "low") +
              ", the page's timing " + (answer.pready ? "high" : "low"));
    if (!access) check(!dut_->trace_pslverr, "trace PSLVERR high outside ACCESS");
    if (access_edge && answer.pready)
      check(bool(dut_->trace_pslverr) == answer.pslverr,
            std::string("trace PSLVERR at the ACCESS edge ") + (dut_->trace_pslverr ? "1" : "0") +
                ", model " + (answer.pslverr ? "1" : "0") + " at offset " +
                hex(want.paddr & kOffsetMask));
    if (access && !want.pwrite)
      check(dut_->trace_prdata == answer.prdata,
            "trace PRDATA " + hex(dut_->trace_prdata) + " in ACCESS of a read at offset " +
                hex(want.paddr & kOffsetMask) + ", decided at the SETUP edge " +
                hex(answer.prdata));
  }

  // Arming is the step into ARMED, on the pin and in the model.
  void count_arms(unsigned pin_state) {
    if (pin_state == trace_tb::kArmed && prev_pin_state_ != trace_tb::kArmed) ++dut_arms_;
    if (trace_.state() == trace_tb::kArmed && prev_model_state_ != trace_tb::kArmed) ++model_arms_;
    prev_pin_state_ = pin_state;
    prev_model_state_ = trace_.state();
  }

  void bookkeeping(const CycleIn& in, bool present) {
    if (data_phase_) {
      if (cycle_ - dp_.accept_cycle > kDataPhaseLimit) {
        check(false, "data-phase watchdog: the transfer at " + hex(dp_.addr) + " does not end");
        stop();
      }
      if (in.hready) {
        dp_.error = dut_->s_hresp;
        dp_.rdata = dut_->s_hrdata;
        check(!dp_.error || error_first_seen_, "ERROR without its first cycle at " + hex(dp_.addr));
        settle(dp_);
        data_phase_ = false;
      } else {
        error_first_seen_ = dut_->s_hresp;
      }
    }
    if (present && in.hready) {
      dp_ = queue_.front();
      queue_.pop_front();
      dp_.accept_cycle = cycle_;
      data_phase_ = true;
      error_first_seen_ = false;
      last_accept_ = cycle_;
      if (!queue_.empty()) present_from_ = cycle_ + 1 + queue_.front().gap;
    }
  }

  // The transfer's answer: ERROR with no APB access when the bridge refuses it, the trace's
  // answer from its model on slave 0, OKAY and zero from a stub.
  void settle(const Transfer& transfer) {
    const Decoded decoded =
        decode(map_, transfer.addr, transfer.write, transfer.size, transfer.prot);
    Expect want;
    want.valid = true;
    if (decoded.refused) {
      want.error = true;
      ++bridge_refusals_;
      check(!s0_expect_.valid, "the trace took an access for a refused transfer at " +
                                   hex(transfer.addr));
    } else if (decoded.slave == int(kTraceSlave)) {
      check(s0_expect_.valid, "no trace access for the transfer at " + hex(transfer.addr));
      want = s0_expect_;
    } else {
      check(!s0_expect_.valid, "the trace took an access for the stub transfer at " +
                                   hex(transfer.addr));
    }
    s0_expect_.valid = false;
    const std::string kind = std::string(transfer.write ? "write " : "read ") +
                             hex(transfer.addr) + " size " + std::to_string(transfer.size);
    check(transfer.error == want.error, kind + " answered " + (transfer.error ? "ERROR" : "OKAY") +
                                            ", expected " + (want.error ? "ERROR" : "OKAY"));
    if (!transfer.write && !transfer.error && !want.error)
      check(transfer.rdata == want.rdata,
            kind + " returned " + hex(transfer.rdata) + ", expected " + hex(want.rdata));
    if (verbose_)
      std::printf("cycle %llu: %s%s %s -> %s %s\n", (unsigned long long)cycle_, kind.c_str(),
                  transfer.write ? " data" : "", transfer.write ? hex(transfer.data).c_str() : "",
                  transfer.error ? "ERROR" : "OKAY",
                  transfer.write ? "" : hex(transfer.rdata).c_str());
    ++transfers_done_;
    finished_.push_back(transfer);
  }

  void drop_for_reset() {
    data_phase_ = false;
    error_first_seen_ = false;
    s0_expect_.valid = false;
    entry_wait_ = false;
    setup_rdata_ = 0;
  }

  void stop() {
    std::printf("FAIL watchdog after %u errors\n", errors_);
    dut_->final();
    std::exit(1);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vzdma_trace_bridge_sys> dut_;
  std::mt19937_64 rng_;
  BridgeMap map_;
  CycleModel bridge_;
  TraceModel trace_;
  unsigned pclken_k_;
  unsigned pclken_phase_;
  uint64_t random_edge_ = 0;
  // The master.
  std::deque<Transfer> queue_;
  std::vector<Transfer> finished_;
  Transfer dp_;
  bool data_phase_ = false;
  bool error_first_seen_ = false;
  uint64_t present_from_ = 0;
  uint64_t last_accept_ = 0;
  bool idle_noise_ = false;
  // The trace's APB timing and the answer of its last access.
  bool entry_wait_ = false;
  uint32_t setup_rdata_ = 0;
  Expect s0_expect_;
  // Stimulus.
  bool random_probe_ = false;
  bool ramp_waiting_ = false;
  bool ramp_started_ = false;
  uint64_t ramp_start_ = 0;
  uint32_t ramp_base_ = 0;
  uint32_t probe_ = 0;
  // Counts.
  bool model_valid_ = false;
  unsigned prev_pin_state_ = trace_tb::kIdle;
  unsigned prev_model_state_ = trace_tb::kIdle;
  unsigned dut_arms_ = 0;
  unsigned model_arms_ = 0;
  unsigned trace_refusals_ = 0;
  unsigned bridge_refusals_ = 0;
  unsigned trace_accesses_ = 0;
  unsigned transfers_done_ = 0;
  bool verbose_ = false;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
};

Transfer reg_write(uint32_t offset, uint32_t data, unsigned gap = 0) {
  Transfer transfer;
  transfer.addr = kTraceBase + offset;
  transfer.write = true;
  transfer.data = data;
  transfer.gap = gap;
  return transfer;
}

Transfer reg_read(uint32_t offset, unsigned gap = 0) {
  Transfer transfer;
  transfer.addr = kTraceBase + offset;
  transfer.gap = gap;
  return transfer;
}

uint32_t entry_lo(unsigned index) { return trace_tb::kEntryBase + 8 * index; }
uint32_t entry_hi(unsigned index) { return trace_tb::kEntryBase + 8 * index + 4; }

// Reads STATUS, TRIG_POS and every entry kept, and one past them (which reads 0).
void read_out(Bench& bench) {
  const size_t count = bench.trace().kept().size();
  std::vector<Transfer> reads{reg_read(trace_tb::kStatus), reg_read(trace_tb::kTrigPos)};
  for (unsigned index = 0; index <= count && index < kDepth; ++index) {
    reads.push_back(reg_read(entry_lo(index)));
    reads.push_back(reg_read(entry_hi(index)));
  }
  bench.run(reads);
}

// Configuration in IDLE, one arm, the capture, the readout.
void capture_part(Bench& bench) {
  uint32_t match;
  do match = uint32_t(bench.rng()());
  while (match < kRampLead || match > 0xfffffff0u);
  bench.start_ramp_probe(match);
  bench.set_verbose(true);
  std::printf("part 1: MATCH %s, PRE %u, POST %u\n", hex(match).c_str(), kScenarioPre,
              kScenarioPost);
  const std::vector<Transfer> done =
      bench.run({reg_write(trace_tb::kMask, 0xffffffffu), reg_write(trace_tb::kMatch, match),
                 reg_write(trace_tb::kPre, kScenarioPre), reg_write(trace_tb::kPost, kScenarioPost),
                 reg_write(trace_tb::kCtrl, trace_tb::kArm | trace_tb::kEnMatch),
                 reg_read(trace_tb::kStatus)});
  for (size_t index = 0; index + 1 < done.size(); ++index)
    bench.check(!done[index].error, "configuration or arm write " + hex(done[index].addr) +
                                        " answered ERROR");
  uint32_t status = done.back().rdata;
  for (unsigned poll = 0; poll < kStatusPolls && (status & 3u) != trace_tb::kDone; ++poll)
    status = bench.run_one(reg_read(trace_tb::kStatus)).rdata;
  bench.check((status & 3u) == trace_tb::kDone, "STATUS " + hex(status) + " is not DONE");
  read_out(bench);
  // The scenario must have done what it is for: one arm, a capture that triggered.
  const std::vector<trace_tb::Entry> kept = bench.trace().kept();
  bench.check(bench.trace().state() == trace_tb::kDone, "the model's capture is not DONE");
  bench.check(kept.size() == kScenarioEntries,
              "the model kept " + std::to_string(kept.size()) + " entries");
  bench.check(bench.trace().trig_index() == kScenarioTrigIndex &&
                  kept.size() > kScenarioTrigIndex && kept[kScenarioTrigIndex].mark,
              "the model's trigger entry is not at index 2");
  bench.check(bench.dut_arms() == 1 && bench.model_arms() == 1,
              "arms: " + std::to_string(bench.dut_arms()) + " on the state pin, " +
                  std::to_string(bench.model_arms()) + " in the model, one expected");
  bench.set_verbose(false);
}

uint32_t random_ctrl(std::mt19937_64& rng) {
  uint32_t value = uint32_t(rng()) & (trace_tb::kCtrlCfgBits);
  if (rng() % 2) value |= trace_tb::kArm;
  if (rng() % 4 == 0) value |= trace_tb::kDisarm;
  if (rng() % 8 == 0) value |= uint32_t(rng()) & 0xfffffe00u;
  return value;
}

Transfer random_transfer(std::mt19937_64& rng) {
  static const uint32_t kRegisters[] = {trace_tb::kCtrl,   trace_tb::kMask,    trace_tb::kMatch,
                                        trace_tb::kEdge,   trace_tb::kPre,     trace_tb::kPost,
                                        trace_tb::kStatus, trace_tb::kTrigPos, trace_tb::kWindow};
  Transfer transfer;
  transfer.gap = unsigned(rng() % (kMaxIdleGap + 1));
  const unsigned prot = unsigned(rng() % 16);
  const unsigned pick = unsigned(rng() % 20);
  if (pick < 4) {
    // A capture setting: the few probe values, both ends of PRE and POST, and a little beyond.
    const uint32_t offset = kRegisters[rng() % 6];
    uint32_t data = uint32_t(rng());
    if (offset == trace_tb::kCtrl) data = random_ctrl(rng);
    if (offset == trace_tb::kMask && rng() % 2) data = kRandomProbeValues - 1;
    if (offset == trace_tb::kMatch && rng() % 2) data = uint32_t(rng() % kRandomProbeValues);
    if (offset == trace_tb::kEdge && rng() % 2) data = uint32_t(rng() % kRandomProbeValues);
    if (offset == trace_tb::kPre || offset == trace_tb::kPost) data = uint32_t(rng() % (kDepth + 3));
    transfer = reg_write(offset, data, transfer.gap);
  } else if (pick < 6) {
    transfer = reg_write(trace_tb::kCtrl, random_ctrl(rng), transfer.gap);
  } else if (pick == 6) {
    transfer = reg_write(trace_tb::kWindow, uint32_t(rng() % 3), transfer.gap);
  } else if (pick == 7) {
    // A read-only register, the readout window or an offset outside the map.
    static const uint32_t kRefused[] = {trace_tb::kStatus, trace_tb::kTrigPos, 0x024u, 0x7fcu};
    uint32_t offset = kRefused[rng() % 4];
    if (rng() % 2) offset = (trace_tb::kEntryBase + uint32_t(rng() % 0x800u)) & ~3u;
    transfer = reg_write(offset, uint32_t(rng()), transfer.gap);
  } else if (pick < 11) {
    transfer = reg_read(kRegisters[rng() % 9], transfer.gap);
  } else if (pick < 14) {
    // The readout window, mostly the entries kept, sometimes anywhere in it.
    const uint32_t index = rng() % 4 ? uint32_t(rng() % 16) : uint32_t(rng() % 256);
    transfer = reg_read(trace_tb::kEntryBase + 8 * index + (rng() % 2) * 4, transfer.gap);
  } else if (pick == 14) {
    // A byte or halfword access: a write is refused for its strobes, a read returns the word.
    transfer = rng() % 2 ? reg_write(uint32_t(rng() % 0x24u), random_ctrl(rng), transfer.gap)
                         : reg_read(uint32_t(rng() % 0x24u), transfer.gap);
    transfer.size = rng() % 2 ? kSizeByte : kSizeHalf;
    if (transfer.size == kSizeHalf) transfer.addr &= ~1u;
  } else if (pick == 15) {
    transfer = reg_read(uint32_t(rng() % 0x800u) & ~3u, transfer.gap);
  } else if (pick == 16) {
    // A stub slave.
    transfer.addr = kRegionBase + uint32_t(1 + rng() % (kNapb - 1)) * kRegionSize +
                    (uint32_t(rng()) & kOffsetMask & ~3u);
    transfer.write = rng() % 2;
    transfer.data = uint32_t(rng());
  } else if (pick == 17) {
    // Unmapped: below the map, above it, or anywhere outside.
    const uint32_t addrs[] = {kRegionBase - 4, kRegionBase + kNapb * kRegionSize,
                              uint32_t(rng() % 0x40000000u) & ~3u};
    transfer.addr = addrs[rng() % 3];
    transfer.write = rng() % 2;
    transfer.data = random_ctrl(rng);
  } else if (pick == 18) {
    // Misaligned for its size, at the trace: refused by the bridge with no APB access.
    transfer.addr = kTraceBase + uint32_t(rng() % 0x24u) * 4 + 1 + uint32_t(rng() % 3);
    transfer.size = transfer.addr & 1 ? (rng() % 2 ? kSizeWord : kSizeHalf) : kSizeWord;
    transfer.write = rng() % 2;
    transfer.data = random_ctrl(rng);
  } else {
    // Wider than a word.
    transfer = rng() % 2 ? reg_write(trace_tb::kCtrl, random_ctrl(rng), transfer.gap)
                         : reg_read(trace_tb::kStatus, transfer.gap);
    transfer.size = 3 + unsigned(rng() % 5);
  }
  transfer.prot = prot;
  return transfer;
}

// Refused writes first (a PRE/POST pair that does not fit, read-only and unmapped offsets,
// partial strobes, configuration while ARMED), then random register traffic.
void register_part(Bench& bench) {
  const unsigned refusals_before = bench.trace_refusals();
  const unsigned bridge_refusals_before = bench.bridge_refusals();
  const unsigned arms_before = bench.model_arms();
  bench.start_random_probe();
  bench.set_idle_noise(true);
  Transfer byte_write = reg_write(trace_tb::kMask, 0xff);
  byte_write.size = kSizeByte;
  Transfer half_write = reg_write(trace_tb::kMatch + 2, 0xffff0000u);
  half_write.size = kSizeHalf;
  bench.run({reg_write(trace_tb::kWindow, 1), reg_write(trace_tb::kWindow, 0),
             reg_write(trace_tb::kPre, kDepth - 1), reg_write(trace_tb::kPre, kDepth - 2),
             reg_write(trace_tb::kPost, 2), reg_write(trace_tb::kPost, 1),
             reg_write(trace_tb::kPre, 0), reg_write(trace_tb::kPost, kDepth - 1),
             reg_write(trace_tb::kPre, 1), reg_write(trace_tb::kStatus, 0),
             reg_write(trace_tb::kTrigPos, 0), reg_write(entry_lo(0), 0),
             reg_write(0x024u, 0), reg_read(0x024u), byte_write, half_write});
  // A match that the random probe never takes keeps the capture ARMED.
  bench.run({reg_write(trace_tb::kPost, 1), reg_write(trace_tb::kPre, kScenarioPre),
             reg_write(trace_tb::kMask, 0xffffffffu), reg_write(trace_tb::kMatch, 0xdeadbeefu),
             reg_write(trace_tb::kCtrl, trace_tb::kArm | trace_tb::kEnMatch),
             reg_write(trace_tb::kMask, 0x1u), reg_write(trace_tb::kCtrl, trace_tb::kArm),
             reg_write(trace_tb::kPre, 2), reg_write(trace_tb::kPost, 2),
             reg_write(trace_tb::kWindow, 0), reg_read(trace_tb::kStatus),
             reg_read(trace_tb::kTrigPos), reg_read(entry_lo(0)), reg_read(entry_hi(0)),
             reg_write(trace_tb::kCtrl, trace_tb::kDisarm), reg_read(trace_tb::kStatus)});
  std::vector<Transfer> traffic;
  for (unsigned index = 0; index < kRandomTransfers; ++index)
    traffic.push_back(random_transfer(bench.rng()));
  bench.run(traffic);
  read_out(bench);
  // The part must have met refusals of both kinds and more than one arm.
  bench.check(bench.trace_refusals() - refusals_before >= 20,
              "only " + std::to_string(bench.trace_refusals() - refusals_before) +
                  " writes refused by the trace");
  bench.check(bench.bridge_refusals() - bridge_refusals_before >= 5,
              "only " + std::to_string(bench.bridge_refusals() - bridge_refusals_before) +
                  " transfers refused by the bridge");
  bench.check(bench.model_arms() - arms_before >= 3,
              "only " + std::to_string(bench.model_arms() - arms_before) + " arms");
  bench.check(bench.dut_arms() == bench.model_arms(),
              "arms: " + std::to_string(bench.dut_arms()) + " on the state pin, " +
                  std::to_string(bench.model_arms()) + " in the model");
}

}  // namespace

int main(int argc, char** argv) {
  // The arguments the test list gives: pclken spacing (1, 2, 4, 8 or rand), its phase, the seed
  // and the test name; Verilator's own arguments may come first.
  std::vector<std::string> args;
  for (int index = 1; index < argc; ++index)
    if (argv[index][0] != '+') args.push_back(argv[index]);
  if (args.size() != 4) {
    std::printf("FAIL: expected pclken spacing, phase, seed and test name\n");
    return 1;
  }
  const bool random_pclken = args[0] == "rand";
  const unsigned spacing = random_pclken ? 0 : unsigned(std::strtoul(args[0].c_str(), nullptr, 0));
  const unsigned phase = unsigned(std::strtoul(args[1].c_str(), nullptr, 0));
  const uint64_t seed = std::strtoull(args[2].c_str(), nullptr, 0);
  const std::string name = args[3];
  if (!random_pclken && (spacing == 0 || phase >= spacing)) {
    std::printf("FAIL: pclken spacing %u with phase %u\n", spacing, phase);
    return 1;
  }
  bool passed = false;
  {
    Bench bench(argc, argv, spacing, phase, seed);
    bench.reset(4);
    capture_part(bench);
    register_part(bench);
    std::printf("%s: pclken %s phase %u, %u transfers, %u trace accesses (%u refused), %u refused "
                "by the bridge, %u arms, %llu cycles, %u errors\n",
                name.c_str(), args[0].c_str(), phase, bench.transfers_done(),
                bench.trace_accesses(), bench.trace_refusals(), bench.bridge_refusals(),
                bench.model_arms(), (unsigned long long)bench.now(), bench.errors());
    passed = bench.errors() == 0;
  }
  std::printf("%s %s\n", passed ? "PASS" : "FAIL", name.c_str());
  return passed ? 0 : 1;
}
