// Reference model of zdma_trace, written from its specification page (Registers, Register
// details, States): the register file and its PSLVERR rules, the trigger, store-on-change with
// delta and mark, the ring of PRE + 1 entries, POST entries after the trigger, STATUS, TRIG_POS,
// WINDOW and the readout order. step() takes one clock edge with the cycle's inputs and the APB
// access completing in it (read data is what respond() gives at the read's SETUP edge);
// step_apb() takes the APB pins and pclken instead and follows the slave's APB edges itself.
#pragma once
#include <cstdint>
#include <vector>

namespace trace_tb {

enum State : unsigned { kIdle = 0, kArmed = 1, kTriggered = 2, kDone = 3 };

// Register offsets of the page's map.
static const uint32_t kCtrl = 0x000, kMask = 0x004, kMatch = 0x008, kEdge = 0x00C, kPre = 0x010,
                      kPost = 0x014, kStatus = 0x018, kTrigPos = 0x01C, kWindow = 0x020,
                      kEntryBase = 0x800;
// CTRL bits.
static const uint32_t kArm = 1u << 0, kDisarm = 1u << 1, kEnMatch = 1u << 4, kEnEdge = 1u << 5,
                      kEnExt = 1u << 6, kCombineAnd = 1u << 8;
static const uint32_t kCtrlCfgBits = kEnMatch | kEnEdge | kEnExt | kCombineAnd;

struct Entry {
  uint32_t sample = 0;
  uint32_t delta = 0;
  bool mark = false;
};

struct Access {
  bool valid = false;  // an APB access completes in this cycle
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  unsigned strb = 0xF;
};

struct Response {
  bool pslverr = false;
  uint32_t rdata = 0;
};

// The APB slave's inputs in one cycle, with pclken (Ports; Register details, APB timing).
struct ApbCycle {
  bool pclken = true;
  bool psel = false;
  bool penable = false;
  uint32_t paddr = 0;
  bool pwrite = false;
  uint32_t pwdata = 0;
  unsigned pstrb = 0;
};

// The slave's outputs as the page fixes them in one cycle: PREADY always; PSLVERR low outside
// ACCESS and the transfer's answer at the ACCESS edge that completes it; PRDATA through the
// ACCESS of a read.
struct ApbExpect {
  bool pready = true;
  bool pslverr_fixed = false;
  bool pslverr = false;
  bool prdata_fixed = false;
  uint32_t prdata = 0;
  bool completes = false;  // the ACCESS edge with PREADY high: the transfer's answer and effect
  bool setup_edge = false;
};

class TraceModel {
 public:
  TraceModel(unsigned width, unsigned depth, unsigned delta_w)
      : width_(width), depth_(depth), delta_w_(delta_w) {
    width_mask_ = width >= 32 ? 0xffffffffu : ((1u << width) - 1u);
    delta_max_ = (1u << delta_w) - 1u;
    reset();
  }

  unsigned state() const { return state_; }
  unsigned depth() const { return depth_; }
  uint32_t delta_max() const { return delta_max_; }
  uint32_t pre() const { return pre_; }
  uint32_t post() const { return post_; }
  bool overflow() const { return overflow_; }
  // Logical contents in readout order (valid in DONE).
  std::vector<Entry> kept() const {
    std::vector<Entry> out(ring_.begin(), ring_.end());
    out.insert(out.end(), after_.begin(), after_.end());
    return out;
  }
  unsigned trig_index() const { return trig_index_; }
  uint32_t trig_stamp() const { return stamp_; }
  // Stores in this capture, and stores before the trigger (kept or overwritten).
  uint64_t stores() const { return stores_; }
  uint64_t pre_stores() const { return pre_stores_; }

  // The response to an access completing in the current cycle, before the clock edge.
  Response respond(const Access& acc) const {
    Response resp;
    if (!acc.write) {
      resp.rdata = read_value(acc.addr & 0xffcu);
      return resp;
    }
    resp.pslverr = !write_allowed(acc);
    return resp;
  }

  // The slave's outputs in a cycle with these APB inputs, before the clock edge. PREADY is a
  // register: low from an ENTRY read's SETUP edge up to and including its first ACCESS edge.
  ApbExpect expect_apb(const ApbCycle& in) const {
    ApbExpect want;
    want.pready = !apb_wait_;
    const bool access = in.psel && in.penable;
    want.setup_edge = in.pclken && in.psel && !in.penable;
    if (!access) {
      want.pslverr_fixed = true;
      return want;
    }
    if (!apb_active_) return want;
    if (!apb_req_.write) {
      want.prdata_fixed = true;
      want.prdata = apb_rdata_;
    }
    if (in.pclken && want.pready) {
      want.completes = true;
      want.pslverr_fixed = true;
      want.pslverr = apb_req_.write && !(apb_setup_ok_ && access_allowed(apb_req_));
    }
    return want;
  }

  // One clock edge with the APB pins: the slave steps only at APB edges, the capture every cycle,
  // reset at every edge.
  void step_apb(bool rst_n, uint32_t probe, bool ext_trig, const ApbCycle& in) {
    if (!rst_n) {
      reset();
      return;
    }
    const ApbExpect want = expect_apb(in);
    Access acc;
    if (want.completes) {
      acc = apb_req_;
      acc.valid = true;
      // The address and PRE/POST checks were decided at the SETUP edge.
      if (acc.write && !apb_setup_ok_) acc.valid = false;
      apb_active_ = false;
    } else if (in.pclken && apb_active_ && in.psel && in.penable) {
      // The first ACCESS edge of an ENTRY read: its one wait state.
      apb_wait_ = false;
    }
    if (want.setup_edge) {
      apb_req_ = Access();
      apb_req_.write = in.pwrite;
      apb_req_.addr = in.paddr & 0xfffu;
      apb_req_.wdata = in.pwdata;
      apb_req_.strb = in.pstrb;
      // Read data as the registers and entries stand in this cycle, before its capture write.
      apb_rdata_ = in.pwrite ? 0u : read_value(apb_req_.addr & 0xffcu);
      apb_setup_ok_ = !in.pwrite || setup_allowed(apb_req_);
      apb_wait_ = !in.pwrite && (apb_req_.addr & 0xffcu) >= kEntryBase;
      apb_active_ = true;
    }
    step(rst_n, probe, ext_trig, acc);
  }

  // One clock edge with this cycle's inputs.
  void step(bool rst_n, uint32_t probe, bool ext_trig, const Access& acc) {
    if (!rst_n) {
      reset();
      return;
    }
    // The busy check and the enables' write see the state of the ACCESS edge's cycle, before
    // this cycle's capture step moves it.
    const bool write_taken = acc.valid && acc.write && write_allowed(acc);
    const bool busy_before = busy();
    probe &= width_mask_;
    // Capture of this cycle.
    if (state_ == kArmed || state_ == kTriggered) {
      // One past the field's top value means the delta saturated.
      if (count_ <= delta_max_) ++count_;
      const bool first = first_cycle_;
      const bool trig = state_ == kArmed && !first && trigger(probe, ext_trig);
      const bool changed = probe != last_sample_;
      if (state_ == kArmed) {
        if (trig) {
          store(probe, true);
          state_ = kTriggered;
        } else if (first || changed) {
          store(probe, false);
          ++pre_stores_;
        }
      } else {
        // TRIGGERED: store-on-change until POST entries follow the trigger, then DONE.
        if (after_.size() < post_ && changed) store(probe, false);
        if (after_.size() == post_) state_ = kDone;
      }
      first_cycle_ = false;
      // Cycles from the first armed cycle up to the trigger cycle, saturating in 16 bits.
      if (!trig && state_ == kArmed && stamp_ < 0xffffu) ++stamp_;
    }
    prev_probe_ = probe;
    // Register writes take effect at the edge that ends their ACCESS.
    if (write_taken) apply_write(acc, busy_before);
  }

 private:
  void reset() {
    state_ = kIdle;
    ctrl_cfg_ = 0;
    mask_ = match_ = edge_ = 0;
    pre_ = post_ = window_ = 0;
    stamp_ = 0;
    ring_.clear();
    after_.clear();
    overflow_ = false;
    trig_index_ = 0;
    stores_ = pre_stores_ = 0;
    first_cycle_ = false;
    apb_active_ = false;
    apb_wait_ = false;
    apb_setup_ok_ = false;
    apb_rdata_ = 0;
    apb_req_ = Access();
  }

  bool trigger(uint32_t probe, bool ext) const {
    const bool match = ((probe ^ match_) & mask_ & width_mask_) == 0;
    const bool edge = ((probe ^ prev_probe_) & edge_ & width_mask_) != 0;
    const bool en_match = ctrl_cfg_ & kEnMatch, en_edge = ctrl_cfg_ & kEnEdge,
               en_ext = ctrl_cfg_ & kEnExt;
    if (!en_match && !en_edge && !en_ext) return false;
    if (ctrl_cfg_ & kCombineAnd)
      return (!en_match || match) && (!en_edge || edge) && (!en_ext || ext);
    return (en_match && match) || (en_edge && edge) || (en_ext && ext);
  }

  void store(uint32_t probe, bool mark) {
    Entry entry;
    entry.sample = probe;
    entry.delta = stores_ == 0 ? 0 : (count_ > delta_max_ ? delta_max_ : count_);
    entry.mark = mark;
    if (stores_ != 0 && count_ > delta_max_) overflow_ = true;
    if (state_ == kArmed) {
      ring_.push_back(entry);
      // The ring holds PRE + 1 entries; with the trigger entry in it, PRE come before.
      if (ring_.size() > pre_ + 1) ring_.erase(ring_.begin());
      if (mark) trig_index_ = unsigned(ring_.size() - 1);
    } else {
      after_.push_back(entry);
    }
    last_sample_ = probe;
    count_ = 0;
    ++stores_;
  }

  bool is_cfg(uint32_t addr) const {
    return addr == kCtrl || addr == kMask || addr == kMatch || addr == kEdge || addr == kPre ||
           addr == kPost;
  }
  bool busy() const { return state_ == kArmed || state_ == kTriggered; }
  // Pages of 256 entries; one page when DEPTH is 256 or less.
  uint32_t pages() const { return depth_ > 256 ? depth_ / 256 : 1; }

  bool write_allowed(const Access& acc) const {
    return setup_allowed(acc) && access_allowed(acc);
  }
  // The checks decided at the SETUP edge: strobe, address, WINDOW's page, the PRE/POST fit.
  bool setup_allowed(const Access& acc) const {
    const uint32_t addr = acc.addr & 0xffcu;
    if (acc.strb != 0xF) return false;
    // WINDOW is the readout page, not capture configuration: taken in every state.
    if (addr == kWindow) return acc.wdata < pages();
    if (!is_cfg(addr)) return false;
    if (addr == kPre) return acc.wdata <= depth_ - 2 && post_ <= depth_ - 1 - acc.wdata;
    if (addr == kPost) return acc.wdata <= depth_ - 1 - pre_;
    return true;
  }
  // The busy check, decided at the ACCESS edge: only a CTRL write with disarm is taken while a
  // capture runs.
  bool access_allowed(const Access& acc) const {
    const uint32_t addr = acc.addr & 0xffcu;
    if (addr == kWindow || !busy()) return true;
    return addr == kCtrl && (acc.wdata & kDisarm);
  }

  void apply_write(const Access& acc, bool was_busy) {
    switch (acc.addr & 0xffcu) {
      case kCtrl:
        // The enables are written in IDLE and DONE only; disarm wins over arm.
        if (!was_busy) ctrl_cfg_ = acc.wdata & kCtrlCfgBits;
        if (acc.wdata & kDisarm) state_ = kIdle;
        else if (acc.wdata & kArm) arm();
        break;
      case kWindow: window_ = acc.wdata; break;
      case kMask: mask_ = acc.wdata & width_mask_; break;
      case kMatch: match_ = acc.wdata & width_mask_; break;
      case kEdge: edge_ = acc.wdata & width_mask_; break;
      case kPre: pre_ = acc.wdata; break;
      case kPost: post_ = acc.wdata; break;
      default: break;
    }
  }

  void arm() {
    state_ = kArmed;
    ring_.clear();
    after_.clear();
    overflow_ = false;
    trig_index_ = 0;
    stamp_ = 0;
    count_ = 0;
    stores_ = pre_stores_ = 0;
    first_cycle_ = true;
  }

  uint32_t read_value(uint32_t addr) const {
    switch (addr) {
      case kCtrl: return ctrl_cfg_;
      case kMask: return mask_;
      case kMatch: return match_;
      case kEdge: return edge_;
      case kPre: return pre_;
      case kPost: return post_;
      case kStatus:
        return state_ | (overflow_ ? 1u << 4 : 0u) | (uint32_t(ring_.size() + after_.size()) << 16);
      // Index 0 and the running count while ARMED.
      case kTrigPos: return trig_index_ | (stamp_ << 16);
      case kWindow: return window_;
      default: break;
    }
    // The readout window in every state; entries at or above the count read 0, and so does
    // every address outside the map.
    if (addr >= kEntryBase) {
      const unsigned index = window_ * 256 + (addr - kEntryBase) / 8;
      const std::vector<Entry> all = kept();
      if (index >= all.size()) return 0;
      if (addr & 4) return (all[index].delta & delta_max_) | (all[index].mark ? 1u << 31 : 0u);
      return all[index].sample;
    }
    return 0;
  }

  unsigned width_, depth_, delta_w_;
  uint32_t width_mask_, delta_max_;
  unsigned state_ = kIdle;
  uint32_t ctrl_cfg_ = 0, mask_ = 0, match_ = 0, edge_ = 0, pre_ = 0, post_ = 0;
  std::vector<Entry> ring_, after_;
  bool overflow_ = false;
  unsigned trig_index_ = 0;
  uint32_t stamp_ = 0, count_ = 0, window_ = 0;
  uint32_t last_sample_ = 0, prev_probe_ = 0;
  uint64_t stores_ = 0, pre_stores_ = 0;
  bool first_cycle_ = false;
  // The APB slave between its SETUP edge and the ACCESS edge that completes the transfer.
  bool apb_active_ = false, apb_wait_ = false, apb_setup_ok_ = false;
  uint32_t apb_rdata_ = 0;
  Access apb_req_;
};

}  // namespace trace_tb
