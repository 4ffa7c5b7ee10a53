// System test of the trace buffer on zdma_top with the planted requester, a deliberate test bug
// (WAIT ignores abort; the copy is made by tb/planted/rules.mk). The trace, triggered by hang,
// is read out over APB after DONE, compared entry by entry with the reference model fed from the
// frozen_state pins, and must show the abort in the enable-low cycle before the hang.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "../coverage_dump.h"
#include "../hang/hang_model.h"
#include "../hang/port_bits.h"
#include "../top/ahb_slave.h"
#include "Vzdma_trace_sys.h"
#include "apb_master.h"
#include "trace_model.h"
#include "verilated.h"

using namespace trace_tb;

static const unsigned kNreq = 4;
static const unsigned kGateDiv = 2;
static const unsigned kHangCyc = 64;
static const unsigned kStateW = 9 * kNreq + 14;
static const unsigned kWords = (kStateW + 31) / 32;
static const unsigned kArbBase = 8 * kNreq;
static const unsigned kProbeW = 3 * kNreq + 3;
static const unsigned kDepth = 128;
static const unsigned kDeltaW = 16;
static const unsigned kHsIdle = 0, kHsReq = 1, kHsWait = 2, kHsOwn = 3, kArbIdle = 0;
static const uint64_t kCycleLimit = 20000;

// The probe as the wrapper builds it, and its fields.
struct Probe {
  unsigned hs[kNreq];
  unsigned arb, pending, step_en;
  explicit Probe(uint32_t value) {
    for (unsigned chan = 0; chan < kNreq; ++chan) hs[chan] = (value >> (2 * chan)) & 3u;
    arb = (value >> (2 * kNreq)) & 3u;
    pending = (value >> (2 * kNreq + 2)) & ((1u << kNreq) - 1u);
    step_en = (value >> (3 * kNreq + 2)) & 1u;
  }
  static uint32_t from_pins(const StateWords& pins) {
    uint32_t value = 0;
    for (unsigned chan = 0; chan < kNreq; ++chan) value |= word_field(pins, 8 * chan, 2) << (2 * chan);
    value |= word_field(pins, kArbBase, 2) << (2 * kNreq);
    value |= word_field(pins, kArbBase + 10, kNreq) << (2 * kNreq + 2);
    value |= word_field(pins, kArbBase + 13 + kNreq, 1) << (3 * kNreq + 2);
    return value;
  }
  bool others_idle() const {
    for (unsigned chan = 1; chan < kNreq; ++chan)
      if (hs[chan] != kHsIdle) return false;
    return true;
  }
  std::string text() const {
    static const char* kHs[] = {"IDLE", "REQ", "WAIT", "OWN"};
    static const char* kArb[] = {"IDLE", "SAMPLE", "GRANT", "?"};
    char buf[128];
    std::snprintf(buf, sizeof buf, "req0 %-4s req1-3 %s/%s/%s arb %-6s pending %x step_en %u",
                  kHs[hs[0]], kHs[hs[1]], kHs[hs[2]], kHs[hs[3]], kArb[arb], pending, step_en);
    return buf;
  }
};

class SysBench {
 public:
  SysBench(int argc, char** argv)
      : context_(new VerilatedContext), slave_(32, 7), model_(kProbeW, kDepth, kDeltaW),
        apb_(91) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vzdma_trace_sys(context_.get()));
    src_.assign(kNreq, 0);
    dst_.assign(kNreq, 0);
    count_.assign(kNreq, 0);
    dut_->clk = 0;
    dut_->eval();
  }
  ~SysBench() {
    dut_->final();
    zdma_write_coverage(context_.get());
  }

  bool rst_n = false;
  uint32_t start = 0;
  uint32_t abort = 0;

  uint64_t now() const { return cycle_; }
  unsigned errors() const { return errors_; }
  bool hang() const { return dut_->hang; }
  bool busy(unsigned chan) const { return (dut_->busy >> chan) & 1u; }
  bool done(unsigned chan) const { return (dut_->done >> chan) & 1u; }
  bool error(unsigned chan) const { return (dut_->error >> chan) & 1u; }
  unsigned trace_state() const { return dut_->trace_state; }
  // The pins of the current cycle (the live state of the previous one).
  Probe pins_probe() const { return Probe(Probe::from_pins(get_words(dut_->frozen_state, kWords))); }
  bool step_en() const { return phase_ == 0; }
  const TraceModel& model() const { return model_; }
  zdma_tb::AhbSlave& slave() { return slave_; }

  void program(unsigned chan, uint32_t src, uint32_t dst, unsigned count) {
    src_[chan] = src;
    dst_[chan] = dst;
    count_[chan] = count;
  }

  void check(bool ok, const std::string& what) {
    if (!ok) {
      if (errors_ < 40)
        std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
      ++errors_;
    }
  }

  void tick() {
    if (cycle_ >= kCycleLimit) {
      if (!watchdog_) check(false, "cycle watchdog expired");
      watchdog_ = true;
      return;
    }
    dut_->rst_n = rst_n;
    dut_->cg_en = 1;
    dut_->start = start;
    dut_->__SYM__abort = abort;  // Verilator renames the port: "abort" is a C library name
    dut_->hang_clear = 0;
    put_words(dut_->src_addr, src_);
    put_words(dut_->dst_addr, dst_);
    uint64_t counts = 0;
    for (unsigned chan = 0; chan < kNreq; ++chan)
      counts |= static_cast<uint64_t>(count_[chan]) << (16 * chan);
    dut_->word_count = counts;
    const zdma_tb::AhbSlaveSignals resp = slave_.drive(!rst_n);
    dut_->m_hready = resp.hready;
    dut_->m_hresp = resp.hresp;
    dut_->m_hrdata = static_cast<uint32_t>(resp.hrdata);
    const ApbPins pins = apb_.pins();
    dut_->s_psel = pins.psel;
    dut_->s_penable = pins.penable;
    dut_->s_paddr = pins.paddr;
    dut_->s_pwrite = pins.pwrite;
    dut_->s_pwdata = pins.pwdata;
    dut_->s_pstrb = pins.pstrb;
    dut_->s_pprot = pins.pprot;
    dut_->eval();
    zdma_tb::AhbMasterSignals bus;
    bus.haddr = dut_->m_haddr;
    bus.htrans = dut_->m_htrans;
    bus.hburst = dut_->m_hburst;
    bus.hsize = dut_->m_hsize;
    bus.hwrite = dut_->m_hwrite;
    bus.hprot = dut_->m_hprot;
    bus.hwdata = dut_->m_hwdata;
    bus.hmaster = dut_->m_hmaster;
    slave_.observe(cycle_, bus, !rst_n);
    // The model's probe, computed here from the pins, independently of the wrapper.
    const uint32_t probe = Probe::from_pins(get_words(dut_->frozen_state, kWords));
    const bool ext = dut_->hang;
    Access acc;
    if (rst_n && model_valid_) {
      check(dut_->trace_state == model_.state(), "trace state " +
                                                     std::to_string(dut_->trace_state) +
                                                     ", model " + std::to_string(model_.state()));
      const ApbRequest& req = apb_.request();
      Access probe_acc;
      probe_acc.write = req.write;
      probe_acc.addr = req.addr;
      probe_acc.wdata = req.data;
      probe_acc.strb = req.strb;
      if (apb_.phase() == ApbMaster::kSetup) setup_resp_ = model_.respond(probe_acc);
      if (apb_.phase() == ApbMaster::kAccess && dut_->s_pready) {
        acc = probe_acc;
        acc.valid = true;
        const Response want = model_.respond(acc);
        last_pslverr_ = dut_->s_pslverr;
        last_rdata_ = dut_->s_prdata;
        check(last_pslverr_ == want.pslverr, "PSLVERR differs from the model");
        // Read data is decided in SETUP (Register details, APB timing).
        if (!req.write) {
          char text[128];
          std::snprintf(text, sizeof text, "PRDATA 0x%08x at 0x%03x, model 0x%08x", last_rdata_,
                        req.addr, setup_resp_.rdata);
          check(last_rdata_ == setup_resp_.rdata, text);
        }
      }
    }
    const bool pready = dut_->s_pready;
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    model_.step(rst_n, probe, ext, acc);
    if (!rst_n) model_valid_ = true;
    if (rst_n) apb_done_ = apb_.edge(pready) || apb_done_;
    phase_ = !rst_n ? 0 : (phase_ + 1) % kGateDiv;
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    start = 0;
    abort = 0;
  }

  uint32_t apb(bool write, uint32_t addr, uint32_t data, bool* pslverr = nullptr) {
    ApbRequest req;
    req.write = write;
    req.addr = addr;
    req.data = data;
    apb_.start(req);
    apb_done_ = false;
    while (!apb_done_ && !watchdog_) tick();
    if (pslverr) *pslverr = last_pslverr_;
    return last_rdata_;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vzdma_trace_sys> dut_;
  zdma_tb::AhbSlave slave_;
  TraceModel model_;
  ApbMaster apb_;
  std::vector<uint32_t> src_, dst_, count_;
  unsigned phase_ = 0;
  uint64_t cycle_ = 0;
  bool model_valid_ = false;
  bool apb_done_ = false;
  bool watchdog_ = false;
  bool last_pslverr_ = false;
  uint32_t last_rdata_ = 0;
  Response setup_resp_;
  unsigned errors_ = 0;
};

int main(int argc, char** argv) {
  const std::string name = "trace_sys_planted";
  SysBench bench(argc, argv);
  std::printf("%s: zdma_top (NREQ %u GATE_DIV %u HANG_CYC %u) with the planted requester, a "
              "deliberate test bug (WAIT ignores abort); trace WIDTH %u DEPTH %u DELTA_W %u on the "
              "frozen_state pins, hang as ext_trig\n",
              name.c_str(), kNreq, kGateDiv, kHangCyc, kProbeW, kDepth, kDeltaW);
  bench.rst_n = false;
  for (int index = 0; index < 4; ++index) bench.tick();
  bench.rst_n = true;

  // The trace: the ext trigger alone, the whole RAM before it (the pins hold once hung, so no
  // entry can follow the trigger: POST 0).
  bool err = false;
  bench.apb(true, kPost, 0, &err);
  bench.check(!err, "POST refused");
  bench.apb(true, kPre, kDepth - 2, &err);
  bench.check(!err, "PRE refused");
  bench.apb(true, kCtrl, kEnExt | kArm, &err);
  bench.check(!err, "arm refused");

  // As in the planted-bug hang test: channel 0 copies 8 words; the abort goes into the first
  // cycle after a request pulse whose step enable is low, once a tenure has been granted.
  bench.program(0, 0x100, 0x400, 8);
  bool seen_own = false;
  uint64_t abort_cycle = 0;
  for (unsigned attempt = 0; attempt < 8 && !abort_cycle; ++attempt) {
    for (unsigned index = 0; index < attempt + 2; ++index) bench.tick();
    bench.start = 1;
    bench.tick();
    for (unsigned index = 0; index < 200 && !abort_cycle; ++index) {
      const Probe before = bench.pins_probe();
      if (before.hs[0] == kHsOwn) seen_own = true;
      if (seen_own && before.hs[0] == kHsReq && !bench.step_en()) {
        bench.abort = 1;
        abort_cycle = bench.now();
      } else if (!bench.busy(0) && (bench.done(0) || bench.error(0))) {
        break;
      }
      bench.tick();
    }
  }
  bench.check(abort_cycle != 0, "no request pulse of channel 0 before an enable-low cycle");
  std::printf("abort of channel 0 in cycle %llu (step enable low)\n",
              (unsigned long long)abort_cycle);

  // The hang triggers the trace; POST 0, so DONE follows.
  uint64_t hang_at = 0;
  for (unsigned index = 0; index < 400 && bench.trace_state() != kDone; ++index) {
    if (!hang_at && bench.hang()) hang_at = bench.now();
    bench.tick();
  }
  bench.check(hang_at != 0, "planted: no hang");
  bench.check(bench.trace_state() == kDone, "trace not DONE after the hang");
  std::printf("hang from cycle %llu, trace state %u\n", (unsigned long long)hang_at,
              bench.trace_state());

  // Readout over APB, each word compared with the model inside the bench.
  const uint32_t status = bench.apb(false, kStatus, 0);
  const uint32_t trig_pos = bench.apb(false, kTrigPos, 0);
  const unsigned kept = status >> 16;
  const unsigned trig = trig_pos & 0xffffu;
  std::vector<uint32_t> samples, deltas;
  std::vector<bool> marks;
  for (unsigned index = 0; index < kept && index < kDepth; ++index) {
    samples.push_back(bench.apb(false, kEntryBase + 8 * index, 0));
    const uint32_t hi = bench.apb(false, kEntryBase + 8 * index + 4, 0);
    deltas.push_back(hi & 0xffffu);
    marks.push_back(hi >> 31);
  }
  bench.check(kept == bench.model().kept().size(), "entries kept differ from the model");
  bench.check(kept == trig + 1 && trig <= kDepth - 2, "trace does not end at the trigger entry");
  bench.check(trig < marks.size() && marks[trig], "trigger entry not marked");

  // The story of the hang in the trace: an entry with requester 0 in WAIT, its request pending,
  // the arbiter IDLE and the step enable low (the abort cycle), then WAIT with nothing pending and
  // the arbiter IDLE, held up to the trigger entry. That entry is stored one cycle after the
  // condition began (the pins lag by one) and hang rises HANG_CYC cycles after it began: the
  // deltas after it add up to HANG_CYC - 1.
  int abort_entry = -1;
  for (int index = int(trig) - 1; index >= 1 && index < int(samples.size()); --index) {
    const Probe entry(samples[index]);
    if (!(entry.hs[0] == kHsWait && entry.pending == 0 && entry.arb == kArbIdle &&
          entry.others_idle()))
      break;
    const Probe before(samples[index - 1]);
    if (before.hs[0] == kHsWait && (before.pending & 1u) && before.arb == kArbIdle &&
        before.step_en == 0) {
      abort_entry = index - 1;
      break;
    }
  }
  bench.check(abort_entry >= 0, "trace does not show the abort in an enable-low cycle before the "
                                "hang condition");
  if (abort_entry >= 0) {
    uint32_t sum = 0;
    for (unsigned index = unsigned(abort_entry) + 2; index <= trig; ++index) sum += deltas[index];
    bench.check(sum == kHangCyc - 1, "cycles from the condition's first entry to the trigger: " +
                                         std::to_string(sum));
    for (unsigned index = unsigned(abort_entry) > 2 ? unsigned(abort_entry) - 2 : 0;
         index <= trig; ++index) {
      if (index > unsigned(abort_entry) + 4 && index + 2 < trig) continue;
      std::printf("  entry %3u delta %5u %s %s%s\n", index, deltas[index],
                  marks[index] ? "T" : " ", Probe(samples[index]).text().c_str(),
                  index == unsigned(abort_entry) ? "   <- abort, step enable low" : "");
    }
  }
  for (const auto& violation : bench.slave().violations()) bench.check(false, violation);
  std::printf("%llu cycles, %u errors\n", (unsigned long long)bench.now(), bench.errors());
  if (bench.errors() || Verilated::gotError()) {
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
