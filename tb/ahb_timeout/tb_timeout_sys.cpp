// System test: zdma_top's channels copy through zdma_ahb_timeout to the project's AHB slave model,
// whose responses on channel 0's source words hang past TIMEOUT_CYC. Channel 0 must end with
// error and BUS_ERROR, the others with OK and their destinations equal to a reference copy. With
// a hang for ever the slave stays blocked: every channel must still end, none may hang.
#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <string>
#include <type_traits>
#include <vector>

#include "../top/ahb_slave.h"
#include "../top/ref_model.h"
#include "Vzdma_top_timeout_sys.h"

#ifndef TB_HDATA_W
#define TB_HDATA_W 32
#endif
#ifndef TB_TIMEOUT_CYC
#define TB_TIMEOUT_CYC 16
#endif

namespace zdma_tb {
namespace {

constexpr unsigned kNreq = 4;
constexpr unsigned kHdataW = TB_HDATA_W;
constexpr unsigned kTimeout = TB_TIMEOUT_CYC;
constexpr unsigned kWordBytes = kHdataW / 8;
constexpr unsigned kCountW = 16;
constexpr unsigned kBurstMax = 16;
constexpr unsigned kHungChan = 0;
constexpr uint64_t kForever = ~0ULL;

template <typename T>
void put_field(T& sig, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ULL : (1ULL << width) - 1) << lsb;
  uint64_t word = static_cast<uint64_t>(sig);
  sig = static_cast<T>((word & ~mask) | ((value << lsb) & mask));
}
template <std::size_t W>
void put_field(VlWide<W>& sig, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1u)
      sig[pos / 32] |= mask;
    else
      sig[pos / 32] &= ~mask;
  }
}
template <typename T>
uint64_t take_field(const T& sig, unsigned lsb, unsigned width) {
  return (static_cast<uint64_t>(sig) >> lsb) & (width >= 64 ? ~0ULL : (1ULL << width) - 1);
}

// The project's slave model behind a hang: a transfer accepted on a hanging word holds
// HREADYOUT low for hang_waits cycles, then the model answers it with no further wait.
class HangingSlave {
 public:
  HangingSlave(uint64_t seed, uint64_t hang_waits)
      : inner_(kHdataW, seed), hang_waits_(hang_waits) {}
  AhbSlave& inner() { return inner_; }
  void set_wait(double wait_prob, unsigned max_waits) {
    wait_prob_ = wait_prob;
    max_waits_ = max_waits;
    inner_.set_wait(wait_prob, max_waits);
  }
  void hang_on(uint32_t first, uint32_t words) {
    hang_first_ = first;
    hang_end_ = first + words * kWordBytes;
  }
  AhbSlaveSignals drive(bool in_reset) {
    if (frozen_ > 0 && !in_reset) {
      AhbSlaveSignals out;
      out.hready = false;
      last_ = out;
      return out;
    }
    last_ = inner_.drive(in_reset);
    return last_;
  }
  void observe(uint64_t cycle, const AhbMasterSignals& bus, bool in_reset) {
    if (in_reset) frozen_ = 0;
    if (frozen_ > 0) {
      if (frozen_ != kForever) frozen_--;
      return;
    }
    const bool hang = !in_reset && bus.htrans != kHtransIdle && last_.hready &&
                      bus.haddr >= hang_first_ && bus.haddr < hang_end_;
    // The hung transfer gets no wait states of the model's own: it hangs hang_waits cycles.
    if (hang) inner_.set_wait(0.0, 0);
    inner_.observe(cycle, bus, in_reset);
    if (hang) {
      inner_.set_wait(wait_prob_, max_waits_);
      frozen_ = hang_waits_;
      hangs_++;
    }
  }
  uint64_t hangs() const { return hangs_; }

 private:
  AhbSlave inner_;
  uint64_t hang_waits_;
  uint32_t hang_first_ = 0;
  uint32_t hang_end_ = 0;
  uint64_t frozen_ = 0;
  uint64_t hangs_ = 0;
  double wait_prob_ = 0.0;
  unsigned max_waits_ = 0;
  AhbSlaveSignals last_;
};

struct Copy {
  uint32_t src;
  uint32_t dst;
  uint32_t count;
};

int run_test(const std::string& name, uint64_t seed, uint64_t hang_waits, VerilatedContext* ctx) {
  Vzdma_top_timeout_sys dut(ctx, "sys");
  HangingSlave slave(seed, hang_waits);
  // Waits below the limit on every other transfer.
  slave.set_wait(0.3, kTimeout / 2);
  bool blocked_seen = false;
  slave.inner().set_cut_allowed([&blocked_seen](unsigned) { return blocked_seen; });
  const std::vector<Copy> copies = {{0x00010000u, 0x00020000u, 70},
                                    {0x00030000u, 0x00040000u, 53},
                                    {0x00050000u, 0x00060000u, 64},
                                    {0x00070000u, 0x00080000u, 37}};
  slave.hang_on(copies[kHungChan].src, copies[kHungChan].count);
  // The reference copies, from the memory before the run.
  std::vector<std::vector<uint64_t>> expect;
  for (const Copy& copy : copies)
    expect.push_back(copy_image(slave.inner().mem(),
                                chunk_plan(copy.src, copy.dst, copy.count, kWordBytes, kBurstMax),
                                kWordBytes));

  auto fail = [&](uint64_t cycle, const std::string& what) {
    std::printf("cycle %llu: %s\nFAIL %s\n", static_cast<unsigned long long>(cycle), what.c_str(),
                name.c_str());
    return 1;
  };

  const uint64_t kStartCycle = 6;
  const uint64_t kBudget = 20000 + 40 * kTimeout;
  dut.cg_en = 1;
  dut.hang_clear = 0;
  dut.timeout_clear = 0;
  dut.clk = 0;
  bool all_ended = false;
  uint64_t cycle = 0;
  for (; cycle < kBudget && !all_ended; cycle++) {
    const bool in_reset = cycle < 4;
    dut.rst_n = !in_reset;
    dut.start = 0;
    for (unsigned chan = 0; chan < kNreq; chan++) {
      put_field(dut.src_addr, 32 * chan, 32, copies[chan].src);
      put_field(dut.dst_addr, 32 * chan, 32, copies[chan].dst);
      put_field(dut.word_count, kCountW * chan, kCountW, copies[chan].count);
    }
    if (cycle == kStartCycle) dut.start = (1u << kNreq) - 1;
    dut.__SYM__abort = 0;
    const AhbSlaveSignals resp = slave.drive(in_reset);
    dut.slv_hreadyout = resp.hready;
    dut.slv_hresp = resp.hresp;
    dut.slv_hrdata = static_cast<std::remove_reference_t<decltype(dut.slv_hrdata)>>(resp.hrdata);
    dut.eval();
    if (!in_reset && dut.blocked) blocked_seen = true;
    AhbMasterSignals bus;
    bus.haddr = dut.slv_haddr;
    bus.htrans = dut.slv_hsel ? dut.slv_htrans : kHtransIdle;
    bus.hburst = dut.slv_hburst;
    bus.hsize = dut.slv_hsize;
    bus.hwrite = dut.slv_hwrite;
    bus.hprot = dut.slv_hprot;
    bus.hwdata = static_cast<uint64_t>(dut.slv_hwdata);
    // The slave side carries no HMASTER: one master index for the model's burst checks.
    bus.hmaster = 0;
    if (!in_reset && dut.slv_hready != resp.hready)
      return fail(cycle, "slave HREADY differs from its own HREADYOUT on a one-slave bus");
    slave.observe(cycle, bus, in_reset);
    if (!slave.inner().violations().empty())
      return fail(cycle, slave.inner().violations().front());
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();
    ctx->timeInc(1);
    if (ctx->errorCount() > 0) return fail(cycle, "a bound checker's assertion failed");
    if (cycle > kStartCycle + 2) {
      all_ended = true;
      for (unsigned chan = 0; chan < kNreq; chan++)
        if (take_field(dut.busy, chan, 1)) all_ended = false;
    }
  }
  if (!all_ended) return fail(cycle, "watchdog: a channel still busy after the cycle budget");

  bool ok = true;
  auto need = [&](bool cond, const std::string& what) {
    if (!cond) {
      std::printf("check failed: %s\n", what.c_str());
      ok = false;
    }
  };
  need(slave.hangs() >= 1, "the slave hung on channel 0's source");
  for (unsigned chan = 0; chan < kNreq; chan++) {
    const unsigned status = static_cast<unsigned>(take_field(dut.status, 3 * chan, 3));
    const bool error = take_field(dut.error, chan, 1) != 0;
    const bool done = take_field(dut.done, chan, 1) != 0;
    std::printf("channel %u: done %d error %d status %s\n", chan, done, error,
                status_name(status));
    if (chan == kHungChan) {
      need(error && !done && status == kStBusError, "channel 0 ends with error and BUS_ERROR");
      continue;
    }
    // With the slave hung for ever, a channel that met the blocked slave ends with BUS_ERROR.
    if (hang_waits == kForever && error && status == kStBusError) continue;
    need(done && !error && status == kStOk, "channel " + std::to_string(chan) + " ends OK");
    unsigned wrong = 0;
    for (uint32_t word = 0; word < copies[chan].count; word++) {
      const uint32_t addr = copies[chan].dst + word * kWordBytes;
      if (slave.inner().mem().read(addr) != expect[chan][word]) wrong++;
    }
    need(wrong == 0, "channel " + std::to_string(chan) +
                         " destination equals the reference copy (" + std::to_string(wrong) +
                         " words differ)");
  }
  // The timeout block's status: one timeout, of channel 0's first source read.
  need(dut.timeout_flag == 1, "timeout_flag set");
  need(dut.timeout_count == 1, "timeout_count 1, is " + std::to_string(dut.timeout_count));
  need(dut.timeout_addr == copies[kHungChan].src, "timeout_addr is channel 0's first source word");
  need(dut.timeout_write == 0, "timeout_write 0 (a read)");
  need(dut.timeout_master == kHungChan, "timeout_master is channel 0");
  if (hang_waits == kForever)
    need(dut.blocked == 1, "the block still blocking the hung slave");
  else
    need(dut.blocked == 0, "the block back in PASS at the end");
  std::printf("%s: %llu cycles, hang of %llu wait cycles at TIMEOUT_CYC %u\n", name.c_str(),
              static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(hang_waits),
              kTimeout);
  if (!ok) {
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}

}  // namespace
}  // namespace zdma_tb

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  std::vector<std::string> words;
  for (int index = 1; index < argc; index++)
    if (argv[index][0] != '+') words.push_back(argv[index]);
  if (words.size() != 3) {
    std::printf("arguments: hang_waits|forever seed name\n");
    return 2;
  }
  const uint64_t hang_waits =
      words[0] == "forever" ? zdma_tb::kForever : std::strtoull(words[0].c_str(), nullptr, 0);
  return zdma_tb::run_test(words[2], std::strtoull(words[1].c_str(), nullptr, 0), hang_waits,
                           &context);
}
