// Unit tests of zdma_apb_bridge with its bound checker. An AHB-Lite master drives transfers, APB4
// slave models answer with random wait states and PSLVERR on chosen words; every cycle the pins
// are compared with the cycle model, each transfer's response and the slaves' contents with the
// content model, and each APB access with its transfer. "cycles" measures the page's Cycles table.
// Usage: Vzdma_apb_bridge <scenario> <seed> <pclken: 1, 2, 4 or rand> <test name>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../coverage_dump.h"
#include "Vzdma_apb_bridge.h"
#include "apb_slave.h"
#include "bridge_model.h"
#include "verilated.h"

static const unsigned kNapb = TB_NAPB;
static const uint64_t kCycleLimit = 400000;
// The longest data phase the tests allow: 8 wait states at K = 4 and the edge waits.
static const uint64_t kDataPhaseLimit = 64;
static const unsigned kTransNonseq = 2;
static const unsigned kTransSeq = 3;
static const unsigned kTransBusy = 1;

template <typename Port>
static void put_prdata(Port& port, const std::vector<uint32_t>& words) {
  port = words[0];
}
template <std::size_t N>
static void put_prdata(VlWide<N>& port, const std::vector<uint32_t>& words) {
  for (std::size_t index = 0; index < N; ++index) port[index] = words[index];
}

struct Transfer {
  uint32_t addr = 0;
  bool write = false;
  unsigned size = 2;
  unsigned prot = 3;
  unsigned trans = kTransNonseq;
  uint32_t data = 0;
  // Not presented before this cycle.
  uint64_t not_before = 0;
  // Results.
  uint64_t accept_cycle = 0;
  uint64_t done_cycle = 0;
  bool done = false;
  bool error = false;
  uint32_t rdata = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv)
      : context_(new VerilatedContext), rng_(seed), cycle_model_(map_) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vzdma_apb_bridge(context_.get()));
    for (unsigned index = 0; index < kNapb; ++index) {
#ifdef TB_MAP1
      // Overlapping regions (the lowest index wins), a base and a size off the word grid, a
      // region running past 2^32 and one ending at it; as the build's APB_BASE and APB_SIZE.
      static const uint32_t kBase[4] = {0x40000002u, 0x40001000u, 0xffffff00u, 0x80000000u};
      static const uint32_t kSize[4] = {0x00001ffeu, 0x00002000u, 0x00001000u, 0x80000000u};
      map_.base.push_back(kBase[index % 4]);
      map_.size.push_back(kSize[index % 4]);
#else
      map_.base.push_back(0x40000000u + index * 0x1000u);
      map_.size.push_back(0x1000u);
#endif
      slaves_.emplace_back(int(index), 0, seed * 131 + index);
    }
    cycle_model_ = CycleModel(map_);
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }
  ~Bench() {
    dut_->final();
    zdma_write_coverage(context_.get());
  }

  const BridgeMap& map() const { return map_; }
  std::vector<ApbSlave>& slaves() { return slaves_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t now() const { return cycle_; }
  unsigned errors() const { return errors_; }
  bool idle() const { return queue_.empty() && !data_phase_; }
  const std::vector<Transfer>& finished() const { return finished_; }
  void clear_finished() { finished_.clear(); }

  // pclken: every K cycles from origin, or random when K is 0.
  void set_pclken(unsigned k, uint64_t origin) {
    pclken_k_ = k;
    pclken_origin_ = origin;
  }
  bool pclken_at(uint64_t cycle) {
    if (pclken_k_ == 0) return (rng_() & 1) != 0;
    return cycle >= pclken_origin_ && (cycle - pclken_origin_) % pclken_k_ == 0;
  }
  uint64_t first_edge_from(uint64_t cycle) const {
    while (cycle < pclken_log_.size() && !pclken_log_[cycle]) ++cycle;
    return cycle;
  }

  void push(const Transfer& transfer) { queue_.push_back(transfer); }
  void set_idle_fill(bool busy_and_noise) { idle_noise_ = busy_and_noise; }

  void check(bool ok, const std::string& what) {
    if (!ok) {
      if (errors_ < 30)
        std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
      ++errors_;
    }
  }

  // One clock cycle.
  void tick(bool rst_n = true) {
    CycleIn in;
    in.rst_n = rst_n;
    in.pclken = pclken_at(cycle_);
    pclken_log_.push_back(in.pclken);
    // Address phase: the queue's front when due, else IDLE or BUSY filler.
    const bool present = rst_n && !queue_.empty() && cycle_ >= queue_.front().not_before;
    if (present) {
      const Transfer& next = queue_.front();
      in.hsel = true;
      in.haddr = next.addr;
      in.htrans = next.trans;
      in.hwrite = next.write;
      in.hsize = next.size;
      in.hprot = next.prot;
    } else {
      in.hsel = idle_noise_ ? (rng_() & 1) : false;
      in.haddr = uint32_t(rng_());
      in.htrans = idle_noise_ && (rng_() & 1) ? kTransBusy : 0;
      in.hwrite = rng_() & 1;
      in.hsize = unsigned(rng_() % 8);
      in.hprot = unsigned(rng_() % 16);
      // A deselected transfer is not one either.
      if (!in.hsel && idle_noise_ && (rng_() & 1)) in.htrans = kTransNonseq;
    }
    in.hwdata = data_phase_ && dp_.write ? dp_.data : uint32_t(rng_());
    // The slaves answer the APB pins as they stand.
    const uint32_t psel = dut_->m_psel;
    in.pready.assign(kNapb, false);
    in.pslverr.assign(kNapb, false);
    in.prdata.assign(kNapb, 0);
    for (unsigned index = 0; index < kNapb; ++index) {
      const ApbSlave::Drive drive = slaves_[index].drive(
          (psel >> index) & 1, dut_->m_penable, in.pclken, dut_->m_paddr, dut_->m_pwrite);
      in.pready[index] = drive.pready;
      in.pslverr[index] = drive.pslverr;
      in.prdata[index] = drive.prdata;
    }
    uint32_t pready_bits = 0;
    uint32_t pslverr_bits = 0;
    for (unsigned index = 0; index < kNapb; ++index) {
      pready_bits |= uint32_t(in.pready[index]) << index;
      pslverr_bits |= uint32_t(in.pslverr[index]) << index;
    }
    dut_->rst_n = rst_n;
    dut_->s_hsel = in.hsel;
    dut_->s_haddr = in.haddr;
    dut_->s_htrans = in.htrans;
    dut_->s_hwrite = in.hwrite;
    dut_->s_hsize = in.hsize;
    dut_->s_hburst = unsigned(rng_() % 8);
    dut_->s_hprot = in.hprot;
    dut_->s_hwdata = in.hwdata;
    dut_->m_pready = pready_bits;
    dut_->m_pslverr = pslverr_bits;
    put_prdata(dut_->m_prdata, in.prdata);
    dut_->pclken = in.pclken;
    dut_->s_hready = 1;
    dut_->eval();
    // A single slave on the bus: HREADY is the bridge's HREADYOUT.
    in.hready = dut_->s_hreadyout;
    dut_->s_hready = in.hready;
    dut_->eval();

    if (model_valid_) compare(in);
    if (rst_n) bus_bookkeeping(in, present, psel);
    else drop_for_reset();

    const bool penable = dut_->m_penable;
    const uint32_t paddr = dut_->m_paddr;
    const bool pwrite = dut_->m_pwrite;
    const uint32_t pwdata = dut_->m_pwdata;
    const uint8_t pstrb = dut_->m_pstrb;
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    for (unsigned index = 0; index < kNapb; ++index)
      slaves_[index].edge(rst_n, (psel >> index) & 1, penable, in.pclken, paddr, pwrite, pwdata,
                          pstrb);
    cycle_model_.step(in);
    if (!rst_n) model_valid_ = true;
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    check(cycle_ < kCycleLimit, "cycle watchdog: the test ran over its cycle limit");
    if (cycle_ >= kCycleLimit) {
      std::printf("FAIL watchdog\n");
      std::exit(1);
    }
  }

  void reset(unsigned cycles) {
    for (unsigned index = 0; index < cycles; ++index) tick(false);
  }

  // Runs until every queued transfer has completed; false on a hung data phase.
  bool drain(uint64_t limit = 100000) {
    const uint64_t start = cycle_;
    while (!idle()) {
      tick();
      if (cycle_ - start > limit) {
        check(false, "drain watchdog: transfers did not complete");
        return false;
      }
    }
    return true;
  }

  // Register contents: every word written is also in the slave's memory, and no other.
  void check_contents() {
    for (unsigned index = 0; index < kNapb; ++index) {
      for (const auto& entry : slaves_[index].words()) {
        const uint32_t expected = content_.read(int(index), entry.first);
        check(entry.second == expected,
              "slave " + std::to_string(index) + " word " + hex(entry.first) + " holds " +
                  hex(entry.second) + ", the content model " + hex(expected));
      }
    }
    for (const auto& entry : content_.words()) {
      const int slave = int(entry.first >> 32);
      const uint32_t addr = uint32_t(entry.first);
      check(slaves_[slave].read_word(addr) == entry.second,
            "slave " + std::to_string(slave) + " misses a write to " + hex(addr));
    }
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08x", value);
    return text;
  }

  unsigned transfers_done() const { return transfers_done_; }

 private:
  void compare(const CycleIn& in) {
    const CycleOut expected = cycle_model_.outputs(in);
    CycleOut seen;
    seen.hreadyout = dut_->s_hreadyout;
    seen.hresp = dut_->s_hresp;
    seen.hrdata = dut_->s_hrdata;
    seen.psel = dut_->m_psel;
    seen.penable = dut_->m_penable;
    seen.paddr = dut_->m_paddr;
    seen.pwrite = dut_->m_pwrite;
    seen.pwdata = dut_->m_pwdata;
    seen.pstrb = dut_->m_pstrb;
    seen.pprot = dut_->m_pprot;
    if (!(seen == expected)) {
      char text[400];
      std::snprintf(text, sizeof text,
                    "pins differ from the cycle model: hreadyout %d/%d hresp %d/%d hrdata "
                    "%08x/%08x psel %x/%x penable %d/%d paddr %08x/%08x pwrite %d/%d pwdata "
                    "%08x/%08x pstrb %x/%x pprot %x/%x (design/model)",
                    seen.hreadyout, expected.hreadyout, seen.hresp, expected.hresp, seen.hrdata,
                    expected.hrdata, seen.psel, expected.psel, seen.penable, expected.penable,
                    seen.paddr, expected.paddr, seen.pwrite, expected.pwrite, seen.pwdata,
                    expected.pwdata, seen.pstrb, expected.pstrb, seen.pprot, expected.pprot);
      check(false, text);
    }
  }

  void bus_bookkeeping(const CycleIn& in, bool present, uint32_t psel) {
    // An APB access completing now belongs to the transfer in data phase and matches it.
    uint32_t pready_sel = 0;
    for (unsigned index = 0; index < kNapb; ++index)
      if (((psel >> index) & 1) && in.pready[index]) pready_sel = 1;
    if (psel && dut_->m_penable && in.pclken && pready_sel) {
      check(data_phase_, "an APB access completes with no AHB transfer in data phase");
      if (data_phase_) {
        ++dp_accesses_;
        const Decoded decoded = decode(map_, dp_.addr, dp_.write, dp_.size, dp_.prot);
        check(!decoded.refused, "an APB access for a refused transfer at " + hex(dp_.addr));
        check(psel == (1u << (decoded.slave < 0 ? 0 : decoded.slave)),
              "PSEL " + hex(psel) + " is not the region of " + hex(dp_.addr));
        check(dut_->m_paddr == dp_.addr, "PADDR " + hex(dut_->m_paddr) + " for " + hex(dp_.addr));
        check(dut_->m_pwrite == dp_.write, "PWRITE differs from HWRITE at " + hex(dp_.addr));
        check(dut_->m_pstrb == decoded.strb, "PSTRB " + hex(dut_->m_pstrb) + " at " + hex(dp_.addr));
        check(dut_->m_pprot == decoded.prot, "PPROT " + hex(dut_->m_pprot) + " at " + hex(dp_.addr));
        if (dp_.write) check(dut_->m_pwdata == dp_.data, "PWDATA differs from HWDATA");
      }
    }
    // Data phase: a transfer completes when HREADY is high; ERROR was shown the cycle before.
    const bool had_data_phase = data_phase_;
    if (data_phase_) {
      check(cycle_ - dp_.accept_cycle <= kDataPhaseLimit,
            "data-phase watchdog: the transfer at " + hex(dp_.addr) + " does not complete");
      if (cycle_ - dp_.accept_cycle > kDataPhaseLimit) {
        std::printf("FAIL watchdog\n");
        std::exit(1);
      }
      if (in.hready) {
        dp_.done = true;
        dp_.done_cycle = cycle_;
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
      dp_accesses_ = 0;
      error_first_seen_ = false;
    } else if (!had_data_phase && in.hready) {
      check(!dut_->s_hresp, "HRESP ERROR outside a data phase");
    }
  }

  // The response and the register contents as the page gives them.
  void settle(const Transfer& transfer) {
    const Decoded decoded = decode(map_, transfer.addr, transfer.write, transfer.size, transfer.prot);
    const bool slave_error =
        !decoded.refused && slaves_[decoded.slave].error_words.count(transfer.addr >> 2);
    const bool expect_error = decoded.refused || slave_error;
    check(dp_accesses_ == (decoded.refused ? 0u : 1u),
          std::to_string(dp_accesses_) + " APB accesses for the transfer at " + hex(transfer.addr));
    check(transfer.error == expect_error, std::string(transfer.error ? "ERROR" : "OKAY") +
                                              " for the transfer at " + hex(transfer.addr) +
                                              " size " + std::to_string(transfer.size));
    if (!expect_error && !transfer.error) {
      if (transfer.write) {
        content_.write(decoded.slave, transfer.addr, transfer.data, decoded.strb);
      } else {
        const uint32_t expected = content_.read(decoded.slave, transfer.addr);
        check(transfer.rdata == expected, "read of " + hex(transfer.addr) + " gave " +
                                              hex(transfer.rdata) + ", the content model " +
                                              hex(expected));
      }
    }
    ++transfers_done_;
    finished_.push_back(transfer);
  }

  // A reset in operation abandons the data phase; queued transfers are presented again after it.
  void drop_for_reset() {
    data_phase_ = false;
    error_first_seen_ = false;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vzdma_apb_bridge> dut_;
  std::mt19937_64 rng_;
  BridgeMap map_;
  CycleModel cycle_model_;
  ContentModel content_;
  std::vector<ApbSlave> slaves_;
  std::deque<Transfer> queue_;
  std::vector<Transfer> finished_;
  std::vector<bool> pclken_log_;
  Transfer dp_;
  bool data_phase_ = false;
  bool error_first_seen_ = false;
  unsigned dp_accesses_ = 0;
  bool model_valid_ = false;
  bool idle_noise_ = true;
  unsigned pclken_k_ = 1;
  uint64_t pclken_origin_ = 0;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
  unsigned transfers_done_ = 0;
};

// ---- Transfer generators ----

static uint32_t random_mapped_addr(Bench& bench, unsigned slave) {
  const uint32_t base = bench.map().base[slave];
  const uint32_t size = bench.map().size[slave];
  const uint64_t pick = bench.rng()() % 4;
  // Mostly a few words so that reads return earlier writes; also both ends of the region.
  if (pick == 0) return base + uint32_t(bench.rng()() % 16);
  if (pick == 1) return base + size - 1 - uint32_t(bench.rng()() % 16);
  if (pick == 2) return base + 0x20 + uint32_t(bench.rng()() % 32);
  return base + uint32_t(bench.rng()() % size);
}

static uint32_t random_unmapped_addr(Bench& bench) {
  const BridgeMap& map = bench.map();
  const uint32_t low = map.base.front();
  const uint32_t high = map.base.back() + map.size.back();
  const uint64_t pick = bench.rng()() % 4;
  if (pick == 0) return low - 1 - uint32_t(bench.rng()() % 8);
  if (pick == 1) return high + uint32_t(bench.rng()() % 8);
  if (pick == 2) return uint32_t(bench.rng()() % 64);
  uint32_t addr;
  do addr = uint32_t(bench.rng()()); while (map.slave_of(addr) >= 0);
  return addr;
}

static Transfer random_transfer(Bench& bench, unsigned unmapped_percent, unsigned over_percent) {
  Transfer transfer;
  std::mt19937_64& rng = bench.rng();
  if (rng() % 100 < unmapped_percent) transfer.addr = random_unmapped_addr(bench);
  else transfer.addr = random_mapped_addr(bench, unsigned(rng() % kNapb));
  transfer.write = rng() & 1;
  transfer.size = rng() % 100 < over_percent ? 3 + unsigned(rng() % 5) : unsigned(rng() % 3);
  transfer.prot = unsigned(rng() % 16);
  transfer.trans = (rng() & 1) ? kTransNonseq : kTransSeq;
  transfer.data = uint32_t(rng());
  return transfer;
}

static void queue_with_gaps(Bench& bench, Transfer transfer) {
  // A gap of zero to three cycles after the previous transfer's presentation, mostly none.
  const uint64_t gap = bench.rng()() % 4 == 0 ? bench.rng()() % 4 : 0;
  transfer.not_before = bench.now() + gap;
  bench.push(transfer);
}

static void choose_error_words(Bench& bench) {
  for (unsigned index = 0; index < kNapb; ++index) {
    const uint32_t base = bench.map().base[index];
    bench.slaves()[index].error_words = {(base + 0x10) >> 2,
                                         (base + bench.map().size[index] - 4) >> 2};
  }
}

// ---- Scenarios ----

// Every HSIZE at every byte offset, read and write, in every region; each write read back.
static void run_sizes(Bench& bench) {
  for (unsigned slave = 0; slave < kNapb; ++slave) {
    for (unsigned size = 0; size < 8; ++size) {
      for (unsigned offset = 0; offset < 4; ++offset) {
        Transfer write;
        write.addr = bench.map().base[slave] + 0x40 + 4 * size + offset;
        write.write = true;
        write.size = size;
        write.prot = unsigned(bench.rng()() % 16);
        write.data = uint32_t(bench.rng()());
        bench.push(write);
        Transfer read = write;
        read.write = false;
        read.size = 2;
        read.addr &= ~3u;
        bench.push(read);
        Transfer narrow = write;
        narrow.write = false;
        bench.push(narrow);
        bench.drain();
      }
    }
  }
}

// Both ends of every region, the addresses just outside the map, and the ends of the space.
static void run_regions(Bench& bench) {
  const BridgeMap& map = bench.map();
  for (unsigned slave = 0; slave < kNapb; ++slave) {
    const uint32_t ends[] = {map.base[slave], map.base[slave] + map.size[slave] - 4};
    for (uint32_t addr : ends) {
      Transfer write;
      write.addr = addr;
      write.write = true;
      write.data = uint32_t(bench.rng()());
      bench.push(write);
      Transfer read = write;
      read.write = false;
      bench.push(read);
      Transfer last_byte = read;
      last_byte.size = 0;
      last_byte.addr = addr + 3;
      bench.push(last_byte);
    }
  }
  const uint32_t outside[] = {map.base.front() - 4, map.base.front() - 1,
                              map.base.back() + map.size.back(),
                              map.base.back() + map.size.back() + 1, 0u, 0xfffffffcu};
  for (uint32_t addr : outside) {
    for (unsigned write = 0; write < 2; ++write) {
      Transfer transfer;
      transfer.addr = addr & ~3u;
      transfer.write = write;
      transfer.size = 2;
      transfer.data = uint32_t(bench.rng()());
      bench.push(transfer);
      transfer.addr = addr;
      transfer.size = 0;
      bench.push(transfer);
    }
  }
  bench.drain();
}

// Random traffic: every region, sizes, unmapped and misaligned addresses, HSIZE over a word,
// PSLVERR words, wait states, IDLE and BUSY between transfers; optionally resets in operation.
static void run_random(Bench& bench, unsigned count, bool resets) {
  choose_error_words(bench);
  for (auto& slave : bench.slaves()) slave.set_max_waits(3);
  unsigned next_reset = 50 + unsigned(bench.rng()() % 100);
  for (unsigned index = 0; index < count; ++index) {
    queue_with_gaps(bench, random_transfer(bench, 8, 4));
    // Keep a transfer or two ahead of the bus.
    while (!bench.idle() && bench.rng()() % 3 != 0) bench.tick();
    if (resets && index == next_reset) {
      bench.reset(1 + unsigned(bench.rng()() % 3));
      next_reset = index + 20 + unsigned(bench.rng()() % 100);
    }
  }
  bench.drain();
}

// The page's Cycles table, measured with zero-wait slaves unless stated, at K = 1, 2 and 4 and
// every phase of the address phase against the APB edges.
static void run_cycles(Bench& bench) {
  const BridgeMap& map = bench.map();
  unsigned lines = 0;
  auto report = [&](const std::string& what, uint64_t measured, uint64_t formula) {
    std::printf("%s: measured %llu, formula %llu\n", what.c_str(), (unsigned long long)measured,
                (unsigned long long)formula);
    bench.check(measured == formula, what + ": measured and formula differ");
    ++lines;
  };
  auto single = [&](Transfer transfer, unsigned k, unsigned phase) {
    // Start when the bus is idle, the address phase `phase` cycles after an APB edge.
    bench.drain();
    while (bench.now() % k != phase) bench.tick();
    transfer.not_before = bench.now();
    bench.clear_finished();
    bench.push(transfer);
    bench.drain();
    return bench.finished().back();
  };
  const uint32_t word_addr = map.base[kNapb - 1] + 0x80;
  const uint32_t err_addr = map.base[0] + 0x10;
  bench.slaves()[0].error_words = {err_addr >> 2};
  for (unsigned k : {1u, 2u, 4u}) {
    // APB edges at every multiple of k from here on.
    const uint64_t origin = (bench.now() + k) / k * k;
    bench.set_pclken(k, origin);
    while (bench.now() < origin + k) bench.tick();
    const std::string tag = "K=" + std::to_string(k);
    for (unsigned phase = 0; phase < k; ++phase) {
      const std::string at = tag + " offset " + std::to_string(phase);
      Transfer read;
      read.addr = word_addr;
      Transfer done = single(read, k, phase);
      uint64_t e0 = bench.first_edge_from(done.accept_cycle);
      uint64_t e1 = bench.first_edge_from(done.accept_cycle + 1);
      report(at + " read data phase (e0 - a + 2K)", done.done_cycle - done.accept_cycle,
             e0 - done.accept_cycle + 2 * k);
      Transfer write = read;
      write.write = true;
      write.data = 0x5a5a0000u + phase;
      done = single(write, k, phase);
      e1 = bench.first_edge_from(done.accept_cycle + 1);
      report(at + " write data phase (e1 - a + 2K)", done.done_cycle - done.accept_cycle,
             e1 - done.accept_cycle + 2 * k);
      for (unsigned waits : {1u, 3u}) {
        for (auto& slave : bench.slaves()) slave.forced_waits = int(waits);
        done = single(read, k, phase);
        e0 = bench.first_edge_from(done.accept_cycle);
        report(at + " read, " + std::to_string(waits) + " wait states (+K each)",
               done.done_cycle - done.accept_cycle, e0 - done.accept_cycle + 2 * k + waits * k);
        done = single(write, k, phase);
        e1 = bench.first_edge_from(done.accept_cycle + 1);
        report(at + " write, " + std::to_string(waits) + " wait states (+K each)",
               done.done_cycle - done.accept_cycle, e1 - done.accept_cycle + 2 * k + waits * k);
        for (auto& slave : bench.slaves()) slave.forced_waits = -1;
      }
      for (auto& slave : bench.slaves()) slave.forced_waits = 0;
      Transfer failing = read;
      failing.addr = err_addr;
      done = single(failing, k, phase);
      e0 = bench.first_edge_from(done.accept_cycle);
      bench.check(done.error, "PSLVERR read did not answer ERROR");
      report(at + " read with PSLVERR (+1)", done.done_cycle - done.accept_cycle,
             e0 - done.accept_cycle + 2 * k + 1);
      failing.write = true;
      done = single(failing, k, phase);
      e1 = bench.first_edge_from(done.accept_cycle + 1);
      report(at + " write with PSLVERR (+1)", done.done_cycle - done.accept_cycle,
             e1 - done.accept_cycle + 2 * k + 1);
      Transfer unmapped = read;
      unmapped.addr = map.base.back() + map.size.back();
      done = single(unmapped, k, phase);
      report(at + " unmapped", done.done_cycle - done.accept_cycle, 2);
      Transfer misaligned = read;
      misaligned.addr = word_addr + 2;
      done = single(misaligned, k, phase);
      report(at + " misaligned word", done.done_cycle - done.accept_cycle, 2);
    }
    // Back to back: six of each with no gap; the spacing of completions after the first.
    for (unsigned write = 0; write < 2; ++write) {
      bench.drain();
      bench.clear_finished();
      for (unsigned index = 0; index < 6; ++index) {
        Transfer transfer;
        transfer.addr = word_addr + 4 * index;
        transfer.write = write;
        transfer.data = 0x1000u * index;
        transfer.not_before = bench.now();
        bench.push(transfer);
      }
      bench.drain();
      const auto& list = bench.finished();
      for (size_t index = 1; index < list.size(); ++index)
        report(tag + (write ? " back-to-back write " : " back-to-back read ") +
                   std::to_string(index) + " (" + (write ? "3K" : "2K") + ")",
               list[index].done_cycle - list[index - 1].done_cycle, (write ? 3 : 2) * k);
    }
    // A refused transfer then a read: 2 + the read's own cycles.
    bench.drain();
    bench.clear_finished();
    Transfer unmapped;
    unmapped.addr = map.base.back() + map.size.back();
    unmapped.not_before = bench.now();
    bench.push(unmapped);
    Transfer read;
    read.addr = word_addr;
    read.not_before = bench.now();
    bench.push(read);
    bench.drain();
    const Transfer& refused = bench.finished()[0];
    const Transfer& after = bench.finished()[1];
    const uint64_t e0 = bench.first_edge_from(after.accept_cycle);
    report(tag + " unmapped then read (2 + the read's own)",
           after.done_cycle - refused.accept_cycle, 2 + (e0 - after.accept_cycle + 2 * k));
  }
  for (auto& slave : bench.slaves()) slave.forced_waits = -1;
  bench.check(lines > 0, "no cycle measured");
}

int main(int argc, char** argv) {
  if (argc < 5) {
    std::printf("usage: %s <scenario> <seed> <pclken 1|2|4|rand> <name>\n", argv[0]);
    return 2;
  }
  const std::string scenario = argv[argc - 4];
  const uint64_t seed = std::strtoull(argv[argc - 3], nullptr, 0);
  const std::string pclken = argv[argc - 2];
  const std::string name = argv[argc - 1];
  Bench bench(seed, argc, argv);
  bench.set_pclken(pclken == "rand" ? 0 : unsigned(std::atoi(pclken.c_str())), 0);
  // Random state until the first reset, then a few reset cycles.
  bench.reset(2 + unsigned(seed % 3));
  if (scenario == "sizes") {
    run_sizes(bench);
  } else if (scenario == "regions") {
    run_regions(bench);
  } else if (scenario == "random") {
    run_random(bench, 3000, false);
  } else if (scenario == "reset") {
    run_random(bench, 3000, true);
  } else if (scenario == "cycles") {
    run_cycles(bench);
  } else {
    std::printf("unknown scenario %s\n", scenario.c_str());
    return 2;
  }
  bench.drain();
  bench.check_contents();
  bench.check(bench.transfers_done() > 0, "no transfer completed");
  std::printf("%u transfers, %llu cycles, %u errors\n", bench.transfers_done(),
              (unsigned long long)bench.now(), bench.errors());
  if (bench.errors() == 0) std::printf("PASS %s\n", name.c_str());
  return bench.errors() == 0 ? 0 : 1;
}
