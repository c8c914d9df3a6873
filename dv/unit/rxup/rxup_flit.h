// Flit encoder and reference decoder for the unpacker testbench

#ifndef RXUP_FLIT_H
#define RXUP_FLIT_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace rxup {

// Flit geometry, from the interface specification
constexpr int kHalfBits = 1024;
constexpr int kSlots = 14;
constexpr int kHalfSlots = 7;
constexpr int kSlotBits = 128;
constexpr int kHalfSlotBits = 64;
constexpr int kLineBits = 512;
constexpr int kLineSlots = 4;
constexpr int kTagBits = 4;
constexpr int kPools = 10;
constexpr int kClassMax = 4;

// Header fields of half 0
constexpr int kHdrStream = 0;
constexpr int kHdrSeq = 2;
constexpr int kHdrAck = 10;
constexpr int kHdrNak = 18;
constexpr int kHdrMap = 19;
constexpr int kHdrCrd = 33;
constexpr int kCrdBits = 30;

// Receive entry layout (qd_rxent_t: head, mask, atag, data from the top bit down)
constexpr int kEntBits = 720;
constexpr int kEntData = 0;
constexpr int kEntAtag = 512;
constexpr int kEntMask = 528;
constexpr int kEntHead = 592;

enum Pool { kCReq = 0, kCWd, kCSnp, kCRsp, kCDat, kAReq, kAWd, kARsp, kADat, kSDat };

enum Kind {
  kNone = 0x0,
  kMkCReq = 0x1,
  kMkCWreq = 0x2,
  kMkCSnp = 0x3,
  kMkARreq = 0x4,
  kMkAWreq = 0x5,
  kMkCRsp = 0x8,
  kMkCDat = 0x9,
  kMkARsp = 0xA,
  kMkADat = 0xB,
  kMkSDat = 0xC
};

inline const char* pool_name(int pool) {
  static const char* names[kPools] = {"C_REQ", "C_WD",  "C_SNP", "C_RSP", "C_DAT",
                                      "A_REQ", "A_WD",  "A_RSP", "A_DAT", "S_DAT"};
  return names[pool];
}

// Plain bit vector
class Bits {
 public:
  explicit Bits(int n = 0) : n_(n), w_((n + 63) / 64, 0) {}
  int size() const { return n_; }
  bool bit(int i) const { return (w_[i / 64] >> (i % 64)) & 1; }
  void bit(int i, bool v) {
    if (v) {
      w_[i / 64] |= uint64_t{1} << (i % 64);
    } else {
      w_[i / 64] &= ~(uint64_t{1} << (i % 64));
    }
  }
  uint64_t get(int pos, int width) const {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) v |= uint64_t{bit(pos + i)} << i;
    return v;
  }
  void set(int pos, int width, uint64_t v) {
    for (int i = 0; i < width; i++) bit(pos + i, (v >> i) & 1);
  }
  void put(int pos, const Bits& src) {
    for (int i = 0; i < src.n_; i++) bit(pos + i, src.bit(i));
  }
  Bits slice(int pos, int width) const {
    Bits out(width);
    for (int i = 0; i < width; i++) out.bit(i, bit(pos + i));
    return out;
  }
  bool operator==(const Bits& o) const { return n_ == o.n_ && w_ == o.w_; }
  bool operator!=(const Bits& o) const { return !(*this == o); }
  std::string hex() const {
    std::string s;
    char buf[20];
    for (int i = static_cast<int>(w_.size()) - 1; i >= 0; i--) {
      std::snprintf(buf, sizeof(buf), "%016llx", static_cast<unsigned long long>(w_[i]));
      s += buf;
    }
    return s;
  }
  void randomize(std::mt19937_64& rng) {
    for (auto& w : w_) w = rng();
    if (n_ % 64) w_.back() &= (uint64_t{1} << (n_ % 64)) - 1;
  }

 private:
  int n_;
  std::vector<uint64_t> w_;
};

// Kind properties
inline bool kind_full(int kind) { return kind >= 1 && kind <= 7; }
inline bool kind_valid_full(int kind, bool axi) {
  return kind == kMkCReq || kind == kMkCWreq || kind == kMkCSnp ||
         (axi && (kind == kMkARreq || kind == kMkAWreq));
}
inline bool kind_valid_half(int kind, bool axi) {
  return kind == kMkCRsp || kind == kMkCDat ||
         (axi && (kind == kMkARsp || kind == kMkADat || kind == kMkSDat));
}
inline bool kind_line(int kind) {
  return kind == kMkCWreq || kind == kMkAWreq || kind == kMkCDat || kind == kMkADat ||
         kind == kMkSDat;
}
// Class a kind counts in, which is also the pool its header debits
inline int kind_class(int kind) {
  switch (kind) {
    case kMkCReq:
    case kMkCWreq:
      return kCReq;
    case kMkCSnp:
      return kCSnp;
    case kMkARreq:
    case kMkAWreq:
      return kAReq;
    case kMkCRsp:
      return kCRsp;
    case kMkCDat:
      return kCDat;
    case kMkARsp:
      return kARsp;
    case kMkADat:
      return kADat;
    default:
      return kSDat;
  }
}
// Receive queue of the header, -1 when the header travels with its line
inline int kind_head_pool(int kind) {
  switch (kind) {
    case kMkCReq:
    case kMkCWreq:
      return kCReq;
    case kMkCSnp:
      return kCSnp;
    case kMkARreq:
    case kMkAWreq:
      return kAReq;
    case kMkCRsp:
      return kCRsp;
    case kMkARsp:
      return kARsp;
    default:
      return -1;
  }
}
inline int kind_line_pool(int kind) {
  switch (kind) {
    case kMkCWreq:
      return kCWd;
    case kMkAWreq:
      return kAWd;
    case kMkCDat:
      return kCDat;
    case kMkADat:
      return kADat;
    default:
      return kSDat;
  }
}

// One message as the sender sees it
struct Msg {
  int kind = kNone;
  Bits img{kSlotBits};  // slot image, a half message in bits 63:0
  bool partial = false;
  uint64_t mask = ~uint64_t{0};
  Bits line{kLineBits};
  uint16_t atag = 0;
};

struct Push {
  int pool = 0;
  Bits ent{kEntBits};
};

inline Push head_push(const Msg& m) {
  Push p;
  p.pool = kind_head_pool(m.kind);
  if (kind_full(m.kind)) {
    p.ent.put(kEntHead, m.img);
  } else {
    p.ent.put(kEntHead, m.img.slice(0, kHalfSlotBits));
  }
  if (p.pool == kCReq) p.ent.set(kEntMask, 64, m.partial ? m.mask : ~uint64_t{0});
  if (p.pool == kAReq) p.ent.set(kEntMask, 64, ~uint64_t{0});
  return p;
}

inline Push line_push(const Msg& m) {
  Push p;
  p.pool = kind_line_pool(m.kind);
  p.ent.put(kEntData, m.line);
  p.ent.set(kEntAtag, 16, m.atag);
  if (p.pool == kCDat || p.pool == kADat || p.pool == kSDat) {
    p.ent.put(kEntHead, m.img.slice(0, kHalfSlotBits));
  }
  return p;
}

// Messages with the field images of the specification
inline Msg make_msg(int kind, std::mt19937_64& rng, double p_partial = 0.4) {
  Msg m;
  m.kind = kind;
  auto rnd = [&](int bits) { return rng() & ((bits >= 64) ? ~uint64_t{0} : ((uint64_t{1} << bits) - 1)); };
  switch (kind) {
    case kMkCReq:
    case kMkCWreq: {
      uint64_t opcode = (kind == kMkCWreq) ? 4 : std::array<uint64_t, 5>{0, 1, 2, 5, 6}[rng() % 5];
      m.img.set(0, 4, kind);
      m.img.set(4, 4, opcode);
      m.img.set(8, 8, rnd(8));
      m.img.set(16, 42, rnd(42));
      m.img.set(58, 4, rnd(4));
      m.img.set(62, 2, rnd(2));
      m.img.set(64, 4, rnd(4));
      if (kind == kMkCWreq) {
        std::uniform_real_distribution<double> u(0, 1);
        m.partial = u(rng) < p_partial;
        m.img.bit(68, m.partial);
        m.mask = m.partial ? rng() : ~uint64_t{0};
      }
      if (opcode == 5) m.img.set(69, 16, rnd(16));
      break;
    }
    case kMkCSnp:
      m.img.set(0, 4, kind);
      m.img.set(4, 4, rnd(2));
      m.img.set(8, 6, rnd(6));
      m.img.set(16, 42, rnd(42));
      break;
    case kMkARreq:
    case kMkAWreq:
      m.img.randomize(rng);
      m.img.set(0, 4, kind);
      break;
    case kMkCRsp:
    case kMkCDat:
      m.img.set(0, 4, kind);
      m.img.set(4, 4, rnd(3));
      m.img.set(8, 8, rnd(8));
      m.img.set(16, 3, rnd(2));
      break;
    default:
      m.img.set(0, 4, kind);
      m.img.set(4, 60, rnd(60));
      break;
  }
  if (kind_line(kind)) {
    m.line.randomize(rng);
    m.atag = static_cast<uint16_t>(rng());
  }
  return m;
}

// A flit as two halves
struct Flit {
  std::array<Bits, 2> half{Bits(kHalfBits), Bits(kHalfBits)};

  static int slot_lsb(int s) { return s < kHalfSlots ? 64 + kSlotBits * s : kSlotBits * (s - kHalfSlots); }
  static int tag_lsb(int s) { return s < kHalfSlots ? 960 + kTagBits * s : 896 + kTagBits * (s - kHalfSlots); }
  Bits slot(int s) const { return half[s / kHalfSlots].slice(slot_lsb(s), kSlotBits); }
  void set_slot(int s, const Bits& b) { half[s / kHalfSlots].put(slot_lsb(s), b); }
  void set_slot_bits(int s, int pos, int width, uint64_t v) {
    half[s / kHalfSlots].set(slot_lsb(s) + pos, width, v);
  }
  uint64_t slot_bits(int s, int pos, int width) const {
    return half[s / kHalfSlots].get(slot_lsb(s) + pos, width);
  }
  int tag(int s) const { return static_cast<int>(half[s / kHalfSlots].get(tag_lsb(s), kTagBits)); }
  void set_tag(int s, int t) { half[s / kHalfSlots].set(tag_lsb(s), kTagBits, t); }
  uint32_t map() const { return static_cast<uint32_t>(half[0].get(kHdrMap, kSlots)); }
  void set_map(uint32_t m) { half[0].set(kHdrMap, kSlots, m); }
  uint32_t crd() const { return static_cast<uint32_t>(half[0].get(kHdrCrd, kCrdBits)); }
  void set_crd(uint32_t c) { half[0].set(kHdrCrd, kCrdBits, c); }
  void set_stream(int s) { half[0].set(kHdrStream, 2, s); }
};

// A line that is waiting for data slots
struct OpenLine {
  Msg msg;
  int got = 0;
};

// Receiver state carried from flit to flit
struct RxState {
  bool pend = false;
  OpenLine line;
  int cont() const { return pend ? kLineSlots - line.got : 0; }
  int pool() const { return pend ? kind_line_pool(line.msg.kind) : -1; }
};

struct Decoded {
  bool bad = false;
  std::string why;
  std::vector<Push> pushes;
  RxState next;
};

// Reference decoder: walks the slots in order as the specification describes them
inline Decoded decode_flit(const Flit& f, const RxState& st, bool axi) {
  Decoded d;
  auto fail = [&](const char* why) {
    if (!d.bad) d.why = why;
    d.bad = true;
  };
  uint32_t map = f.map();
  std::vector<OpenLine> lines;
  size_t cur = 0;
  if (st.pend) lines.push_back(st.line);
  for (int s = 0; s < st.cont(); s++) {
    if (!((map >> s) & 1)) fail("missing straddle continuation");
  }
  int cls[kPools] = {};
  bool mask_next = false;
  int mask_push = -1;

  auto take_head = [&](const Msg& m) {
    cls[kind_class(m.kind)]++;
    if (kind_head_pool(m.kind) >= 0) d.pushes.push_back(head_push(m));
    if (kind_line(m.kind)) lines.push_back(OpenLine{m, 0});
  };
  auto half_msg = [&](int s, int at) {
    int kind = static_cast<int>(f.slot_bits(s, at, 4));
    if (kind == kNone) return;
    if (!kind_valid_half(kind, axi)) {
      fail("invalid half kind");
      return;
    }
    Msg m;
    m.kind = kind;
    m.img.put(0, f.slot(s).slice(at, kHalfSlotBits));
    take_head(m);
  };

  for (int s = 0; s < kSlots; s++) {
    if ((map >> s) & 1) {
      if (mask_next) fail("mask slot is a data slot");
      mask_next = false;
      if (cur < lines.size()) {
        OpenLine& l = lines[cur];
        l.msg.line.put(kSlotBits * l.got, f.slot(s));
        l.msg.atag = static_cast<uint16_t>(l.msg.atag | (f.tag(s) << (kTagBits * l.got)));
        l.got++;
        if (l.got == kLineSlots) {
          d.pushes.push_back(line_push(l.msg));
          cur++;
        }
      } else {
        fail("data slot with no announced line");
      }
      continue;
    }
    int lo = static_cast<int>(f.slot_bits(s, 0, 4));
    if (mask_next) {
      mask_next = false;
      if (mask_push >= 0) d.pushes[mask_push].ent.set(kEntMask, 64, f.slot_bits(s, 0, 64));
      half_msg(s, kHalfSlotBits);
    } else if (kind_full(lo)) {
      if (!kind_valid_full(lo, axi)) {
        fail("invalid full kind");
        continue;
      }
      Msg m;
      m.kind = lo;
      m.img = f.slot(s);
      m.partial = (lo == kMkCWreq) && m.img.bit(68);
      take_head(m);
      if (m.partial) {
        if (s == kSlots - 1) {
          fail("mask slot outside the flit");
        } else {
          mask_next = true;
          mask_push = static_cast<int>(d.pushes.size()) - 1;
        }
      }
    } else {
      half_msg(s, 0);
      half_msg(s, kHalfSlotBits);
    }
  }

  for (int p = 0; p < kPools; p++) {
    if (cls[p] > kClassMax) fail("more than four messages of a class");
  }
  int incomplete = 0;
  for (const auto& l : lines) {
    if (l.got < kLineSlots) incomplete++;
  }
  if (incomplete > 1) fail("more than one incomplete line");
  if (!d.bad && incomplete == 1) {
    d.next.pend = true;
    d.next.line = lines.back();
  }
  return d;
}

// Traffic mix of the random encoder
struct Mix {
  bool axi = false;
  double p_data = 0.5;    // a data slot when a line waits for one
  double p_empty = 0.05;  // an empty slot
  double p_full = 0.4;    // a full-slot message, otherwise a slot of halves
  double p_half_none = 0.2;
  double p_line = 0.5;    // a line-bearing kind when one is chosen
  double p_partial = 0.4;
  double p_credit_only = 0.03;
  int stop_after = kSlots;  // leave the slots past this one empty, for short flits
};

// Random legal payload flit, built from the sender's side
class Encoder {
 public:
  RxState state;  // the line the sender left incomplete

  Flit build(std::mt19937_64& rng, const Mix& mix, std::vector<Push>& pushes) {
    Flit f;
    std::uniform_real_distribution<double> u(0, 1);
    uint32_t map = 0;
    std::vector<OpenLine> lines;
    size_t cur = 0;
    int cls[kPools] = {};
    pushes.clear();

    auto outstanding = [&](bool but_last) {
      int n = 0;
      for (size_t i = cur; i < lines.size(); i++) {
        if (but_last && i + 1 == lines.size()) break;
        n += kLineSlots - lines[i].got;
      }
      return n;
    };
    auto place_data = [&](int s) {
      OpenLine& l = lines[cur];
      f.set_slot(s, l.msg.line.slice(kSlotBits * l.got, kSlotBits));
      f.set_tag(s, (l.msg.atag >> (kTagBits * l.got)) & 0xF);
      map |= 1u << s;
      l.got++;
      if (l.got == kLineSlots) {
        pushes.push_back(line_push(l.msg));
        cur++;
      }
    };
    auto pick_kind = [&](bool full, bool line) {
      std::vector<int> kinds;
      if (full) {
        if (line) {
          kinds = {kMkCWreq};
          if (mix.axi) kinds.push_back(kMkAWreq);
        } else {
          kinds = {kMkCReq, kMkCSnp};
          if (mix.axi) kinds.push_back(kMkARreq);
        }
      } else {
        if (line) {
          kinds = {kMkCDat};
          if (mix.axi) kinds.insert(kinds.end(), {kMkADat, kMkSDat});
        } else {
          kinds = {kMkCRsp};
          if (mix.axi) kinds.push_back(kMkARsp);
        }
      }
      std::vector<int> ok;
      for (int k : kinds) {
        if (cls[kind_class(k)] < kClassMax) ok.push_back(k);
      }
      return ok.empty() ? -1 : ok[rng() % ok.size()];
    };
    // A half message at bits [at+63:at] of slot s, when the slots after s can still take the lines
    auto try_half = [&](int s, int at) {
      if (u(rng) < mix.p_half_none) return;
      bool line = u(rng) < mix.p_line;
      if (line && outstanding(false) > kSlots - 1 - s) line = false;
      int kind = pick_kind(false, line);
      if (kind < 0) return;
      Msg m = make_msg(kind, rng);
      f.set_slot_bits(s, at, kHalfSlotBits, m.img.get(0, kHalfSlotBits));
      cls[kind_class(kind)]++;
      if (kind_head_pool(kind) >= 0) pushes.push_back(head_push(m));
      if (line) lines.push_back(OpenLine{m, 0});
    };

    int s = 0;
    if (state.pend) {
      lines.push_back(state.line);
      state.pend = false;
      while (cur < lines.size()) place_data(s++);
    }
    bool credit_only = (s == 0) && u(rng) < mix.p_credit_only;
    int last = credit_only ? 0 : std::min(kSlots, std::max(s, mix.stop_after));

    while (s < kSlots) {
      int rem = kSlots - s;
      int must = outstanding(true);
      bool waiting = outstanding(false) > 0;
      if (must >= rem || (s >= last && waiting)) {
        place_data(s++);
        continue;
      }
      if (s >= last) {
        s++;
        continue;
      }
      if (waiting && u(rng) < mix.p_data) {
        place_data(s++);
        continue;
      }
      if (u(rng) < mix.p_empty) {
        s++;
        continue;
      }
      if (u(rng) < mix.p_full) {
        bool line = u(rng) < mix.p_line;
        int kind = pick_kind(true, line);
        if (kind < 0) {
          s++;
          continue;
        }
        Msg m = make_msg(kind, rng, mix.p_partial);
        int used = m.partial ? 2 : 1;
        bool fits = (s + used <= kSlots) &&
                    (line ? outstanding(false) : must) <= kSlots - s - used;
        if (!fits) continue;
        f.set_slot(s, m.img);
        cls[kind_class(kind)]++;
        pushes.push_back(head_push(m));
        if (line) lines.push_back(OpenLine{m, 0});
        if (m.partial) {
          f.set_slot_bits(s + 1, 0, 64, m.mask);
          try_half(s + 1, kHalfSlotBits);
        }
        s += used;
        continue;
      }
      try_half(s, 0);
      try_half(s, kHalfSlotBits);
      s++;
    }

    f.set_map(map);
    f.set_stream(1);
    f.half[0].set(kHdrSeq, 8, rng());
    f.half[0].set(kHdrAck, 9, rng());
    f.set_crd(static_cast<uint32_t>(rng()) & ((1u << kCrdBits) - 1));
    f.half[0].set(992, 32, rng());
    f.half[1].set(992, 32, rng());

    if (cur < lines.size()) {
      state.pend = true;
      state.line = lines.back();
    }
    return f;
  }
};

inline Flit idle_flit(std::mt19937_64& rng) {
  Flit f;
  f.half[0].set(kHdrAck, 9, rng());
  f.half[0].set(992, 32, rng());
  f.half[1].set(992, 32, rng());
  return f;
}

inline Flit garbage_flit(std::mt19937_64& rng) {
  Flit f;
  f.half[0].randomize(rng);
  f.half[1].randomize(rng);
  return f;
}

}  // namespace rxup

#endif
