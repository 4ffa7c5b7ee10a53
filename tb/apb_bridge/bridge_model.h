// Reference models of zdma_apb_bridge, written from its specification page: the address map and
// strobes, a cycle model of the pins (AHB response, APB FSM stepping at APB edges), and a model
// of the register contents of the APB slaves (per-slave byte memories, strobes applied).
#pragma once
#include <cstdint>
#include <map>
#include <set>
#include <vector>

struct BridgeMap {
  std::vector<uint32_t> base;
  std::vector<uint32_t> size;
  // The lowest-index region holding addr, -1 when unmapped; computed without overflow.
  int slave_of(uint32_t addr) const {
    for (size_t index = 0; index < base.size(); ++index) {
      const uint64_t low = base[index];
      if (addr >= low && uint64_t(addr) < low + size[index]) return int(index);
    }
    return -1;
  }
};

// The decode of one AHB transfer as the page's table gives it.
struct Decoded {
  int slave = -1;
  bool refused = true;
  uint8_t strb = 0;
  uint8_t prot = 0;
};

inline Decoded decode(const BridgeMap& map, uint32_t addr, bool write, unsigned hsize,
                      unsigned hprot) {
  Decoded result;
  result.slave = map.slave_of(addr);
  bool aligned = false;
  uint8_t strb = 0;
  if (hsize == 0) {
    aligned = true;
    strb = uint8_t(0x1u << (addr & 3));
  } else if (hsize == 1) {
    aligned = (addr & 1) == 0;
    strb = uint8_t(0x3u << (addr & 3));
  } else if (hsize == 2) {
    aligned = (addr & 3) == 0;
    strb = 0xf;
  }
  result.refused = result.slave < 0 || !aligned;
  result.strb = write ? strb : 0;
  // PPROT[0] privileged = HPROT[1], PPROT[1] secure = 0, PPROT[2] instruction = !HPROT[0].
  result.prot = uint8_t(((hprot >> 1) & 1) | ((~hprot & 1) << 2));
  return result;
}

// The register contents before any write: a fixed pattern of slave and word address.
inline uint32_t initial_word(int slave, uint32_t word_addr) {
  uint32_t value = word_addr * 0x9e3779b1u ^ uint32_t(slave + 1) * 0x85ebca6bu;
  return value ^ (value >> 15);
}

class ContentModel {
 public:
  uint32_t read(int slave, uint32_t addr) const {
    const auto found = words_.find(key(slave, addr));
    return found == words_.end() ? initial_word(slave, addr >> 2) : found->second;
  }
  void write(int slave, uint32_t addr, uint32_t data, uint8_t strb) {
    uint32_t word = read(slave, addr);
    for (unsigned lane = 0; lane < 4; ++lane)
      if (strb & (1u << lane)) word = (word & ~(0xffu << (8 * lane))) | (data & (0xffu << (8 * lane)));
    words_[key(slave, addr)] = word;
  }
  const std::map<uint64_t, uint32_t>& words() const { return words_; }
  static uint64_t key(int slave, uint32_t addr) { return (uint64_t(slave) << 32) | (addr & ~3u); }

 private:
  std::map<uint64_t, uint32_t> words_;
};

// Inputs of one cycle, as seen at the bridge's pins.
struct CycleIn {
  bool rst_n = false;
  bool hsel = false;
  uint32_t haddr = 0;
  unsigned htrans = 0;
  bool hwrite = false;
  unsigned hsize = 0;
  unsigned hprot = 0;
  uint32_t hwdata = 0;
  bool hready = true;
  bool pclken = true;
  std::vector<bool> pready;
  std::vector<bool> pslverr;
  std::vector<uint32_t> prdata;
};

struct CycleOut {
  bool hreadyout = true;
  bool hresp = false;
  uint32_t hrdata = 0;
  uint32_t psel = 0;
  bool penable = false;
  uint32_t paddr = 0;
  bool pwrite = false;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
  bool operator==(const CycleOut& other) const {
    return hreadyout == other.hreadyout && hresp == other.hresp && hrdata == other.hrdata &&
           psel == other.psel && penable == other.penable && paddr == other.paddr &&
           pwrite == other.pwrite && pwdata == other.pwdata && pstrb == other.pstrb &&
           pprot == other.pprot;
  }
};

// The page's two state machines: the AHB data phase and the APB FSM, which steps only at APB
// edges. A read is ready from its address phase, a write from its first data-phase cycle.
class CycleModel {
 public:
  explicit CycleModel(const BridgeMap& map) : map_(map) {}

  CycleOut outputs(const CycleIn& in) const {
    CycleOut out;
    const bool complete = complete_now(in);
    const bool error = complete && sel_bit(in.pslverr);
    switch (phase_) {
      case Phase::kNone: out.hreadyout = true; out.hresp = false; break;
      case Phase::kErr1: out.hreadyout = false; out.hresp = true; break;
      case Phase::kErr2: out.hreadyout = true; out.hresp = true; break;
      case Phase::kApb: out.hreadyout = complete && !error; out.hresp = error; break;
    }
    out.hrdata = 0;
    for (size_t index = 0; index < map_.base.size(); ++index)
      if (psel_ & (1u << index)) out.hrdata = in.prdata[index];
    out.psel = psel_;
    out.penable = apb_ == Apb::kAccess;
    out.paddr = paddr_;
    out.pwrite = pwrite_;
    out.pwdata = pwdata_;
    out.pstrb = pstrb_;
    out.pprot = pprot_;
    return out;
  }

  void step(const CycleIn& in) {
    if (!in.rst_n) {
      *this = CycleModel(map_);
      return;
    }
    const bool accept = in.hsel && in.hready && (in.htrans & 2);
    const Decoded bus = decode(map_, in.haddr, in.hwrite, in.hsize, in.hprot);
    const bool complete = complete_now(in);
    const bool error = complete && sel_bit(in.pslverr);
    // The transfer ready for SETUP at this edge: the held one, or a read straight from the bus.
    const bool bus_read = accept && !bus.refused && !in.hwrite;
    const bool ready = held_ || bus_read;
    Pending source = held_ ? held_transfer_ : Pending{bus.slave, in.haddr, false, 0, bus.prot};
    bool launched = false;
    if (in.pclken) {
      switch (apb_) {
        case Apb::kIdle:
          if (ready) launched = true;
          break;
        case Apb::kSetup: apb_ = Apb::kAccess; break;
        case Apb::kAccess:
          if (sel_bit(in.pready)) {
            if (ready) {
              launched = true;
            } else {
              apb_ = Apb::kIdle;
              psel_ = 0;
            }
          }
          break;
      }
    }
    if (launched) {
      apb_ = Apb::kSetup;
      psel_ = 1u << source.slave;
      paddr_ = source.addr;
      pwrite_ = source.write;
      pstrb_ = source.strb;
      pprot_ = source.prot;
      if (source.write) pwdata_ = in.hwdata;
      held_ = false;
    }
    if (accept) {
      phase_ = bus.refused ? Phase::kErr1 : Phase::kApb;
      if (!bus.refused && !launched) {
        held_ = true;
        held_transfer_ = Pending{bus.slave, in.haddr, in.hwrite, bus.strb, bus.prot};
      }
    } else if (phase_ == Phase::kApb) {
      if (complete) phase_ = error ? Phase::kErr2 : Phase::kNone;
    } else if (phase_ == Phase::kErr1) {
      phase_ = Phase::kErr2;
    } else {
      phase_ = Phase::kNone;
    }
  }

 private:
  enum class Phase { kNone, kApb, kErr1, kErr2 };
  enum class Apb { kIdle, kSetup, kAccess };
  struct Pending {
    int slave;
    uint32_t addr;
    bool write;
    uint8_t strb;
    uint8_t prot;
  };
  bool sel_bit(const std::vector<bool>& bits) const {
    for (size_t index = 0; index < bits.size(); ++index)
      if ((psel_ & (1u << index)) && bits[index]) return true;
    return false;
  }
  bool complete_now(const CycleIn& in) const {
    return apb_ == Apb::kAccess && in.pclken && sel_bit(in.pready);
  }

  BridgeMap map_;
  Phase phase_ = Phase::kNone;
  Apb apb_ = Apb::kIdle;
  bool held_ = false;
  Pending held_transfer_{0, 0, false, 0, 0};
  uint32_t psel_ = 0;
  uint32_t paddr_ = 0;
  bool pwrite_ = false;
  uint32_t pwdata_ = 0;
  uint8_t pstrb_ = 0;
  uint8_t pprot_ = 0;
};
