// Reference model of the home tag path

#pragma once

#include <set>
#include <vector>

#include "qd_tagmem.h"

namespace qd {

enum : uint8_t { ST_TAG_ERR = 4 };

// Tag registers
enum : uint32_t {
  REG_TAG_CTRL = 0x100, REG_TAG_PROT_BASE = 0x104, REG_TAG_PROT_LIMIT = 0x108, REG_TAG_CARVE_BASE = 0x10C,
  REG_TAG_RANGE_BASE = 0x110, REG_TAG_RANGE_LIMIT = 0x114, REG_TAG_RANGE_CMD = 0x118, REG_TAG_RANGE_STATUS = 0x11C,
  REG_FAULT_COUNT = 0x120, REG_FAULT_OVERFLOW = 0x124, REG_FAULT_ADDR_LO = 0x128, REG_FAULT_ADDR_HI = 0x12C,
  REG_FAULT_INFO = 0x130, REG_FAULT_INFO2 = 0x134, REG_FAULT_POP = 0x138, REG_CNT_TAG_MISM = 0x140,
  REG_CNT_TAG_CORR = 0x144, REG_CNT_TAG_UNCORR = 0x148, REG_CNT_TAG_BADOP = 0x14C, REG_CNT_TL_READ = 0x150,
  REG_CNT_TL_WRITE = 0x154, REG_TAG_DAMAGED = 0x158
};
enum : uint32_t { IRQ_FAULT = 1u << 8, IRQ_FAULT_LOST = 1u << 9, IRQ_TAG_CORR = 1u << 10, IRQ_TAG_UNCORR = 1u << 11,
                  IRQ_RANGE_DONE = 1u << 12, IRQ_DAMAGE_FULL = 1u << 13 };

// Damaged-word table: words of 16 granules, four a set bank
enum : int { DAMAGE_WORDS_PER_BANK = 4 };
enum : uint32_t { ROP_FLUSH = 1, ROP_INVALIDATE = 2, ROP_FLUSH_INVALIDATE = 3 };

struct TagCfg {
  bool enable = false, sync = false;
  uint64_t base = 0, limit = 0, carve = 0;  // byte addresses, 64 KB aligned
};

enum McExpect : uint8_t { MC_MUST, MC_NEVER, MC_MAYBE };

struct FaultRec {
  uint64_t laddr = 0;
  uint8_t gfail = 0, id = 0, ptag = 0, opcode = 0, tagop = 0;
  uint16_t atag = 0;
  bool sync = false, uncorr = false;
  bool cache = false, set_only = false, not_held = false;
  uint8_t words = 0;
  bool operator==(const FaultRec& o) const {
    return laddr == o.laddr && gfail == o.gfail && id == o.id && ptag == o.ptag && opcode == o.opcode &&
           tagop == o.tagop && atag == o.atag && sync == o.sync && uncorr == o.uncorr && cache == o.cache &&
           set_only == o.set_only && not_held == o.not_held && words == o.words;
  }
};

inline std::string str(const FaultRec& r) {
  char text[260];
  snprintf(text, sizeof text,
           "fault{laddr=0x%llx gfail=0x%x id=%u ptag=%u atag=0x%04x op=%u tagop=%u sync=%d uncorr=%d cache=%d "
           "set_only=%d not_held=%d words=0x%02x}",
           (unsigned long long)r.laddr, r.gfail, r.id, r.ptag, r.atag, r.opcode, r.tagop, r.sync, r.uncorr, r.cache,
           r.set_only, r.not_held, r.words);
  return text;
}

// What the home does with one request, decided in the home's order
struct TagPlan {
  bool active = false, badop = false, badop_known = false, mismatch = false, uncorr = false, fault = false;
  bool loose = false;
  uint8_t tagop = TAGOP_NONE;
  uint8_t status = ST_OK;
  uint16_t atag = 0;
  bool zero_data = false;
  McExpect mc = MC_MUST;
  FaultRec rec;
  uint8_t stored = 0;
  uint16_t before = 0, after = 0;
};

inline bool is_read(uint8_t op) { return op <= REQ_RD_CUR; }

// Opcode of an adapter-made read completion
inline uint8_t adapter_rdat_op(uint8_t op) {
  return op == REQ_RD_SHARED ? DAT_RD_S : op == REQ_RD_UNIQUE ? DAT_RD_U : DAT_RD_I;
}

class TagRef {
 public:
  struct Expected {
    FaultRec rec;
    int64_t token;
    bool optional;
  };

  TagCfg cfg;
  std::map<uint64_t, uint8_t> tags;                  // granule number (byte address >> 4) to its tag
  std::map<uint64_t, std::vector<uint8_t>> unsure;   // granules whose last store may have been lost
  std::set<uint64_t> damaged;                        // granules held in the damaged-word table
  std::deque<Expected> faults;
  std::map<uint64_t, uint8_t> flushed;               // granules whose tags were last seen written to the carve-out
  std::function<TagLine(uint64_t)> initial = initial_tag_line;
  uint64_t mismatches = 0, badops = 0, uncorr_found = 0, faults_expected = 0;
  uint64_t cache_uncorr = 0, cache_corr = 0;  // operations of the tag cache that find double and single errors
  bool counts_exact = true;

  bool in_range(uint64_t laddr) const {
    uint64_t a = laddr << 6;
    return a >= cfg.base && a < cfg.limit;
  }
  bool active_for(uint64_t laddr) const { return cfg.enable && in_range(laddr); }

  uint64_t tline_addr(uint64_t laddr) const { return cfg.carve + (((laddr << 6) - cfg.base) >> 11) * 64; }
  int nibble(uint64_t laddr, int g) const { return int((((laddr << 6) - cfg.base) >> 4) % 128) + g; }
  static uint64_t granule(uint64_t laddr, int g) { return (laddr << 2) + uint64_t(g); }

  uint8_t tag(uint64_t laddr, int g) const {
    auto found = tags.find(granule(laddr, g));
    if (found != tags.end()) return found->second;
    return carve_tag(laddr, g);
  }

  uint8_t carve_tag(uint64_t laddr, int g) const {
    auto found = flushed.find(granule(laddr, g));
    if (found != flushed.end()) return found->second;
    return nibble_of(initial(tline_addr(laddr)), nibble(laddr, g));
  }

  uint16_t line_tags(uint64_t laddr) const {
    uint16_t t = 0;
    for (int g = 0; g < 4; ++g) t = uint16_t(t | (tag(laddr, g) << (4 * g)));
    return t;
  }

  uint8_t damaged_mask(uint64_t laddr) const {
    uint8_t m = 0;
    for (int g = 0; g < 4; ++g)
      if (damaged.count(granule(laddr, g))) m = uint8_t(m | (1 << g));
    return m;
  }

  uint8_t unsure_mask(uint64_t laddr) const {
    uint8_t m = 0;
    for (int g = 0; g < 4; ++g)
      if (unsure.count(granule(laddr, g))) m = uint8_t(m | (1 << g));
    return m;
  }

  // The request as the memory controller must see it
  static Req mc_form(const Req& r) {
    Req m = r;
    m.ptag = m.tagop = m.gmask = 0;
    m.atag = 0;
    if (m.op != REQ_WR_LINE) {
      m.mask = ~0ull;
      m.data = Line{};
    }
    return m;
  }

  // Decide the tag op of a request in the home's order
  TagPlan predict(const Req& r, int64_t token) {
    TagPlan p;
    bool read = is_read(r.op);
    bool fits = read ? r.tagop != TAGOP_STORE
                : r.op == REQ_WR_LINE ? r.tagop != TAGOP_FETCH
                : r.op == REQ_WR_TAGS ? r.tagop == TAGOP_STORE
                                      : r.tagop == TAGOP_NONE;
    bool prot = active_for(r.laddr);
    p.badop_known = prot;
    p.badop = prot && !fits;
    if (p.badop) ++badops;
    if (!cfg.enable || !in_range(r.laddr)) counts_exact = counts_exact && fits;
    p.tagop = prot && fits ? r.tagop : uint8_t(TAGOP_NONE);
    p.active = p.tagop != TAGOP_NONE;
    p.mc = r.op == REQ_WR_TAGS ? MC_NEVER : MC_MUST;
    if (!p.active) return p;

    uint16_t now_tags = line_tags(r.laddr);
    uint8_t touched = p.tagop == TAGOP_FETCH ? 0xf : r.gmask;
    uint8_t dam = p.tagop == TAGOP_STORE ? 0 : uint8_t(touched & damaged_mask(r.laddr));
    p.before = now_tags;
    p.loose = (touched & unsure_mask(r.laddr)) != 0 && p.tagop != TAGOP_STORE;

    // Fault record fields
    p.rec.laddr = r.laddr;
    p.rec.id = r.id;
    p.rec.ptag = r.ptag;
    p.rec.opcode = r.op;
    p.rec.tagop = r.tagop;
    p.rec.sync = cfg.sync;
    p.rec.atag = now_tags;
    for (int g = 0; g < 4; ++g)
      if (damaged_mask(r.laddr) >> g & 1) p.rec.atag = uint16_t(p.rec.atag & ~(0xf << (4 * g)));

    if (dam) {
      p.uncorr = true;
      p.status = ST_TAG_ERR;
      p.zero_data = read;
      p.mc = read ? MC_MAYBE : MC_NEVER;
      p.fault = true;
      p.rec.gfail = dam;
      p.rec.uncorr = true;
      ++uncorr_found;
    } else if (p.tagop == TAGOP_CHECK) {
      for (int g = 0; g < 4; ++g)
        if ((touched >> g & 1) && ((now_tags >> (4 * g)) & 0xf) != r.ptag) p.rec.gfail = uint8_t(p.rec.gfail | (1 << g));
      p.mismatch = p.rec.gfail != 0;
      if (p.mismatch) {
        ++mismatches;
        p.fault = true;
        if (cfg.sync) {
          p.status = ST_TAG_MISM;
          p.zero_data = read;
          p.mc = read ? MC_MAYBE : MC_NEVER;
        }
      }
    } else if (p.tagop == TAGOP_FETCH) {
      p.atag = now_tags;
    } else {
      p.stored = r.gmask;
      for (int g = 0; g < 4; ++g)
        if (r.gmask >> g & 1) {
          tags[granule(r.laddr, g)] = uint8_t((r.atag >> (4 * g)) & 0xf);
          unsure.erase(granule(r.laddr, g));
          damaged.erase(granule(r.laddr, g));
        }
      p.after = line_tags(r.laddr);
    }
    if (p.fault) {
      ++faults_expected;
      faults.push_back({p.rec, token, p.loose});
    }
    return p;
  }

  // A request whose completion was lost to a link reset may or may not have reached the home
  void lost(const Req& r, const TagPlan& p, int64_t token) {
    for (auto& e : faults)
      if (e.token == token) e.optional = true;
    for (int g = 0; g < 4; ++g) {
      if (!(p.stored >> g & 1)) continue;
      uint64_t gr = granule(r.laddr, g);
      uint8_t after = uint8_t((p.after >> (4 * g)) & 0xf), before = uint8_t((p.before >> (4 * g)) & 0xf);
      if (tag(r.laddr, g) == after && before != after) unsure[gr] = {after, before};
    }
  }

  // Compare a loose prediction with what a fetch returned, and settle the unsure granules
  bool settle_fetch(uint64_t laddr, uint16_t seen) {
    bool ok = true;
    for (int g = 0; g < 4; ++g) {
      uint8_t v = uint8_t((seen >> (4 * g)) & 0xf);
      auto found = unsure.find(granule(laddr, g));
      if (found == unsure.end()) {
        ok = ok && v == tag(laddr, g);
        continue;
      }
      if (std::find(found->second.begin(), found->second.end(), v) == found->second.end()) ok = false;
      tags[granule(laddr, g)] = v;
      unsure.erase(found);
    }
    return ok;
  }

  // Flush of a quiet range: every stored tag but a damaged one reaches the carve-out
  void flushed_range(uint64_t base, uint64_t limit) {
    for (auto& entry : tags) {
      uint64_t a = entry.first << 4;
      if (a >= base && a < limit && !damaged.count(entry.first)) flushed[entry.first] = entry.second;
    }
  }

  // Invalidate of a quiet range: the cache's tags give way to the carve-out's, and damaged granules stay damaged
  void invalidated(uint64_t base, uint64_t limit) {
    for (auto it = tags.begin(); it != tags.end();) {
      uint64_t a = it->first << 4;
      if (a >= base && a < limit) it = tags.erase(it);
      else ++it;
    }
  }

  // Invalidate of a range whose dirty lines may have been written back first: a later fetch shows which
  void invalidated_either(uint64_t base, uint64_t limit) {
    for (auto it = tags.begin(); it != tags.end();) {
      uint64_t a = it->first << 4;
      uint64_t laddr = it->first >> 2;
      int g = int(it->first & 3);
      if (a < base || a >= limit) {
        ++it;
        continue;
      }
      uint8_t older = carve_tag(laddr, g);
      if (older != it->second && !damaged.count(it->first)) unsure[it->first] = {it->second, older};
      it = tags.erase(it);
    }
  }

  // Tag line number and data word of a granule
  uint64_t tline_of(uint64_t gr) const { return ((gr << 4) - cfg.base) >> 11; }
  int word_of(uint64_t gr) const { return int(((((gr << 4) - cfg.base) >> 4) % 128) / 16); }

  // First line address and granule of data word k of tag line t
  uint64_t tline_first(uint64_t tline) const { return (cfg.base >> 6) + tline * 32; }
  uint64_t word_granule(uint64_t tline, int k, int n) const { return granule(tline_first(tline) + uint64_t(4 * k + n / 4), n % 4); }

  // Words held in the damaged-word table, all or of one set bank
  int damaged_words(int bank = -1) const {
    std::set<std::pair<uint64_t, int>> words;
    for (uint64_t gr : damaged)
      if (bank < 0 || int(tline_of(gr) % 4) == bank) words.insert({tline_of(gr), word_of(gr)});
    return int(words.size());
  }

  // A double error found in data or mask word k of a dirty tag line, with the granules that become damaged (bit n
  // for nibble 16k + n). A word that finds its bank's entries in use is not held, and its granules fall back to the
  // carve-out's tags. Returns whether the word is held.
  bool damage_word(uint64_t tline, int k, uint16_t granules) {
    bool present = false;
    for (int n = 0; n < 16; ++n) present = present || damaged.count(word_granule(tline, k, n)) != 0;
    bool held = present || damaged_words(int(tline % 4)) < DAMAGE_WORDS_PER_BANK;
    for (int n = 0; n < 16; ++n) {
      if (!(granules >> n & 1)) continue;
      uint64_t gr = word_granule(tline, k, n);
      if (held) damaged.insert(gr);
      else tags.erase(gr);
    }
    ++cache_uncorr;
    FaultRec rec;
    rec.laddr = tline_first(tline);
    rec.uncorr = rec.cache = true;
    rec.not_held = !held;
    rec.words = uint8_t(1 << k);
    ++faults_expected;
    faults.push_back({rec, -1, false});
    return held;
  }

  // A double error in the directory entry of a dirty tag line: the line is dropped and its granules read the
  // carve-out's tags
  void lose_line(uint64_t tline) {
    for (auto it = tags.begin(); it != tags.end();) {
      if (tline_of(it->first) == tline && !damaged.count(it->first)) it = tags.erase(it);
      else ++it;
    }
    ++cache_uncorr;
    FaultRec rec;
    rec.laddr = tline_first(tline % 128);
    rec.uncorr = rec.cache = rec.set_only = true;
    rec.words = 0xff;
    ++faults_expected;
    faults.push_back({rec, -1, false});
  }

  // Match a record read from the ring. Records of one line may enter in any order, because a later check can find
  // its fault while an earlier one still waits for its tag line, so a record dropped by a full ring shows only as an
  // expected record left over when the ring is settled, matched by FAULT_OVERFLOW.
  bool take_fault(const FaultRec& seen, std::string& why) {
    for (size_t i = 0; i < faults.size(); ++i) {
      if (!(faults[i].rec == seen)) continue;
      faults.erase(faults.begin() + long(i));
      return true;
    }
    why = "record " + str(seen) + " matches no expected fault";
    for (auto& e : faults)
      if (e.rec.laddr == seen.laddr && e.rec.id == seen.id) {
        why += ", expected " + str(e.rec);
        break;
      }
    return false;
  }

  // The home's reset loses every tag not yet written to the carve-out
  void home_reset() {
    cfg = TagCfg{};
    damaged.clear();
    tags.clear();
    unsure.clear();
  }
};

}  // namespace qd
