// Top-level tests of zdma_top: directed and random scenarios; every cycle is checked against the
// reference models of the specification, and each test ends with "PASS <name>" or "FAIL <name>".
#include <cstdio>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "top_env.h"
#include "../coverage_dump.h"

using namespace zdma_tb;

namespace {

// One 64 KB window per channel: source side in the lower half, destination side in the upper.
uint32_t window(unsigned chan) { return 0x01000000u * (chan + 1); }
constexpr uint32_t kHalf = 0x8000;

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

 private:
  std::map<std::string, std::string> values_;
};

void copy_and_wait(TopEnv& env, unsigned chan, uint32_t src, uint32_t dst, uint32_t count,
                   uint64_t max_cycles = 200000) {
  env.run_until([&] { return !env.busy(chan); }, 100000, "channel idle");
  env.start(chan, src, dst, count);
  env.step();
  env.wait_idle(max_cycles);
}

unsigned burst_types_seen(const Stats& st, unsigned write) {
  const unsigned kinds[] = {kHburstSingle, kHburstIncr, kHburstIncr4, kHburstIncr8, kHburstIncr16};
  unsigned seen = 0;
  for (unsigned kind : kinds) seen += st.bursts[write][kind] ? 1 : 0;
  return seen;
}

// ---------------------------------------------------------------------------------------------
// Directed copies.

void test_one_copy(TopEnv& env, const Args&) {
  env.begin();
  const unsigned last = env.nreq() - 1;
  copy_and_wait(env, 0, window(0) + 0x100, window(0) + kHalf, 24);
  copy_and_wait(env, last, window(last) + 0x40, window(last) + kHalf + 8 * env.wb(), 40);
  env.require(env.stats().endings[kStOk] == 2, "both copies end OK");
}

void test_all_channels(TopEnv& env, const Args&) {
  env.begin();
  const unsigned nreq = env.nreq();
  const unsigned wb = env.wb();
  std::vector<unsigned> launched(nreq, 0);
  const unsigned rounds = 3;
  env.on_cycle = [&](TopEnv& self) {
    for (unsigned chan = 0; chan < nreq; chan++) {
      if (self.busy(chan) || launched[chan] >= rounds) continue;
      const unsigned round = launched[chan]++;
      const uint32_t src = window(chan) + 0x1000 * round + ((chan * 0x3c4) % 0x400) / wb * wb;
      const uint32_t dst = window(chan) + kHalf + 0x1000 * round + chan * 3 * wb;
      self.start(chan, src, dst, 20 + 7 * chan + 5 * round);
    }
  };
  env.run_until(
      [&] {
        for (unsigned chan = 0; chan < nreq; chan++)
          if (launched[chan] < rounds) return false;
        return true;
      },
      200000, "all transfers launched");
  env.on_cycle = nullptr;
  env.wait_idle();
  env.require(env.stats().endings[kStOk] == rounds * nreq, "every transfer ends OK");
}

void test_burst_types(TopEnv& env, const Args&) {
  env.begin();
  const unsigned counts[] = {1, 4, 8, 16, 2, 3, 5, 7, 12, 15, 17, 20, 33};
  unsigned index = 0;
  for (unsigned count : counts) {
    const unsigned chan = index % env.nreq();
    const unsigned slot = index / env.nreq();
    const uint32_t src = window(chan) + 0x800 * slot;
    const uint32_t dst = window(chan) + kHalf + 0x800 * slot;
    env.run_until([&] { return !env.busy(chan); }, 100000, "channel idle");
    env.start(chan, src, dst, count);
    env.step();
    index++;
  }
  env.wait_idle();
  const Stats& st = env.stats();
  env.require(burst_types_seen(st, 0) == 5 && burst_types_seen(st, 1) == 5,
              "SINGLE, INCR, INCR4, INCR8 and INCR16 seen on reads and on writes");
  env.require(st.endings[kStOk] == sizeof counts / sizeof counts[0], "every copy ends OK");
}

// Copies that start a few words before a 1 KB boundary of the source or of the destination.
void test_kb_split(TopEnv& env, const Args& args) {
  env.begin();
  const std::string side = args.get("side", "src");
  const unsigned wb = env.wb();
  struct Case {
    unsigned before;
    unsigned count;
  };
  const Case cases[] = {{3, 20}, {4, 8}, {1, 2}, {16, 16}, {17, 40}, {7, 300}, {5, 12}};
  unsigned done = 0;
  unsigned splits = 0;
  for (const Case& one : cases) {
    const unsigned chan = done % env.nreq();
    const uint32_t near = window(chan) + 0x1000 * (1 + done / env.nreq()) - one.before * wb;
    const uint32_t flat = window(chan) + kHalf + 0x1000 * (done / env.nreq());
    uint32_t src = side == "src" ? near : flat;
    uint32_t dst = side == "src" ? flat : near;
    if (side == "both") {
      src = near;
      dst = flat + 0x1000 - (one.before + 6) * wb;
    }
    for (const Chunk& chunk : chunk_plan(src, dst, one.count, wb, env.params().burst_max)) {
      const uint32_t end_src = chunk.src + chunk.beats * wb;
      const uint32_t end_dst = chunk.dst + chunk.beats * wb;
      if ((end_src % kKbBytes == 0 || end_dst % kKbBytes == 0) &&
          chunk.beats < env.params().burst_max)
        splits++;
    }
    env.run_until([&] { return !env.busy(chan); }, 100000, "channel idle");
    env.start(chan, src, dst, one.count);
    env.step();
    done++;
  }
  env.wait_idle();
  env.require(splits >= 5, "the cases include bursts cut short by a 1 KB boundary");
  env.require(env.stats().endings[kStOk] == done, "every copy ends OK");
}

// Overlapping source and destination: copied forward, chunk by chunk.
void test_overlap(TopEnv& env, const Args&) {
  env.begin();
  const unsigned wb = env.wb();
  const uint32_t base = window(0) + 0x1000;
  const int shifts[] = {4, -4, 1, -1, 16, -16, 17, 40};
  unsigned copies = 0;
  for (int shift : shifts) {
    const uint32_t src = base + 0x800 * copies;
    const uint32_t dst = static_cast<uint32_t>(static_cast<int64_t>(src) + shift * int64_t(wb));
    copy_and_wait(env, 0, src, dst, 40);
    copies++;
  }
  env.require(env.stats().endings[kStOk] == copies, "every overlapping copy ends OK");
}

// The longest transfer the count allows, 2^COUNT_W - 1 words.
void test_max_count(TopEnv& env, const Args&) {
  env.begin();
  const uint32_t count = static_cast<uint32_t>(field_mask(env.params().count_w));
  copy_and_wait(env, 0, 0x20000000u + 0x3f0, 0x30000000u + 0x10, count, 2000000);
  env.require(env.stats().endings[kStOk] == 1 && env.stats().data_beats == 2ULL * count,
              "every word of the longest transfer copied");
}

// Validation endings: no request, no bus traffic, the ending two cycles after the start.
struct BadStart {
  uint32_t src;
  uint32_t dst;
  uint32_t count;
  bool abort;
  unsigned expect;
};

void run_bad_starts(TopEnv& env, const std::vector<BadStart>& starts) {
  unsigned index = 0;
  unsigned expected[8] = {};
  for (const BadStart& one : starts) {
    const unsigned chan = index++ % env.nreq();
    env.run_until([&] { return !env.busy(chan); }, 100000, "channel idle");
    env.start(chan, one.src, one.dst, one.count, one.abort);
    env.step();
    env.run(2);
    expected[one.expect]++;
  }
  env.wait_idle();
  for (unsigned code = 1; code <= kStBusError; code++)
    env.require(env.stats().endings[code] == expected[code],
                std::string("number of endings with status ") + status_name(code));
}

void test_zero_count(TopEnv& env, const Args&) {
  env.begin();
  const uint32_t base = window(0);
  const uint32_t top = 0u - 4 * env.wb();
  run_bad_starts(env, {{base, base + kHalf, 0, false, kStZero},
                       {base + 1, base + kHalf, 0, false, kStMisaligned},
                       {top, top, 0, false, kStZero},
                       {base, base + kHalf, 0, true, kStZero},
                       {base + 0x3f8, base + kHalf + 0x3f8, 0, false, kStZero}});
  env.require(env.stats().grants == 0 && env.stats().data_beats == 0, "no bus traffic");
}

void test_misaligned(TopEnv& env, const Args&) {
  env.begin();
  const unsigned wb = env.wb();
  const uint32_t base = window(0);
  std::vector<BadStart> starts;
  for (unsigned offset = 1; offset < wb; offset++) {
    starts.push_back({base + offset, base + kHalf, 8, false, kStMisaligned});
    starts.push_back({base, base + kHalf + offset, 8, false, kStMisaligned});
  }
  starts.push_back({base + 2, base + kHalf + 2, 8, false, kStMisaligned});
  starts.push_back({base + 1, base + kHalf, 0, false, kStMisaligned});
  starts.push_back({base + 1, base + kHalf, 8, true, kStMisaligned});
  starts.push_back({0xffffff00u + 2, base, 0x1000, false, kStMisaligned});
  run_bad_starts(env, starts);
  env.require(env.stats().grants == 0 && env.stats().data_beats == 0, "no bus traffic");
}

void test_range(TopEnv& env, const Args&) {
  env.begin();
  const unsigned wb = env.wb();
  const uint32_t base = window(0);
  const uint32_t end_minus = static_cast<uint32_t>(0x100000000ULL - 8 * wb);
  std::vector<BadStart> starts = {
      {0u - 4 * wb, base + kHalf, 8, false, kStRange},
      {base, 0u - 2 * wb, 4, false, kStRange},
      {0xffff0000u, base + kHalf, 0x10000 / wb + 1, false, kStRange},
      {0u - 4 * wb, base + kHalf, 8, true, kStRange},
      {base, base + kHalf, 8, true, kStAborted},
  };
  run_bad_starts(env, starts);
  env.require(env.stats().grants == 0, "no bus traffic on a validation ending");
  // A range that ends exactly at 2^32 is legal and copies.
  copy_and_wait(env, 0, end_minus, base + kHalf, 8);
  copy_and_wait(env, env.nreq() - 1, base + 0x100, static_cast<uint32_t>(0x100000000ULL - 12 * wb),
                12);
  env.require(env.stats().endings[kStOk] == 2, "copies that end at the top of the space run");
}

void test_start_busy(TopEnv& env, const Args&) {
  env.begin();
  const uint32_t base = window(0);
  const unsigned other = env.nreq() - 1;
  env.start(0, base, base + kHalf, 48);
  if (other != 0) env.start(other, window(other), window(other) + kHalf, 30);
  env.step();
  const unsigned pulses[] = {0, 1, 4, 9, 17, 30, 45};
  uint64_t origin = env.cycle();
  unsigned sent = 0;
  env.on_cycle = [&](TopEnv& self) {
    for (unsigned offset : pulses)
      if (self.cycle() == origin + offset && self.busy(0)) {
        self.start(0, base + 0x2000, base + kHalf + 0x2000, 5);
        if (other != 0 && self.busy(other)) self.start(other, base, base, 3);
        sent++;
      }
  };
  env.wait_idle();
  env.on_cycle = nullptr;
  env.require(sent >= 4 && env.stats().start_ignored >= sent, "starts while busy were ignored");
  env.run(5);
  copy_and_wait(env, 0, base + 0x4000, base + kHalf + 0x4000, 4);
  env.require(env.stats().endings[kStOk] == (other != 0 ? 3u : 2u), "every accepted copy ends OK");
}

// The validation cycle CHECK (start in t, CHECK in t+1, ending or need in t+2): an abort in
// CHECK ends the transfer ABORTED in t+2 with no request, unless the command fails validation,
// which comes first; a start in CHECK is ignored and flagged from t+2.
void test_check_cycle(TopEnv& env, const Args&) {
  env.begin();
  const uint32_t base = window(0);
  const unsigned wb = env.wb();
  auto idle = [&] { env.run_until([&] { return !env.busy(0); }, 100000, "channel 0 idle"); };
  // Runs a start in t and the given stimulus in CHECK, and returns the pins of t+2.
  auto run_case = [&](uint32_t src, uint32_t dst, uint32_t count, bool abort_check,
                      bool start_check) {
    idle();
    env.start(0, src, dst, count);
    env.step();
    env.require(env.busy(0), "busy high in the CHECK cycle");
    if (start_check) env.start(0, base + 0x3000, base + kHalf + 0x3000, 3);
    if (abort_check) env.abort(0);
    env.step();
    return env.now().out[0];
  };
  const uint64_t grants = env.stats().grants;

  // Abort in CHECK of a valid command.
  uint64_t check_aborts = env.stats().abort_phase[kAbCheck];
  ChanOut out = run_case(base, base + kHalf, 24, true, false);
  env.require(!out.busy && out.done && !out.error && out.status == kStAborted,
              "abort in CHECK: done ABORTED in t+2");
  env.step();  // the checker takes the ending of t+2
  env.require(env.checker().last_abort_latency() == 1, "abort in CHECK: abort-to-idle 1 cycle");
  env.require(env.stats().abort_phase[kAbCheck] == check_aborts + 1,
              "the checker took the abort as one in CHECK");
  env.run(6);
  env.require(env.stats().grants == grants, "abort in CHECK: no request, no grant");

  // Validation comes first: a zero count or a misaligned source aborted in CHECK.
  out = run_case(base, base + kHalf, 0, true, false);
  env.require(!out.busy && out.done && out.status == kStZero, "zero count aborted in CHECK: ZERO");
  out = run_case(base + 1, base + kHalf, 8, true, false);
  env.require(!out.busy && out.error && out.status == kStMisaligned,
              "misaligned command aborted in CHECK: MISALIGNED");
  out = run_case(0u - 2 * wb, base + kHalf, 8, true, false);
  env.require(!out.busy && out.error && out.status == kStRange,
              "range command aborted in CHECK: RANGE");

  // A start in the ending cycle t+2 of an abort in CHECK is accepted and copies.
  run_case(base, base + kHalf, 24, true, false);
  env.require(!env.busy(0), "busy low in the ending cycle");
  env.start(0, base + 0x1000, base + kHalf + 0x1000, 20);
  env.step();
  env.require(env.busy(0), "a start in the ending cycle is accepted");
  env.wait_idle();
  env.require(env.stats().endings[kStOk] == 1, "that copy ends OK");

  // Start in CHECK: ignored and flagged from t+2; the first command is copied.
  const uint64_t ignored = env.stats().start_ignored;
  out = run_case(base + 0x2000, base + kHalf + 0x2000, 20, false, true);
  env.require(out.busy && out.start_ignored, "start in CHECK: start_ignored from t+2, busy held");
  env.require(env.stats().start_ignored == ignored + 1, "the checker saw the start ignored");
  env.wait_idle();
  env.require(env.stats().endings[kStOk] == 2, "the transfer started before CHECK ends OK");
  env.require(env.now().out[0].start_ignored, "start_ignored holds after the ending");

  // Start and abort together in CHECK: the start is ignored, the abort taken.
  check_aborts = env.stats().abort_phase[kAbCheck];
  out = run_case(base + 0x4000, base + kHalf + 0x4000, 20, true, true);
  env.require(!out.busy && out.done && out.status == kStAborted && out.start_ignored,
              "start and abort in CHECK: ABORTED, start flagged ignored");
  env.require(env.stats().abort_phase[kAbCheck] == check_aborts + 1, "abort in CHECK counted");

  // A later accepted start clears start_ignored.
  idle();
  env.start(0, base + 0x5000, base + kHalf + 0x5000, 4);
  env.step();
  env.require(!env.now().out[0].start_ignored, "an accepted start clears start_ignored");
  env.wait_idle();
  env.require(env.stats().endings[kStOk] == 3, "the last copy ends OK");
}

// HRESP ERROR on the first, a middle or the last beat of a read or a write burst.
void test_bus_error(TopEnv& env, const Args& args) {
  env.begin();
  const unsigned wb = env.wb();
  const unsigned burst = env.params().burst_max;
  const bool write = args.get("dir", "read") == "write";
  const std::string where = args.get("beat", "first");
  const unsigned beat = where == "first" ? 0 : where == "last" ? burst - 1 : burst / 2;
  const unsigned pos = where == "first" ? 0 : where == "last" ? 2 : 1;
  const unsigned other = env.nreq() - 1;
  unsigned runs = 0;
  for (unsigned variant = 0; variant < 3; variant++) {
    const uint32_t src = window(0) + 0x1000 * variant;
    const uint32_t dst = window(0) + kHalf + 0x1000 * variant;
    const unsigned chunk = variant == 1 ? 1 : 0;
    const uint32_t bad = (write ? dst : src) + (chunk * burst + beat) * wb;
    env.slave().set_error(bad, !write, write);
    env.slave().set_wait(variant == 2 ? 0.4 : 0.0, variant == 2 ? 3 : 0);
    env.start(0, src, dst, 2 * burst);
    if (other != 0)
      env.start(other, window(other) + 0x1000 * variant, window(other) + kHalf + 0x1000 * variant,
                3 * burst);
    env.step();
    env.wait_idle();
    env.slave().clear_errors();
    runs++;
  }
  env.slave().set_wait(0.0, 0);
  const Stats& st = env.stats();
  env.require(st.endings[kStBusError] == runs, "every run ends in BUS_ERROR on channel 0");
  env.require(st.error_pos[write][pos] >= runs, "the ERROR landed on the chosen beat");
  if (other != 0) env.require(st.endings[kStOk] == runs, "the other channel's copies end OK");
  copy_and_wait(env, 0, window(0) + 0x6000, window(0) + kHalf + 0x6000, 20);
}

// An abort aimed at one phase of the request and the tenure; retried with other start offsets
// until the checker classifies an abort in that phase.
void test_abort(TopEnv& env, const Args& args) {
  env.begin();
  const std::string target = args.get("phase", "");
  const bool write = args.get("dir", "write") == "write";
  const unsigned wb = env.wb();
  unsigned phase = kAbPhaseCount;
  for (unsigned code = 0; code < kAbPhaseCount; code++)
    if (target == abort_phase_name(code)) phase = code;
  if (phase == kAbPhaseCount) env.fail("unknown abort phase " + target);
  // Calibration copy: cycles from an accepted start to the first REQ.
  copy_and_wait(env, 0, window(0) + 0x7000, window(0) + kHalf + 0x7000, 4);
  const uint64_t first_req = env.stats().first_req_min;
  const unsigned other = env.nreq() - 1;
  const unsigned burst = env.params().burst_max;
  bool hit = false;
  for (unsigned attempt = 0; attempt < 6 * env.params().gate_div + 8 && !hit; attempt++) {
    const uint64_t before = env.stats().abort_phase[phase];
    const bool contention = other != 0 && (attempt % 2 == 1 || phase == kAbWaitEnHigh);
    const uint32_t src = window(0) + 0x400 * (attempt % 16);
    const uint32_t dst = window(0) + kHalf + 0x400 * (attempt % 16);
    env.run(attempt % (2 * env.params().gate_div + 1));
    if (contention)
      env.start(other, window(other) + 0x400 * (attempt % 16),
                window(other) + kHalf + 0x400 * (attempt % 16), 3 * burst);
    env.start(0, src, dst, 2 * burst);
    env.step();
    const uint64_t accept = env.cycle() - 1;
    bool fired = false;
    env.on_cycle = [&](TopEnv& self) {
      if (fired || !self.busy(0)) return;
      const Prediction& pred = self.pred();
      const CycleRec& cur = self.now();
      const uint64_t cyc = self.cycle();
      const bool waiting = pred.hs[0] == kHsWait;
      const bool owning =
          pred.owner == 0 && cyc >= pred.first_own && !pred.handback && pred.write == write;
      // The beats aimed at are those of chunk 0.
      const uint32_t chunk_base = pred.write ? dst : src;
      bool now = false;
      switch (phase) {
        case kAbCheck: now = cyc == accept + 1; break;
        case kAbBeforeReq: now = cyc == accept + 2; break;
        case kAbInReq: now = cyc == accept + first_req; break;
        case kAbBetween: now = pred.released[0]; break;
        case kAbWaitEnLow: now = waiting && !pred.step_en && !pred.taken[0]; break;
        case kAbWaitEnHigh:
          now = waiting && pred.step_en && !pred.taken[0] && !(pred.sampling && pred.pick == 0);
          break;
        case kAbSampleCycle: now = waiting && pred.sampling && pred.pick == 0; break;
        case kAbAfterSample: now = waiting && pred.taken[0] && pred.gnt != 0; break;
        case kAbGrantCycle: now = waiting && pred.gnt == 0; break;
        case kAbFirstOwn: now = owning && cyc == pred.first_own; break;
        case kAbMidBurst:
          now = owning && cur.bus.htrans == kHtransSeq &&
                cur.bus.haddr == chunk_base + (burst / 2) * wb;
          break;
        case kAbLastBeatIncr16:
          now = owning && pred.hburst == kHburstIncr16 && cur.bus.htrans == kHtransSeq &&
                cur.bus.haddr == chunk_base + 15 * wb;
          break;
        case kAbLastData:
          now = owning && cyc > pred.first_own && cur.bus.htrans == kHtransIdle &&
                pred.presented == pred.beats;
          break;
        default: break;
      }
      if (now) {
        self.abort(0);
        fired = true;
      }
    };
    env.wait_idle();
    env.on_cycle = nullptr;
    hit = env.stats().abort_phase[phase] > before;
  }
  env.require(hit, std::string("an abort landed in phase ") + target);
  env.require(env.stats().endings[kStAborted] >= 1, "the aborted transfer ended ABORTED");
  const uint64_t ok_before = env.stats().endings[kStOk];
  copy_and_wait(env, 0, window(0) + 0x6000, window(0) + kHalf + 0x6000, 20);
  env.require(env.stats().endings[kStOk] == ok_before + 1,
              "the channel copies again after the abort");
}

// All channels request in one cycle with cg_en high from reset (steady gating); the last one waits
// 3D + (N-1)P of the steady-gating figure. Swept over the divider phase.
void test_all_at_once(TopEnv& env, const Args&) {
  const unsigned nreq = env.nreq();
  const unsigned div = env.params().gate_div;
  const unsigned burst = env.params().burst_max;
  const unsigned bound = steady_latency_rg(nreq, div, burst, 0);
  uint64_t best = 0;
  std::vector<GrantEvent> best_log;
  uint64_t best_release = 0;
  for (unsigned offset = 0; offset < 2 * div; offset++) {
    env.begin();
    const uint64_t release = env.cycle();
    env.run(offset);
    env.checker().clear_grant_log();
    for (unsigned chan = 0; chan < nreq; chan++)
      env.start(chan, window(chan) + 0x100 * offset, window(chan) + kHalf + 0x100 * offset, burst);
    env.step();
    env.wait_idle();
    const auto& log = env.checker().grant_log();
    env.require(log.size() == 2 * nreq, "one read and one write grant per channel");
    uint64_t worst = 0;
    for (unsigned index = 0; index < nreq; index++)
      if (log[index].latency > worst) worst = log[index].latency;
    if (worst > best) {
      best = worst;
      best_log = log;
      best_release = release;
    }
  }
  std::printf(
      "all %u requesters at once, GATE_DIV %u: order and request-to-grant of the first "
      "round (REQ cycle phase from reset release):\n",
      nreq, div);
  for (unsigned index = 0; index < nreq && index < best_log.size(); index++) {
    const GrantEvent& event = best_log[index];
    const uint64_t req = event.cycle - event.latency;
    std::printf(
        "  grant %2u: channel %2u, REQ in cycle %llu (phase %llu), grant in %llu, "
        "latency %llu\n",
        index, event.chan, static_cast<unsigned long long>(req),
        static_cast<unsigned long long>((req - best_release) % div),
        static_cast<unsigned long long>(event.cycle),
        static_cast<unsigned long long>(event.latency));
  }
  env.require(env.checker().cg_high_since_reset(), "premise: cg_en high from reset");
  std::printf(
      "worst request-to-grant %llu, steady-gating figure %u (premise: cg_en high from reset, "
      "so every enabled cycle is on one grid of GATE_DIV); bound for any cg_en L_RG %u\n",
      static_cast<unsigned long long>(best), bound, latency_rg(nreq, div, burst, 0));
  env.require(best == bound, "the last of the requesters waits exactly the steady-gating figure");
}

// Request-to-grant with cg_en high from reset (steady gating): the scenario of the specification,
// swept over the start offsets.
void test_latency_rg(TopEnv& env, const Args&) {
  const unsigned nreq = env.nreq();
  const unsigned div = env.params().gate_div;
  const unsigned burst = env.params().burst_max;
  const unsigned bound = steady_latency_rg(nreq, div, burst, 0);
  uint64_t best = 0;
  std::string best_text;
  auto run_case = [&](unsigned lead, unsigned offset_mid, unsigned offset_target) {
    env.begin();
    env.run(lead);
    env.checker().clear_grant_log();
    const uint64_t origin = env.cycle();
    env.on_cycle = [&](TopEnv& self) {
      const uint64_t rel = self.cycle() - origin;
      if (nreq > 1 && rel == 0)
        self.start(nreq - 1, window(nreq - 1), window(nreq - 1) + kHalf, burst);
      for (unsigned chan = 1; chan + 1 < nreq; chan++)
        if (rel == offset_mid) self.start(chan, window(chan), window(chan) + kHalf, burst);
      if (rel == offset_target) self.start(0, window(0), window(0) + kHalf, burst);
    };
    env.run(offset_target + 1);
    env.on_cycle = nullptr;
    env.wait_idle();
    for (const GrantEvent& event : env.checker().grant_log())
      if (event.latency > best) {
        best = event.latency;
        best_text = "channel " + std::to_string(event.chan) + " (offsets " +
                    std::to_string(offset_mid) + ", " + std::to_string(offset_target) + ")";
      }
  };
  if (nreq == 1) {
    for (unsigned lead = 0; lead < 2 * div; lead++) run_case(lead, 0, 0);
  } else {
    const unsigned span = 3 * div + 8;
    for (unsigned mid = 1; mid <= span; mid++)
      for (unsigned target = mid; target <= mid + span; target++) run_case(0, mid, target);
  }
  env.require(env.checker().cg_high_since_reset(), "premise: cg_en high from reset");
  std::printf(
      "request-to-grant, premise cg_en high from reset (steady gating): worst measured %llu "
      "cycles at %s; steady-gating figure %u (bound for any cg_en L_RG %u)\n",
      static_cast<unsigned long long>(best), best_text.c_str(), bound,
      latency_rg(nreq, div, burst, 0));
  env.require(best == bound, "the directed scenario reaches the steady-gating figure");
}

// Abort-to-idle with cg_en high from reset (steady gating): abort in the cycle after the sample
// while another channel's B-beat tenure runs.
void test_latency_ai(TopEnv& env, const Args&) {
  const unsigned nreq = env.nreq();
  const unsigned div = env.params().gate_div;
  const unsigned burst = env.params().burst_max;
  const unsigned bound = steady_latency_ai(nreq, div, burst, 0);
  uint64_t best = 0;
  for (unsigned offset = 0; offset < 3 * div + burst + 6; offset++) {
    env.begin();
    const uint64_t before = env.stats().lai_count;
    const uint64_t origin = env.cycle();
    bool fired = false;
    env.on_cycle = [&](TopEnv& self) {
      const uint64_t rel = self.cycle() - origin;
      if (nreq > 1 && rel == 0) self.start(1, window(1), window(1) + kHalf, burst);
      if (rel == offset) self.start(0, window(0), window(0) + kHalf, burst);
      const Prediction& pred = self.pred();
      if (!fired && rel > offset && pred.hs[0] == kHsWait && pred.taken[0]) {
        self.abort(0);
        fired = true;
      }
    };
    env.run(offset + 2);
    env.wait_idle();
    env.on_cycle = nullptr;
    env.require(env.stats().lai_count == before + 1, "the abort after the sample was taken");
    if (env.stats().lai_max > best) best = env.stats().lai_max;
  }
  env.require(env.checker().cg_high_since_reset(), "premise: cg_en high from reset");
  std::printf(
      "abort-to-idle, premise cg_en high from reset (steady gating): worst measured %llu "
      "cycles; steady-gating figure %u (bound for any cg_en L_AI %u)\n",
      static_cast<unsigned long long>(best), bound, latency_ai(nreq, div, burst, 0));
  env.require(best == bound, "the directed scenario reaches the steady-gating figure");
}

// ---------------------------------------------------------------------------------------------
// Latency bounds for any cg_en pattern, reached with patterns from the bounds' derivation.

// Enabled cycles GATE_DIV apart, the most the divider allows, except one `after_grant` cycles
// after each grant pulse (0: none) and, with `on_last_own`, one on the owner's last OWN cycle, so
// that the release in the next cycle waits a whole GATE_DIV for the grant pulse. cg_en low in
// cycle c makes cycle c+1 enabled; cg_en high lets the divider run on.
struct GatePattern {
  unsigned after_grant = 0;
  bool on_last_own = false;
  std::string text() const {
    std::string out = "enabled cycles GATE_DIV apart";
    if (after_grant) out += ", one " + std::to_string(after_grant) + " after each grant pulse";
    if (on_last_own) out += ", one on each owner's last OWN cycle";
    return out;
  }
};

std::vector<GatePattern> gate_patterns(unsigned gate_div) {
  std::vector<GatePattern> patterns;
  for (unsigned after = 0; after < gate_div; after++)
    for (int last_own = 0; last_own < 2; last_own++)
      patterns.push_back(GatePattern{after, last_own != 0});
  return patterns;
}

class GateDriver {
 public:
  GateDriver(const GatePattern& pattern, uint64_t origin) : pattern_(pattern), origin_(origin) {}
  // First in a cycle's hook: sets cg_en of this cycle from the reference model's prediction.
  void drive(TopEnv& env) {
    const Prediction& pred = env.pred();
    const uint64_t cyc = env.cycle();
    if (pred.gnt >= 0 && pattern_.after_grant > 0) enable_at_ = cyc + pattern_.after_grant;
    bool low = enable_at_ == cyc + 1;
    // A zero-wait tenure of N beats owns the bus from first_own to first_own + N.
    if (pattern_.on_last_own && pred.owner >= 0 && !pred.handback &&
        cyc + 1 == pred.first_own + pred.beats)
      low = true;
    env.set_cg(!low);
    if (cyc >= origin_) {
      cg_.push_back(low ? '0' : '1');
      en_.push_back(pred.step_en ? '^' : '.');
    }
  }
  // cg_en and the step enable over cycles [from, to] (absolute), as two strings.
  std::string window(uint64_t from, uint64_t to) const {
    if (from < origin_ || to < from || to - origin_ >= cg_.size()) return "(window not recorded)";
    const size_t first = from - origin_;
    const size_t count = to - from + 1;
    return "cg_en " + cg_.substr(first, count) + "\n    step_en " + en_.substr(first, count);
  }

 private:
  GatePattern pattern_;
  uint64_t origin_;
  uint64_t enable_at_ = 0;
  std::string cg_;
  std::string en_;
};

struct WorstCase {
  uint64_t value = 0;
  std::string what;
  std::string window;
};

void keep_worst_grant(TopEnv& env, const GateDriver& driver, const std::string& what,
                      WorstCase& worst) {
  for (const GrantEvent& event : env.checker().grant_log())
    if (event.waits == 0 && event.latency > worst.value) {
      worst.value = event.latency;
      worst.what = what + ", channel " + std::to_string(event.chan) + " granted " +
                   std::to_string(event.latency) + " cycles after its REQ";
      worst.window = driver.window(event.cycle - event.latency, event.cycle);
    }
}

// Request-to-grant for any cg_en: all channels at once swept over the divider phase, and where the
// first round can wait for a third channel's tenure, the specification's scenario swept over the
// start offsets; each under every pattern of gate_patterns. Every grant is also checked against
// L_RG by the checker.
void test_latency_rg_any_cg(TopEnv& env, const Args&) {
  const unsigned nreq = env.nreq();
  const unsigned div = env.params().gate_div;
  const unsigned burst = env.params().burst_max;
  const unsigned bound = latency_rg(nreq, div, burst, 0);
  const unsigned tenure = burst + 1;
  WorstCase worst;
  unsigned runs = 0;
  for (const GatePattern& pattern : gate_patterns(div)) {
    for (unsigned lead = 0; lead < 2 * div; lead++) {
      env.begin();
      env.run(lead);
      env.checker().clear_grant_log();
      const uint64_t origin = env.cycle();
      GateDriver driver(pattern, origin);
      env.on_cycle = [&](TopEnv& self) {
        driver.drive(self);
        if (self.cycle() == origin)
          for (unsigned chan = 0; chan < nreq; chan++)
            self.start(chan, window(chan), window(chan) + kHalf, burst);
      };
      env.step();
      env.wait_idle();
      env.on_cycle = nullptr;
      runs++;
      keep_worst_grant(env, driver,
                       "all at once, lead " + std::to_string(lead) + ", " + pattern.text(), worst);
    }
  }
  if (first_round_waits_owner(nreq, div) && tenure + div - 1 > 3 * div) {
    const unsigned span = 3 * div + 8;
    for (const GatePattern& pattern : gate_patterns(div)) {
      for (unsigned mid = 1; mid <= span; mid++) {
        for (unsigned target = mid; target <= mid + span; target++) {
          env.begin();
          env.checker().clear_grant_log();
          const uint64_t origin = env.cycle();
          GateDriver driver(pattern, origin);
          env.on_cycle = [&](TopEnv& self) {
            driver.drive(self);
            const uint64_t rel = self.cycle() - origin;
            if (rel == 0) self.start(nreq - 1, window(nreq - 1), window(nreq - 1) + kHalf, burst);
            for (unsigned chan = 1; chan + 1 < nreq; chan++)
              if (rel == mid) self.start(chan, window(chan), window(chan) + kHalf, burst);
            if (rel == target) self.start(0, window(0), window(0) + kHalf, burst);
          };
          env.run(target + 1);
          env.wait_idle();
          env.on_cycle = nullptr;
          runs++;
          keep_worst_grant(env, driver,
                           "offsets " + std::to_string(mid) + ", " + std::to_string(target) +
                               ", " + pattern.text(),
                           worst);
        }
      }
    }
  }
  std::printf("request-to-grant, any cg_en (%u runs): measured %llu, formula L_RG %u\n", runs,
              static_cast<unsigned long long>(worst.value), bound);
  std::printf("  worst at %s\n    %s\n", worst.what.c_str(), worst.window.c_str());
  std::printf("  (steady-gating figure %u)\n", steady_latency_rg(nreq, div, burst, 0));
  env.require(worst.value == bound, "a cg_en pattern reaches L_RG");
}

// Abort-to-idle for any cg_en: another channel's B-beat tenure, this channel sampled after it and
// aborted the cycle after the sample, swept over the start offset under every pattern.
void test_latency_ai_any_cg(TopEnv& env, const Args&) {
  const unsigned nreq = env.nreq();
  const unsigned div = env.params().gate_div;
  const unsigned burst = env.params().burst_max;
  const unsigned bound = latency_ai(nreq, div, burst, 0);
  WorstCase worst;
  unsigned runs = 0;
  for (const GatePattern& pattern : gate_patterns(div)) {
    for (unsigned offset = 0; offset < 3 * div + burst + 6; offset++) {
      env.begin();
      const uint64_t before = env.stats().lai_count;
      const uint64_t origin = env.cycle();
      GateDriver driver(pattern, origin);
      bool fired = false;
      uint64_t abort_at = 0;
      env.on_cycle = [&](TopEnv& self) {
        driver.drive(self);
        const uint64_t rel = self.cycle() - origin;
        if (nreq > 1 && rel == 0) self.start(1, window(1), window(1) + kHalf, burst);
        if (rel == offset) self.start(0, window(0), window(0) + kHalf, burst);
        const Prediction& pred = self.pred();
        if (!fired && rel > offset && pred.hs[0] == kHsWait && pred.taken[0]) {
          self.abort(0);
          fired = true;
          abort_at = self.cycle();
        }
      };
      env.run(offset + 2);
      env.wait_idle();
      env.on_cycle = nullptr;
      runs++;
      env.require(env.stats().lai_count == before + 1, "the abort after the sample was taken");
      const uint64_t value = env.checker().last_abort_latency();
      if (value > worst.value) {
        worst.value = value;
        worst.what = "offset " + std::to_string(offset) + ", " + pattern.text() +
                     ", abort in the cycle after the sample";
        worst.window = driver.window(abort_at, abort_at + value);
      }
    }
  }
  std::printf("abort-to-idle, any cg_en (%u runs): measured %llu, formula L_AI %u\n", runs,
              static_cast<unsigned long long>(worst.value), bound);
  std::printf("  worst at %s\n    %s\n", worst.what.c_str(), worst.window.c_str());
  std::printf("  (steady-gating figure %u)\n", steady_latency_ai(nreq, div, burst, 0));
  env.require(worst.value == bound, "a cg_en pattern reaches L_AI");
}

// Bus utilisation (data beats per cycle), a measurement with no pass threshold.
void test_utilisation(TopEnv& env, const Args&) {
  env.begin();
  const unsigned nreq = env.nreq();
  const unsigned count = 1024;
  auto measure = [&](unsigned chans, bool cg_on) {
    env.set_cg(cg_on);
    env.run(4);
    const uint64_t beats = env.stats().data_beats;
    const uint64_t first = env.cycle();
    for (unsigned chan = 0; chan < chans; chan++)
      env.start(chan, window(chan), window(chan) + kHalf, count);
    env.step();
    env.wait_idle();
    // wait_idle returns in the first cycle with every busy pin low.
    const uint64_t cycles = env.cycle() - first;
    const uint64_t moved = env.stats().data_beats - beats;
    std::printf(
        "utilisation: %u channel(s) x %u words, GATE_DIV %u, cg_en %d: %llu data beats "
        "in %llu cycles = %.1f%% (measurement, no pass threshold)\n",
        chans, count, env.params().gate_div, cg_on ? 1 : 0, static_cast<unsigned long long>(moved),
        static_cast<unsigned long long>(cycles), 100.0 * moved / cycles);
  };
  measure(1, true);
  measure(nreq, true);
  measure(1, false);
  measure(nreq, false);
  env.set_cg(true);
}

// Reset in operation, in several phases; afterwards every channel copies again.
void test_reset_in_op(TopEnv& env, const Args&) {
  env.begin();
  const unsigned nreq = env.nreq();
  const unsigned burst = env.params().burst_max;
  unsigned round = 0;
  auto traffic = [&]() {
    for (unsigned chan = 0; chan < nreq; chan++)
      env.start(chan, window(chan) + 0x800 * (round % 8),
                window(chan) + kHalf + 0x800 * (round % 8), 2 * burst + chan);
    round++;
  };
  auto reset_when = [&](const std::function<bool(TopEnv&)>& cond, unsigned cycles,
                        const std::string& what) {
    bool fired = false;
    env.on_cycle = [&](TopEnv& self) {
      if (!fired && cond(self)) {
        fired = true;
        self.set_reset(true);
      }
    };
    env.run_until([&] { return fired; }, 20000, what);
    env.on_cycle = nullptr;
    env.run(cycles);
    env.set_reset(false);
    // Every channel copies correctly after the reset.
    traffic();
    env.step();
    env.wait_idle();
  };
  traffic();
  reset_when([](TopEnv& self) { return self.pred().hs[0] == kHsWait; }, 1, "channel 0 waiting");
  traffic();
  reset_when(
      [&](TopEnv& self) {
        return self.pred().owner >= 0 && !self.pred().write && self.pred().presented >= 3;
      },
      2, "a read burst in progress");
  env.slave().set_wait(0.5, 3);
  traffic();
  reset_when(
      [&](TopEnv& self) {
        return self.pred().owner >= 0 && self.pred().write && self.pred().presented >= 2;
      },
      1, "a write burst with wait states in progress");
  env.slave().set_wait(0.0, 0);
  env.slave().set_error(window(0) + 0x800 * (round % 8), true, false);
  traffic();
  reset_when(
      [&](TopEnv& self) {
        return self.pred().owner == 0 && self.cycle() == self.pred().first_own + 1;
      },
      1, "the first cycle of an ERROR response");
  env.slave().clear_errors();
  traffic();
  env.set_cg(false);
  reset_when([](TopEnv& self) { return self.pred().arb != kArbIdle; }, 5, "an arbitration round");
  env.set_cg(true);
  env.require(env.stats().resets_in_op >= 5, "five resets landed in operation");
}

// ---------------------------------------------------------------------------------------------
// Random traffic on a fixed seed, knobs from a configuration file.

struct RandomCfg {
  uint64_t cycles = 20000;
  double wait_prob = 0.2;
  unsigned max_waits = 3;
  unsigned error_pct = 10;
  double start_prob = 0.05;
  double abort_prob = 0.002;
  double busy_start_prob = 0.002;
  unsigned bad_pct = 10;
  double reset_prob = 0.0;
  bool cg_toggle = false;
  double hang_clear_prob = 0.0;
  unsigned max_count = 80;
  unsigned long_pct = 5;
  unsigned long_count = 600;
  unsigned overlap_pct = 15;
};

bool load_cfg(const std::string& path, RandomCfg& cfg, std::string& problem) {
  std::ifstream file(path);
  if (!file) {
    problem = "cannot read configuration " + path;
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    const size_t eq = line.find('=');
    std::string key = line.substr(0, eq);
    key.erase(0, key.find_first_not_of(" \t"));
    key.erase(key.find_last_not_of(" \t") + 1);
    if (key.empty()) continue;
    if (eq == std::string::npos) {
      problem = "line without '=' in " + path + ": " + line;
      return false;
    }
    std::istringstream value(line.substr(eq + 1));
    double number = 0;
    if (!(value >> number)) {
      problem = "value of " + key + " in " + path + " is not a number";
      return false;
    }
    if (key == "cycles")
      cfg.cycles = static_cast<uint64_t>(number);
    else if (key == "wait_prob")
      cfg.wait_prob = number;
    else if (key == "max_waits")
      cfg.max_waits = static_cast<unsigned>(number);
    else if (key == "error_pct")
      cfg.error_pct = static_cast<unsigned>(number);
    else if (key == "start_prob")
      cfg.start_prob = number;
    else if (key == "abort_prob")
      cfg.abort_prob = number;
    else if (key == "busy_start_prob")
      cfg.busy_start_prob = number;
    else if (key == "bad_pct")
      cfg.bad_pct = static_cast<unsigned>(number);
    else if (key == "reset_prob")
      cfg.reset_prob = number;
    else if (key == "cg_toggle")
      cfg.cg_toggle = number != 0;
    else if (key == "hang_clear_prob")
      cfg.hang_clear_prob = number;
    else if (key == "max_count")
      cfg.max_count = static_cast<unsigned>(number);
    else if (key == "long_pct")
      cfg.long_pct = static_cast<unsigned>(number);
    else if (key == "long_count")
      cfg.long_count = static_cast<unsigned>(number);
    else if (key == "overlap_pct")
      cfg.overlap_pct = static_cast<unsigned>(number);
    else {
      problem = "unknown key " + key + " in " + path;
      return false;
    }
  }
  return true;
}

class RandomTraffic {
 public:
  RandomTraffic(TopEnv& env, const RandomCfg& cfg) : env_(env), cfg_(cfg) {
    for (unsigned chan = 0; chan < kMaxReq; chan++) target_[chan] = -1;
  }

  void run() {
    env_.begin();
    env_.slave().set_wait(cfg_.wait_prob, cfg_.max_waits);
    end_ = env_.cycle() + cfg_.cycles;
    env_.on_cycle = [this](TopEnv&) { tick(); };
    env_.run_until([this] { return env_.cycle() >= end_; }, cfg_.cycles + 10, "random run");
    stopping_ = true;
    env_.run_until([this] { return reset_left_ == 0 && !env_.any_busy(); }, 200000, "drain");
    env_.on_cycle = nullptr;
  }

 private:
  void tick() {
    const unsigned nreq = env_.nreq();
    if (reset_left_ > 0) {
      if (--reset_left_ == 0) env_.set_reset(false);
      return;
    }
    if (!stopping_ && env_.chance(cfg_.reset_prob)) {
      env_.set_reset(true);
      reset_left_ = 1 + static_cast<unsigned>(env_.random(3));
      return;
    }
    if (cfg_.cg_toggle && env_.chance(0.02)) {
      cg_ = !cg_;
      env_.set_cg(cg_);
    }
    if (cfg_.hang_clear_prob > 0 && env_.chance(cfg_.hang_clear_prob)) env_.hang_clear_pulse();
    for (unsigned chan = 0; chan < nreq; chan++) {
      if (!env_.busy(chan)) {
        target_[chan] = -1;
        if (!stopping_ && env_.chance(cfg_.start_prob))
          start_random(chan);
        else if (env_.chance(0.002))
          env_.abort(chan);  // ignored while not busy
        continue;
      }
      // The CHECK cycle after an accepted start: an abort or a start aimed at it.
      const bool check_cycle = env_.cycle() == started_[chan] + 1;
      if (check_cycle && check_abort_[chan]) env_.abort(chan);
      if (!stopping_ && (env_.chance(cfg_.busy_start_prob) || (check_cycle && check_start_[chan])))
        env_.start(chan, static_cast<uint32_t>(env_.rng()()), static_cast<uint32_t>(env_.rng()()),
                   static_cast<uint32_t>(env_.random(100)));
      if (target_[chan] < 0 && env_.chance(cfg_.abort_prob))
        target_[chan] = static_cast<int>(env_.random(kAbPhaseCount + 3));
      if (target_[chan] >= 0 && abort_now(chan, static_cast<unsigned>(target_[chan]))) {
        env_.abort(chan);
        target_[chan] = -1;
      }
    }
  }

  // Targets past the phase list mean "this cycle".
  bool abort_now(unsigned chan, unsigned target) {
    const Prediction& pred = env_.pred();
    const CycleRec& cur = env_.now();
    const bool waiting = pred.hs[chan] == kHsWait;
    const bool owning = pred.owner == static_cast<int>(chan) && env_.cycle() >= pred.first_own;
    switch (target) {
      case kAbWaitEnLow: return waiting && !pred.step_en && !pred.taken[chan];
      case kAbSampleCycle: return waiting && pred.sampling && pred.pick == chan;
      case kAbAfterSample: return waiting && pred.taken[chan];
      case kAbGrantCycle: return waiting && pred.gnt == static_cast<int>(chan);
      case kAbFirstOwn: return owning && env_.cycle() == pred.first_own;
      case kAbMidBurst: return owning && cur.bus.htrans == kHtransSeq;
      case kAbLastBeatIncr16:
        return owning && pred.hburst == kHburstIncr16 && pred.presented == 15 &&
               cur.bus.htrans == kHtransSeq;
      case kAbLastData:
        return owning && cur.bus.htrans == kHtransIdle && pred.presented == pred.beats;
      case kAbBetween: return pred.released[chan];
      default: return target >= kAbPhaseCount || env_.chance(0.05);
    }
  }

  void start_random(unsigned chan) {
    const unsigned wb = env_.wb();
    const uint32_t base = window(chan);
    clear_errors(chan);
    started_[chan] = env_.cycle();
    check_abort_[chan] = env_.chance(0.03);
    check_start_[chan] = env_.chance(0.03);
    if (env_.random(100) < cfg_.bad_pct) {
      const uint64_t kind = env_.random(4);
      uint32_t src = base + static_cast<uint32_t>(env_.random(kHalf / wb)) * wb;
      uint32_t dst = base + kHalf + static_cast<uint32_t>(env_.random(kHalf / 2 / wb)) * wb;
      uint32_t count = 1 + static_cast<uint32_t>(env_.random(40));
      bool abort = false;
      if (kind == 0) {
        (env_.chance(0.5) ? src : dst) += 1 + static_cast<uint32_t>(env_.random(wb - 1));
      } else if (kind == 1) {
        count = 0;
      } else if (kind == 2) {
        const uint32_t words = 1 + static_cast<uint32_t>(env_.random(8));
        (env_.chance(0.5) ? src : dst) = static_cast<uint32_t>(0x100000000ULL - words * wb);
        count = words + 1 + static_cast<uint32_t>(env_.random(20));
      } else {
        abort = true;
      }
      env_.start(chan, src, dst, count, abort);
      return;
    }
    uint32_t count;
    if (env_.random(100) < cfg_.long_pct) {
      count = 1 + static_cast<uint32_t>(env_.random(cfg_.long_count));
    } else if (env_.chance(0.3)) {
      const uint32_t picks[] = {1, 4, 8, 15, 16, 17, 32, 33};
      count = picks[env_.random(8)];
    } else {
      count = 1 + static_cast<uint32_t>(env_.random(cfg_.max_count));
    }
    const uint32_t limit = kHalf / wb / 2;
    if (count > limit) count = limit;
    auto pick_addr = [&](uint32_t low) {
      if (env_.chance(0.35)) {
        const uint32_t kb = 1 + static_cast<uint32_t>(env_.random(kHalf / kKbBytes / 2));
        return low + kb * kKbBytes - static_cast<uint32_t>(env_.random(20)) * wb;
      }
      return low + static_cast<uint32_t>(env_.random((kHalf / 2) / wb)) * wb;
    };
    const uint32_t src = pick_addr(base);
    uint32_t dst = pick_addr(base + kHalf);
    if (env_.random(100) < cfg_.overlap_pct) {
      const int64_t shift = (static_cast<int64_t>(env_.random(33)) - 16) * wb;
      dst = static_cast<uint32_t>(static_cast<int64_t>(src) + shift);
      if (dst < base) dst = base;
    }
    if (env_.random(100) < cfg_.error_pct) {
      const bool write = env_.chance(0.5);
      const uint32_t word = static_cast<uint32_t>(env_.random(count));
      const uint32_t addr = (write ? dst : src) + word * wb;
      env_.slave().set_error(addr, !write, write);
      errors_[chan].push_back(addr);
    }
    env_.start(chan, src, dst, count);
  }

  void clear_errors(unsigned chan) {
    for (uint32_t addr : errors_[chan]) env_.slave().set_error(addr, false, false);
    errors_[chan].clear();
  }

  TopEnv& env_;
  RandomCfg cfg_;
  uint64_t end_ = 0;
  bool stopping_ = false;
  bool cg_ = true;
  unsigned reset_left_ = 0;
  int target_[kMaxReq];
  uint64_t started_[kMaxReq] = {};
  bool check_abort_[kMaxReq] = {};
  bool check_start_[kMaxReq] = {};
  std::vector<uint32_t> errors_[kMaxReq];
};

void test_random(TopEnv& env, const Args& args) {
  RandomCfg cfg;
  std::string problem;
  if (!load_cfg(args.get("cfg", ""), cfg, problem)) env.fail(problem);
  std::printf("random traffic, seed %d, %llu cycles\n", Verilated::threadContextp()->randSeed(),
              static_cast<unsigned long long>(cfg.cycles));
  RandomTraffic traffic(env, cfg);
  traffic.run();
  const Stats& st = env.stats();
  env.require(st.endings[kStOk] > 0 && st.data_beats > 0, "the run copied data");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);
  const Args args(argc, argv);
  const std::string test = args.get("test");
  const std::string name = args.get("name", "top_" + test);
  int exit_code = 1;
  {
    TopEnv env(name, context.get());
    try {
      if (test == "one_copy")
        test_one_copy(env, args);
      else if (test == "all_channels")
        test_all_channels(env, args);
      else if (test == "burst_types")
        test_burst_types(env, args);
      else if (test == "kb_split")
        test_kb_split(env, args);
      else if (test == "overlap")
        test_overlap(env, args);
      else if (test == "max_count")
        test_max_count(env, args);
      else if (test == "zero_count")
        test_zero_count(env, args);
      else if (test == "misaligned")
        test_misaligned(env, args);
      else if (test == "range")
        test_range(env, args);
      else if (test == "start_busy")
        test_start_busy(env, args);
      else if (test == "check_cycle")
        test_check_cycle(env, args);
      else if (test == "bus_error")
        test_bus_error(env, args);
      else if (test == "abort")
        test_abort(env, args);
      else if (test == "all_at_once")
        test_all_at_once(env, args);
      else if (test == "latency_rg")
        test_latency_rg(env, args);
      else if (test == "latency_ai")
        test_latency_ai(env, args);
      else if (test == "latency_rg_any_cg")
        test_latency_rg_any_cg(env, args);
      else if (test == "latency_ai_any_cg")
        test_latency_ai_any_cg(env, args);
      else if (test == "utilisation")
        test_utilisation(env, args);
      else if (test == "reset_in_op")
        test_reset_in_op(env, args);
      else if (test == "random")
        test_random(env, args);
      else
        env.fail("unknown test '" + test + "'");
      exit_code = env.finish();
    } catch (const TestFailed&) {
      for (const std::string& text : env.checker().failures())
        std::printf("ERROR %s\n", text.c_str());
      env.print_trace();
      std::printf("FAIL %s\n", name.c_str());
      exit_code = 1;
    }
    zdma_write_coverage(context.get());
  }
  return exit_code;
}
