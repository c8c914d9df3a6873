// Flit reader and message model for the packer tests

#ifndef TXPK_FLIT_H
#define TXPK_FLIT_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <algorithm>
#include <cstring>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

namespace txpk {

constexpr int kSources = 8;
constexpr int kPools = 10;
constexpr int kSlots = 14;
constexpr int kHalfSlots = 7;
constexpr int kHalfBytes = 128;
constexpr int kClassMax = 4;
constexpr int kRetBits = 3;

// Pools and kinds as the interface specification numbers them
enum Pool { kCReq, kCWd, kCSnp, kCRsp, kCDat, kAReq, kAWd, kARsp, kADat, kSDat };
enum Kind {
  kNone = 0,
  kMkCReq = 1,
  kMkCWreq = 2,
  kMkCSnp = 3,
  kMkARreq = 4,
  kMkAWreq = 5,
  kMkCRsp = 8,
  kMkCDat = 9,
  kMkARsp = 10,
  kMkADat = 11,
  kMkSDat = 12
};

inline bool kind_known(int kind) {
  switch (kind) {
    case kMkCReq: case kMkCWreq: case kMkCSnp: case kMkARreq: case kMkAWreq:
    case kMkCRsp: case kMkCDat: case kMkARsp: case kMkADat: case kMkSDat:
      return true;
    default:
      return false;
  }
}

inline bool kind_is_full(int kind) { return kind >= 1 && kind <= 7; }

inline bool kind_has_line(int kind) {
  return kind == kMkCWreq || kind == kMkAWreq || kind == kMkCDat || kind == kMkADat || kind == kMkSDat;
}

// Source queue that carries each kind, in the packer's source order
inline int kind_source(int kind) {
  switch (kind) {
    case kMkCReq: case kMkCWreq: return 0;
    case kMkCSnp: return 1;
    case kMkCRsp: return 2;
    case kMkCDat: return 3;
    case kMkARreq: case kMkAWreq: return 4;
    case kMkARsp: return 5;
    case kMkADat: return 6;
    default: return 7;
  }
}

inline int kind_pool(int kind) {
  static const int pools[kSources] = {kCReq, kCSnp, kCRsp, kCDat, kAReq, kARsp, kADat, kSDat};
  return pools[kind_source(kind)];
}

inline int kind_line_pool(int kind) {
  if (kind == kMkCWreq) return kCWd;
  if (kind == kMkAWreq) return kAWd;
  return -1;
}

struct Msg {
  uint64_t serial = 0;
  int source = 0;
  int kind = 0;
  bool full = false;
  bool line = false;
  bool ext = false;
  uint8_t head[16] = {};
  uint8_t mask[8] = {};
  uint16_t atag = 0;
  uint8_t data[64] = {};
  long visible = -1;  // cycle in which it first showed at lane 0
  bool visible_plan = false;
  bool stale = false;  // hidden from the packer and dropped by its source
};

// Half-slots a message takes in the flit: a slot for a full-slot kind, a slot for its mask and four for its line
inline int msg_halves(const Msg& m) { return (m.full ? 2 : 1) + (m.ext ? 2 : 0) + (m.line ? 8 : 0); }

// Build a random message of a kind, with the fields the sources encode
inline Msg make_msg(std::mt19937_64& rng, int kind, bool partial, uint64_t serial) {
  Msg m;
  m.serial = serial;
  m.kind = kind;
  m.source = kind_source(kind);
  m.full = kind_is_full(kind);
  m.line = kind_has_line(kind);
  m.ext = partial && kind == kMkCWreq;
  for (auto& b : m.head) b = static_cast<uint8_t>(rng());
  for (auto& b : m.mask) b = static_cast<uint8_t>(rng());
  for (auto& b : m.data) b = static_cast<uint8_t>(rng());
  m.atag = static_cast<uint16_t>(rng());
  m.head[0] = static_cast<uint8_t>((m.head[0] & 0xF0) | kind);
  // The serial number sits in bits 63:16 so that every head differs
  for (int i = 0; i < 6; i++) m.head[2 + i] = static_cast<uint8_t>(serial >> (8 * i));
  if (m.full) {
    // Partial flag, bit 68 of the request image
    m.head[8] = static_cast<uint8_t>((m.head[8] & ~0x10) | (m.ext ? 0x10 : 0));
  }
  return m;
}

// qd_txmsg_t, least significant field first
constexpr int kMsgBits = 723;
constexpr int kMsgWords = (kMsgBits + 31) / 32;
constexpr int kAtagLsb = 512;
constexpr int kMaskLsb = 528;
constexpr int kHeadLsb = 592;
constexpr int kExtBit = 720;
constexpr int kLineBit = 721;
constexpr int kFullBit = 722;

inline void write_bits(uint32_t* words, int lsb, uint64_t value, int width) {
  for (int i = 0; i < width; i++) {
    int pos = lsb + i;
    uint32_t bit = 1u << (pos % 32);
    if ((value >> i) & 1) {
      words[pos / 32] |= bit;
    } else {
      words[pos / 32] &= ~bit;
    }
  }
}

inline void write_bytes(uint32_t* words, int lsb, const uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) write_bits(words, lsb + 8 * i, bytes[i], 8);
}

inline void pack_msg(const Msg& m, uint32_t* words) {
  std::memset(words, 0, sizeof(uint32_t) * kMsgWords);
  write_bytes(words, 0, m.data, 64);
  write_bits(words, kAtagLsb, m.atag, 16);
  write_bytes(words, kMaskLsb, m.mask, 8);
  write_bytes(words, kHeadLsb, m.head, 16);
  write_bits(words, kExtBit, m.ext, 1);
  write_bits(words, kLineBit, m.line, 1);
  write_bits(words, kFullBit, m.full, 1);
}

// Copy a run of bits into a wide port at any offset
template <typename Wide>
void insert_bits(Wide& port, int lsb, const uint32_t* words, int width) {
  for (int i = 0; i < width; i += 32) {
    int take = std::min(32, width - i);
    uint64_t chunk = words[i / 32] & (take == 32 ? 0xFFFFFFFFull : ((1ull << take) - 1));
    int pos = lsb + i;
    int word = pos / 32;
    int shift = pos % 32;
    uint64_t mask = (take == 32 ? 0xFFFFFFFFull : ((1ull << take) - 1)) << shift;
    uint64_t both = static_cast<uint64_t>(port[word]);
    if (shift + take > 32) both |= static_cast<uint64_t>(port[word + 1]) << 32;
    both = (both & ~mask) | (chunk << shift);
    port[word] = static_cast<uint32_t>(both);
    if (shift + take > 32) port[word + 1] = static_cast<uint32_t>(both >> 32);
  }
}

struct Report {
  long checks = 0;
  long errors = 0;
  std::string phase;
  void check(bool ok, long cycle, const char* fmt, ...) __attribute__((format(printf, 4, 5)));
};

inline void Report::check(bool ok, long cycle, const char* fmt, ...) {
  checks++;
  if (ok) return;
  errors++;
  if (errors <= 12) {
    char text[256];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    std::printf("  FAIL [%s] cycle %ld: %s\n", phase.c_str(), cycle, text);
  }
}

// Reads payload flits by the rules of the interface specification and matches each message against the
// messages the sources handed over, in order per source.
enum Cover {
  kCoverStraddle1,
  kCoverStraddle2,
  kCoverStraddle3,
  kCoverStraddle4,
  kCoverMask,
  kCoverLinePair,
  kCoverHeaderLast,
  kCoverClassFull,
  kCoverReturnsOnly,
  kCoverPoints
};

inline const char* cover_name(int point) {
  static const char* names[kCoverPoints] = {
      "straddle 1", "straddle 2", "straddle 3", "straddle 4", "mask",
      "two lines in a slot", "header in slot 13", "four of a class", "returns only"};
  return names[point];
}

class FlitReader {
 public:
  long cover[kCoverPoints] = {};
  std::deque<Msg> expected[kSources];
  std::deque<uint32_t> expected_crd;
  std::function<void(const Msg&, long)> on_delivered;
  long flits = 0;
  long empty_flits = 0;
  // Messages of each pool and half-slots in use in the last flit read
  int last_class[kPools] = {};
  int last_halves = 0;
  long delivered[kSources] = {};
  long delivered_halves[kSources] = {};
  // Protocols (coherent, AXI, stream) with a message announced in the last flit read
  bool last_proto[3] = {};
  long lines = 0;

  void reset() {
    for (auto& q : expected) q.clear();
    expected_crd.clear();
    pending_lines_.clear();
  }

  // Messages whose header has arrived and whose line has not
  int waiting_lines() const { return static_cast<int>(pending_lines_.size()); }

  int owed_slots() const {
    int total = 0;
    for (const auto& l : pending_lines_) total += 4 - l.next;
    return total;
  }

  void read(const uint8_t* half0, const uint8_t* half1, long cycle, Report& rep) {
    flits++;
    uint64_t header = 0;
    for (int i = 0; i < 8; i++) header |= static_cast<uint64_t>(half0[i]) << (8 * i);
    int stream = static_cast<int>(header & 3);
    int seq = static_cast<int>((header >> 2) & 0xFF);
    int ack = static_cast<int>((header >> 10) & 0xFF);
    int nak = static_cast<int>((header >> 18) & 1);
    uint32_t slot_map = static_cast<uint32_t>((header >> 19) & 0x3FFF);
    uint32_t crd = static_cast<uint32_t>((header >> 33) & 0x3FFFFFFF);
    int reserved = static_cast<int>(header >> 63);
    rep.check(stream == 1, cycle, "stream %d, expected payload", stream);
    rep.check(seq == 0 && ack == 0 && nak == 0 && reserved == 0, cycle, "seq/ack/nak/reserved not zero");

    // Credit returns in the order the packer took them
    rep.check(!expected_crd.empty(), cycle, "flit with no credit-return commit");
    if (!expected_crd.empty()) {
      rep.check(crd == expected_crd.front(), cycle, "crd field %08x, expected %08x", crd, expected_crd.front());
      expected_crd.pop_front();
    }

    // CRC fields and tag padding are left zero
    for (int i = 124; i < 128; i++) {
      rep.check(half0[i] == 0 && half1[i] == 0, cycle, "CRC byte %d not zero", i);
    }
    rep.check((half0[123] & 0xF0) == 0, cycle, "tag part A padding not zero");
    rep.check((half1[115] & 0xF0) == 0, cycle, "tag part B padding not zero");
    for (int i = 116; i < 124; i++) {
      rep.check(half1[i] == 0, cycle, "tag part B padding byte %d not zero", i);
    }

    // Continuation of a straddled line comes first
    int owed = owed_slots();
    if (owed >= 1 && owed <= 4) cover[kCoverStraddle1 + owed - 1]++;
    rep.check(owed <= 4, cycle, "%d data slots owed from the previous flit", owed);
    for (int s = 0; s < owed && s < kSlots; s++) {
      rep.check((slot_map >> s) & 1, cycle, "slot %d must continue the straddled line", s);
    }

    int class_count[kPools] = {};
    int halves = 0;
    for (bool& seen : last_proto) seen = false;
    bool mask_next = false;
    Msg* mask_owner = nullptr;
    bool any_message = false;
    std::deque<Msg> in_flit;  // messages announced in this flit, kept for mask attachment
    for (int s = 0; s < kSlots; s++) {
      const uint8_t* slot = (s < kHalfSlots) ? half0 + 8 + 16 * s : half1 + 16 * (s - kHalfSlots);
      int tag = tag_of(half0, half1, s);
      if ((slot_map >> s) & 1) {
        halves += 2;
        rep.check(!mask_next, cycle, "mask slot %d is a data slot", s);
        mask_next = false;
        if (pending_lines_.empty()) {
          rep.check(false, cycle, "data slot %d with no announced line", s);
          continue;
        }
        auto& line = pending_lines_.front();
        int g = line.next;
        rep.check(std::memcmp(slot, line.msg.data + 16 * g, 16) == 0, cycle,
                  "data slot %d granule %d of serial %llu differs", s, g,
                  static_cast<unsigned long long>(line.msg.serial));
        rep.check(tag == ((line.msg.atag >> (4 * g)) & 0xF), cycle, "tag of data slot %d granule %d", s, g);
        line.next++;
        if (line.next == 4) {
          finish(line.msg, cycle);
          pending_lines_.pop_front();
        }
        continue;
      }
      rep.check(tag == 0, cycle, "tag of non-data slot %d not zero", s);
      if (mask_next) {
        mask_next = false;
        halves += 2;
        rep.check(std::memcmp(slot, mask_owner->mask, 8) == 0, cycle, "mask in slot %d differs", s);
        cover[kCoverMask]++;
        read_half(slot + 8, s, 1, class_count, cycle, rep, any_message);
        continue;
      }
      int kind = slot[0] & 0xF;
      if (kind_is_full(kind)) {
        rep.check(kind_known(kind), cycle, "invalid kind %d in slot %d", kind, s);
        if (!kind_known(kind)) continue;
        Msg* m = announce(slot, 16, kind, cycle, rep);
        any_message = true;
        halves += 2;
        class_count[kind_pool(kind)]++;
        if (m != nullptr && kind == kMkCWreq && (slot[8] & 0x10)) {
          mask_next = true;
          mask_owner = &partial_;
          partial_ = *m;
          rep.check(m->ext, cycle, "partial flag without a mask at slot %d", s);
        } else if (m != nullptr) {
          rep.check(!m->ext, cycle, "mask missing for serial %llu", static_cast<unsigned long long>(m->serial));
        }
        continue;
      }
      read_half(slot, s, 0, class_count, cycle, rep, any_message);
      read_half(slot + 8, s, 1, class_count, cycle, rep, any_message);
      if (kind_has_line(slot[0] & 0xF) && kind_has_line(slot[8] & 0xF)) cover[kCoverLinePair]++;
      if (s == kSlots - 1 && (slot[0] & 0xF) != 0) cover[kCoverHeaderLast]++;
    }
    rep.check(!mask_next, cycle, "mask slot outside the flit");
    rep.check(pending_lines_.size() <= 1, cycle, "%zu incomplete lines at the end of the flit",
              pending_lines_.size());
    for (int p = 0; p < kPools; p++) {
      rep.check(class_count[p] <= kClassMax, cycle, "%d messages of pool %d in one flit", class_count[p], p);
      if (class_count[p] == kClassMax) cover[kCoverClassFull]++;
    }
    for (int p = 0; p < kPools; p++) last_class[p] = class_count[p];
    last_halves = halves + half_messages_;
    half_messages_ = 0;
    if (!any_message && owed == 0) {
      empty_flits++;
      cover[kCoverReturnsOnly]++;
    }
  }

 private:
  struct Line {
    Msg msg;
    int next = 0;
  };
  std::deque<Line> pending_lines_;
  Msg partial_;
  int half_messages_ = 0;

  static int tag_of(const uint8_t* half0, const uint8_t* half1, int s) {
    if (s < kHalfSlots) {
      uint32_t part = static_cast<uint32_t>(half0[120]) | static_cast<uint32_t>(half0[121]) << 8 |
                      static_cast<uint32_t>(half0[122]) << 16 | static_cast<uint32_t>(half0[123]) << 24;
      return static_cast<int>((part >> (4 * s)) & 0xF);
    }
    uint32_t part = static_cast<uint32_t>(half1[112]) | static_cast<uint32_t>(half1[113]) << 8 |
                    static_cast<uint32_t>(half1[114]) << 16 | static_cast<uint32_t>(half1[115]) << 24;
    return static_cast<int>((part >> (4 * (s - kHalfSlots))) & 0xF);
  }

  void read_half(const uint8_t* half, int s, int which, int* class_count, long cycle, Report& rep,
                 bool& any_message) {
    int kind = half[0] & 0xF;
    if (kind == kNone) {
      bool zero = true;
      for (int i = 0; i < 8; i++) zero = zero && half[i] == 0;
      rep.check(zero, cycle, "empty half %d of slot %d not zero", which, s);
      return;
    }
    rep.check(kind_known(kind) && !kind_is_full(kind), cycle, "invalid half kind %d in slot %d", kind, s);
    if (!kind_known(kind) || kind_is_full(kind)) return;
    announce(half, 8, kind, cycle, rep);
    any_message = true;
    half_messages_++;
    class_count[kind_pool(kind)]++;
  }

  // Match a message head against the next message of its source
  Msg* announce(const uint8_t* bytes, int size, int kind, long cycle, Report& rep) {
    int src = kind_source(kind);
    if (expected[src].empty()) {
      rep.check(false, cycle, "kind %d arrived but source %d handed over nothing", kind, src);
      return nullptr;
    }
    Msg m = expected[src].front();
    expected[src].pop_front();
    rep.check(std::memcmp(bytes, m.head, size) == 0, cycle, "head of source %d differs from serial %llu", src,
              static_cast<unsigned long long>(m.serial));
    rep.check(m.kind == kind, cycle, "kind %d, expected %d", kind, m.kind);
    delivered[src]++;
    delivered_halves[src] += msg_halves(m);
    last_proto[src < 4 ? 0 : (src < 7 ? 1 : 2)] = true;
    if (m.line) {
      pending_lines_.push_back(Line{m, 0});
      lines++;
      return &pending_lines_.back().msg;
    }
    finish(m, cycle);
    scratch_ = m;
    return &scratch_;
  }

  void finish(const Msg& m, long cycle) {
    if (on_delivered) on_delivered(m, cycle);
  }

  Msg scratch_;
};

}  // namespace txpk

#endif
