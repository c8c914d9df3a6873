// Home tag path tests

#pragma once

#include <memory>

#include "qd_tests_link.h"

namespace qd {

// Counts at the start of a measured stretch
struct TagMarks {
  uint64_t mismatches = 0, badops = 0, uncorr = 0, tl_reads = 0, tl_writes = 0;
};

struct TagBench {
  Bench& b;
  TagMarks marks;
  uint64_t overflow = 0;
  uint64_t records = 0;

  explicit TagBench(Bench& bench) : b(bench) {}

  // Pick a non-zero protected base and a carve-out outside the protected range
  void layout(uint64_t size_mb = 64) {
    TagCfg& c = b.tagref.cfg;
    c.base = (0x10000ull + 0x400ull * (1 + b.rng.below(15))) << 16;
    c.limit = c.base + (size_mb << 20);
    uint64_t carve_size = (c.limit - c.base) / 32;
    c.carve = b.rng.chance(0.5) ? c.base - carve_size - (b.rng.below(4) << 16) : c.limit + (b.rng.below(4) << 16);
    c.carve &= ~0xffffull;
    b.tagmem.carve_base = c.carve;
    b.tagmem.carve_size = carve_size;
    b.say("protected 0x%llx to 0x%llx, carve-out 0x%llx, %llu KB", (unsigned long long)c.base,
          (unsigned long long)c.limit, (unsigned long long)c.carve, (unsigned long long)(carve_size >> 10));
  }

  // Write the range registers and TAG_CTRL
  void configure(bool enable, bool sync) {
    TagCfg want = b.tagref.cfg;
    reg_write(b, HOME, REG_TAG_PROT_BASE, uint32_t(want.base >> 16));
    reg_write(b, HOME, REG_TAG_PROT_LIMIT, uint32_t(want.limit >> 16));
    reg_write(b, HOME, REG_TAG_CARVE_BASE, uint32_t(want.carve >> 16));
    reg_write(b, HOME, REG_TAG_CTRL, (enable ? 1u : 0u) | (sync ? 2u : 0u));
    b.tagref.cfg.enable = enable;
    b.tagref.cfg.sync = sync;
    uint32_t v = 0;
    reg_read(b, HOME, REG_TAG_CTRL, v);
    if ((v & 3) != ((enable ? 1u : 0u) | (sync ? 2u : 0u))) b.fail("TAG_CTRL reads 0x%x after it was written", v);
    b.say("tag checking %s, %s mode", enable ? "on" : "off", sync ? "sync" : "async");
  }

  void set_mode(bool sync) {
    reg_write(b, HOME, REG_TAG_CTRL, 1u | (sync ? 2u : 0u));
    b.tagref.cfg.sync = sync;
  }

  // Clear the tag counters and remember the models' counts
  void mark() {
    for (uint32_t r = REG_CNT_TAG_MISM; r <= REG_CNT_TL_WRITE; r += 4) reg_write(b, HOME, r, 0);
    marks = {b.tagref.mismatches, b.tagref.badops, b.tagref.cache_uncorr, b.tagmem.reads, b.tagmem.writes};
  }

  // Run a range operation and wait until it is done
  uint64_t range_op(uint32_t op, uint64_t base, uint64_t limit, std::function<void()> beside = nullptr,
                    uint64_t timeout = 200000) {
    reg_write(b, HOME, REG_TAG_RANGE_BASE, uint32_t(base >> 16));
    reg_write(b, HOME, REG_TAG_RANGE_LIMIT, uint32_t(limit >> 16));
    uint64_t start = b.now;
    reg_write(b, HOME, REG_TAG_RANGE_CMD, op);
    wait_range(beside, timeout);
    const char* names[] = {"", "flush", "invalidate", "flush-invalidate"};
    b.say("%s of 0x%llx to 0x%llx done in %llu cycles", names[op & 3], (unsigned long long)base,
          (unsigned long long)limit, (unsigned long long)(b.now - start));
    return b.now - start;
  }

  // Poll TAG_RANGE_STATUS until done and not busy
  // Keep the poll state on the heap, because a read still queued when this returns completes later
  void wait_range(std::function<void()> beside = nullptr, uint64_t timeout = 200000) {
    struct Poll {
      bool done = false, pending = false;
    };
    auto poll = std::make_shared<Poll>();
    b.run_until(
        [&] {
          if (beside) beside();
          if (poll->done) return true;
          if (!poll->pending && b.apb[HOME].idle()) {
            poll->pending = true;
            b.apb[HOME].read(REG_TAG_RANGE_STATUS, [poll](uint32_t v, bool) {
              poll->pending = false;
              poll->done = (v & 3) == 2;
            });
          }
          return false;
        },
        timeout, "a range operation to finish");
  }

  // Flush the whole protected range while quiet, then compare the carve-out with the reference
  void flush_and_compare() {
    const TagCfg& c = b.tagref.cfg;
    range_op(ROP_FLUSH, c.base, c.limit);
    b.tagref.flushed_range(c.base, c.limit);
    compare_carve();
  }

  void compare_carve() {
    int diffs = 0;
    uint64_t checked = 0;
    for (auto& entry : b.tagref.flushed) {
      uint64_t laddr = entry.first >> 2;
      int g = int(entry.first & 3);
      if (b.tagref.unsure.count(entry.first)) continue;
      uint8_t seen = nibble_of(b.tagmem.peek(b.tagref.tline_addr(laddr)), b.tagref.nibble(laddr, g));
      ++checked;
      if (seen != entry.second && diffs++ < 5)
        b.fail("carve-out holds tag %u for granule %d of line 0x%llx, the reference %u", seen, g,
               (unsigned long long)laddr, entry.second);
    }
    b.say("carve-out agrees with the reference on %llu granules, %d differ", (unsigned long long)checked, diffs);
  }

  // Read and remove every record in the ring
  uint64_t pop_faults() {
    uint32_t count = 0;
    bool quiet = b.host.idle();
    if (!reg_read(b, HOME, REG_FAULT_COUNT, count)) return 0;
    count &= 0x7f;
    if (count > 64) b.fail("FAULT_COUNT reads %u, above the ring's 64 records", count);
    for (uint32_t i = 0; i < count && i < 64; ++i) {
      uint32_t lo = 0, hi = 0, info = 0, info2 = 0;
      reg_read(b, HOME, REG_FAULT_ADDR_LO, lo);
      reg_read(b, HOME, REG_FAULT_ADDR_HI, hi);
      reg_read(b, HOME, REG_FAULT_INFO, info);
      reg_read(b, HOME, REG_FAULT_INFO2, info2);
      reg_write(b, HOME, REG_FAULT_POP, 1);
      FaultRec r;
      r.laddr = (uint64_t(hi & 0xffff) << 26) | (lo >> 6);
      r.gfail = uint8_t(lo & 0xf);
      r.id = uint8_t(info & 0xff);
      r.ptag = uint8_t((info >> 8) & 0xf);
      r.atag = uint16_t((info >> 12) & 0xffff);
      r.opcode = uint8_t(info >> 28);
      r.tagop = uint8_t(info2 & 3);
      r.sync = (info2 >> 2) & 1;
      r.uncorr = (info2 >> 3) & 1;
      r.cache = (info2 >> 4) & 1;
      r.set_only = (info2 >> 5) & 1;
      r.not_held = (info2 >> 6) & 1;
      r.words = uint8_t(info2 >> 8);
      std::string why;
      if (!b.tagref.take_fault(r, why)) b.fail("fault ring: %s", why.c_str());
      ++records;
    }
    uint32_t after = 0;
    reg_read(b, HOME, REG_FAULT_COUNT, after);
    if (count > 0 && count <= 64 && (after & 0x7f) > 0 && quiet)
      b.fail("FAULT_COUNT reads %u after every record was popped on a quiet home", after & 0x7f);
    return count;
  }

  uint64_t read_overflow() {
    uint32_t v = 0;
    reg_read(b, HOME, REG_FAULT_OVERFLOW, v);
    reg_write(b, HOME, REG_FAULT_OVERFLOW, 0);
    overflow += v;
    return v;
  }

  // Empty the ring on a quiet home and account for every expected record
  void settle_faults() {
    while (pop_faults() > 0 && b.errors <= b.max_errors) {
    }
    read_overflow();
    uint64_t left = 0;
    for (auto& e : b.tagref.faults)
      if (!e.optional) ++left;
    b.say("fault ring: %llu records read, %llu lost by overflow, %llu expected records not seen",
          (unsigned long long)records, (unsigned long long)overflow, (unsigned long long)left);
    if (left != overflow) {
      b.fail("%llu expected fault records were never read, FAULT_OVERFLOW counted %llu", (unsigned long long)left,
             (unsigned long long)overflow);
      int shown = 0;
      for (auto& e : b.tagref.faults)
        if (!e.optional && shown++ < 3) b.say("  missing %s", str(e.rec).c_str());
    }
    b.tagref.faults.clear();
    overflow = 0;
  }

  // Compare the ring, the counters and the carve-out with the reference on a quiet home
  void finish(bool compare_tl = true) {
    b.drain();
    settle_faults();
    check_counters(compare_tl);
    flush_and_compare();
  }

  void check_counters(bool compare_tl) {
    uint32_t mism = 0, badop = 0, uncorr = 0, tl_read = 0, tl_write = 0;
    reg_read(b, HOME, REG_CNT_TAG_MISM, mism);
    reg_read(b, HOME, REG_CNT_TAG_BADOP, badop);
    reg_read(b, HOME, REG_CNT_TAG_UNCORR, uncorr);
    reg_read(b, HOME, REG_CNT_TL_READ, tl_read);
    reg_read(b, HOME, REG_CNT_TL_WRITE, tl_write);
    uint64_t want_mism = b.tagref.mismatches - marks.mismatches, want_badop = b.tagref.badops - marks.badops;
    uint64_t reads = b.tagmem.reads - marks.tl_reads, writes = b.tagmem.writes - marks.tl_writes;
    b.say("counters: CNT_TAG_MISM %u (reference %llu), CNT_TAG_BADOP %u (%llu), CNT_TAG_UNCORR %u, CNT_TL_READ %u "
          "(memory saw %llu), CNT_TL_WRITE %u (%llu)",
          mism, (unsigned long long)want_mism, badop, (unsigned long long)want_badop, uncorr, tl_read,
          (unsigned long long)reads, tl_write, (unsigned long long)writes);
    if (b.tagref.unsure.empty() && mism != want_mism) b.fail("CNT_TAG_MISM %u, reference %llu", mism,
                                                            (unsigned long long)want_mism);
    if (b.tagref.counts_exact && badop != want_badop)
      b.fail("CNT_TAG_BADOP %u, reference %llu", badop, (unsigned long long)want_badop);
    if (uncorr != b.tagref.cache_uncorr - marks.uncorr)
      b.fail("CNT_TAG_UNCORR %u, but the tag cache met %llu double errors", uncorr,
             (unsigned long long)(b.tagref.cache_uncorr - marks.uncorr));
    if (compare_tl && (tl_read != reads || tl_write != writes))
      b.fail("tag-line counters read %u and write %u, the memory saw %llu and %llu", tl_read, tl_write,
             (unsigned long long)reads, (unsigned long long)writes);
  }

  // Lines for traffic: a few tag lines' worth inside the range and some outside
  std::vector<uint64_t> lines(int tag_lines, int per_tag_line, int outside) {
    std::vector<uint64_t> out;
    const TagCfg& c = b.tagref.cfg;
    uint64_t tlines = (c.limit - c.base) >> 11;
    for (int t = 0; t < tag_lines; ++t) {
      uint64_t tl = b.rng.below(tlines);
      for (int i = 0; i < per_tag_line; ++i) out.push_back((c.base >> 6) + tl * 32 + b.rng.below(32));
    }
    for (int i = 0; i < outside; ++i) out.push_back((c.limit >> 6) + 0x1000 + b.rng.below(1 << 16));
    return out;
  }
};

// One tagged request with a legal tag op most of the time
inline Req tagged_request(Bench& b, const std::vector<uint64_t>& lines, double bad_rate = 0.02) {
  Rng& rng = b.rng;
  Req r;
  r.laddr = lines[rng.below(lines.size())];
  int pick = int(rng.below(100));
  auto pick_ptag = [&](uint8_t gmask) {
    int g = 0;
    while (g < 3 && !((gmask >> g) & 1)) ++g;
    return rng.chance(0.75) ? b.tagref.tag(r.laddr, g) : uint8_t(rng.below(16));
  };
  if (pick < 45) {
    r.op = pick < 22 ? REQ_RD_SHARED : pick < 35 ? REQ_RD_UNIQUE : REQ_RD_CUR;
    r.gmask = rng.chance(0.5) ? 0xf : uint8_t(1 + rng.below(15));
    int t = int(rng.below(10));
    r.tagop = t < 3 ? TAGOP_NONE : t < 7 ? TAGOP_CHECK : TAGOP_FETCH;
    if (r.tagop == TAGOP_CHECK) {
      r.ptag = pick_ptag(r.gmask);
      if (rng.chance(0.5)) r.gmask = uint8_t(1 << rng.below(4));
    }
  } else if (pick < 75) {
    r.op = REQ_WR_LINE;
    r.data = rng.line();
    r.mask = ~0ull;
    if (pick >= 60) {
      do {
        r.mask = rng.bits() & (rng.chance(0.5) ? rng.bits() : ~0ull);
      } while (r.mask == ~0ull || r.mask == 0);
    }
    r.gmask = mask_granules(r.mask);
    int t = int(rng.below(10));
    r.tagop = t < 3 ? TAGOP_NONE : t < 6 ? TAGOP_CHECK : TAGOP_STORE;
    if (r.tagop == TAGOP_CHECK) r.ptag = pick_ptag(r.gmask);
    if (r.tagop == TAGOP_STORE) r.atag = uint16_t(rng.bits());
  } else if (pick < 95) {
    r.op = REQ_WR_TAGS;
    r.tagop = TAGOP_STORE;
    r.gmask = rng.chance(0.4) ? 0xf : uint8_t(1 + rng.below(15));
    r.atag = uint16_t(rng.bits());
  } else {
    r.op = REQ_EVICT;
    r.gmask = 0xf;
  }

  // Now and then a tag op that does not fit its opcode
  if (rng.chance(bad_rate)) {
    if (is_read(r.op)) r.tagop = TAGOP_STORE;
    else if (r.op == REQ_WR_LINE) r.tagop = TAGOP_FETCH;
    else if (r.op == REQ_WR_TAGS) r.tagop = uint8_t(rng.below(3));
    else r.tagop = uint8_t(1 + rng.below(3));
  }
  return r;
}

struct TagTraffic {
  std::vector<uint64_t> lines;
  double rate = 0.6, bad_rate = 0.02;
  int max_out = 256;
  bool on = true;
  uint64_t issued = 0;
  std::function<bool(const Req&)> allow;

  void tick(Bench& b) {
    if (!on || b.traffic_paused() || !b.rng.chance(rate)) return;
    int burst = 1 + int(b.rng.below(2));
    for (int i = 0; i < burst; ++i) {
      if (b.host.req.queue.size() > 4 || 256 - b.host.free_ids() >= max_out) break;
      Req r = tagged_request(b, lines, bad_rate);
      if (allow && !allow(r)) continue;
      if (b.host.issue(r)) ++issued;
    }
  }
};

inline void run_tagged(Bench& b, TagBench& tb, TagTraffic& t, uint64_t cycles, uint64_t pop_every = 4000) {
  uint64_t next_pop = b.now + pop_every;
  uint64_t end = b.now + cycles;
  while (b.now < end && b.errors <= b.max_errors) {
    t.tick(b);
    b.step();
    // Leave FAULT_OVERFLOW to the quiet settle, because a record dropped between its read and its clear is lost
    if (b.now >= next_pop) {
      tb.pop_faults();
      next_pop = b.now + pop_every;
      b.say("%llu tagged requests issued, %llu completed", (unsigned long long)t.issued,
            (unsigned long long)b.completed);
    }
  }
}

// Power on, lay out the tag memory and turn tag checking on
inline bool tag_start(Bench& b, TagBench& tb, const TestOptions& o, bool sync, uint64_t size_mb = 64) {
  tb.layout(size_mb);
  if (!power_on(b, o)) return false;
  tb.configure(true, sync);
  tb.mark();
  return true;
}

inline Req make_req(uint8_t op, uint64_t laddr, uint8_t tagop, uint8_t gmask = 0xf) {
  Req r;
  r.op = op;
  r.laddr = laddr;
  r.tagop = tagop;
  r.gmask = gmask;
  if (op == REQ_WR_LINE) r.mask = ~0ull;
  return r;
}

// Clear a test hook when the scope that holds its captures ends, on every way out
template <class Hook> struct HookReset {
  Hook& hook;
  ~HookReset() { hook = nullptr; }
};

inline bool wait_quiet(Bench& b, uint64_t timeout, const char* what) {
  return b.run_until([&] { return b.host.idle(); }, timeout, what);
}

// Line of a protected tag line and chunk
inline uint64_t prot_line(Bench& b, uint64_t tline, uint64_t chunk) { return (b.tagref.cfg.base >> 6) + tline * 32 + chunk; }

// Every tag op with every opcode in both modes, bad pairings and requests outside the range
inline void test_tag_directed(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.tagmem.lat_min = 20;
  b.tagmem.lat_max = 60;
  for (int mode = 0; mode < 2; ++mode) {
    bool sync = mode == 0;
    tb.set_mode(sync);
    b.say("%s mode", sync ? "sync" : "async");
    uint64_t line = prot_line(b, 5 + uint64_t(mode) * 3, 7);
    for (uint8_t op : {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_RD_CUR}) {
      one_request(b, make_req(op, line, TAGOP_NONE));
      one_request(b, make_req(op, line, TAGOP_FETCH));
      Req s = make_req(REQ_WR_TAGS, line, TAGOP_STORE);
      s.atag = uint16_t(0x1111 * (3 + op + mode));
      one_request(b, s);
      Req c = make_req(op, line, TAGOP_CHECK);
      c.ptag = uint8_t(3 + op + mode);
      one_request(b, c);
      c.ptag ^= 0x5;
      one_request(b, c);
      c.gmask = 0x8;
      one_request(b, c);
    }
    Req w = make_req(REQ_WR_LINE, line, TAGOP_STORE);
    w.data = b.rng.line();
    w.atag = 0x4c2a;
    one_request(b, w);
    w = make_req(REQ_WR_LINE, line, TAGOP_CHECK, 0x4);
    w.mask = 0x0000ffff00000000ull;
    w.ptag = 0xc;
    w.data = b.rng.line();
    one_request(b, w);
    w.ptag = 0x3;
    w.data = b.rng.line();
    one_request(b, w);
    Req partial = make_req(REQ_WR_TAGS, line + 1, TAGOP_STORE, 0x2);
    partial.atag = 0x00d0;
    one_request(b, partial);
    one_request(b, make_req(REQ_RD_CUR, line + 1, TAGOP_FETCH));

    // Tag ops that do not fit their opcode
    one_request(b, make_req(REQ_RD_SHARED, line, TAGOP_STORE));
    Req wf = make_req(REQ_WR_LINE, line, TAGOP_FETCH);
    wf.data = b.rng.line();
    one_request(b, wf);
    one_request(b, make_req(REQ_WR_TAGS, line, TAGOP_CHECK));
    one_request(b, make_req(REQ_WR_TAGS, line, TAGOP_NONE));
    one_request(b, make_req(REQ_EVICT, line, TAGOP_CHECK));
    one_request(b, make_req(REQ_RD_CUR, line, TAGOP_FETCH));
  }

  // Outside the protected range nothing is checked or stored
  uint64_t outside = (b.tagref.cfg.limit >> 6) + 0x40;
  Req s = make_req(REQ_WR_TAGS, outside, TAGOP_STORE);
  s.atag = 0x1234;
  one_request(b, s);
  Req c = make_req(REQ_RD_SHARED, outside, TAGOP_CHECK);
  c.ptag = 9;
  one_request(b, c);
  one_request(b, make_req(REQ_RD_SHARED, outside, TAGOP_FETCH));
  one_request(b, make_req(REQ_RD_SHARED, (b.tagref.cfg.base >> 6) - 1, TAGOP_FETCH));

  // Store and fetch at the first and last protected lines, whose tags sit at the ends of the carve-out
  for (uint64_t edge : {b.tagref.cfg.base >> 6, (b.tagref.cfg.limit >> 6) - 1}) {
    one_request(b, make_req(REQ_RD_SHARED, edge, TAGOP_FETCH));
    Req es = make_req(REQ_WR_TAGS, edge, TAGOP_STORE, 0x9);
    es.atag = uint16_t(0x7005 ^ (edge & 0xff0));
    one_request(b, es);
    one_request(b, make_req(REQ_RD_CUR, edge, TAGOP_FETCH));
  }
  one_request(b, make_req(REQ_RD_SHARED, b.tagref.cfg.limit >> 6, TAGOP_FETCH));
  tb.finish();
}

// Random tagged traffic with backpressure, slow and busy tag memory, snoops and flit errors
inline void test_tag_random(Bench& b, const TestOptions& o, bool sync) {
  b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = 1e-3;
  TagBench tb(b);
  if (!tag_start(b, tb, o, sync)) return;
  set_backpressure(b, 0.7 + 0.2 * double(b.rng.below(2)));
  b.mc.lat_min = 1;
  b.mc.lat_max = 40;
  b.tagmem.lat_min = 10;
  b.tagmem.lat_max = 120;
  b.tagmem.req_ready = 0.6;
  TagTraffic t;
  t.lines = tb.lines(24, 6, 16);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 8);
  b.mc.snoop_rate = 0.03;
  run_tagged(b, tb, t, uint64_t(40000 * o.scale));
  b.mc.snoop_rate = 0;
  tb.finish();
}

// Random tagged traffic over more tag lines than two sets hold, so lines are evicted, written back and filled again
inline void test_tag_random_evict(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, b.seed % 2 == 0, 256)) return;
  set_backpressure(b, 0.8);
  b.mc.lat_min = 1;
  b.mc.lat_max = 30;
  b.tagmem.lat_min = 10;
  b.tagmem.lat_max = 80;
  b.tagmem.req_ready = 0.8;
  TagTraffic t;
  t.bad_rate = 0.01;

  // Pick twelve tag lines in each of two sets, four data lines of each
  uint64_t tlines = (b.tagref.cfg.limit - b.tagref.cfg.base) >> 11;
  for (int s = 0; s < 2; ++s) {
    uint64_t set = b.rng.below(128);
    for (int k = 0; k < 12; ++k) {
      uint64_t tline = set + 128 * (1 + b.rng.below(tlines / 128 - 1));
      for (int i = 0; i < 4; ++i) t.lines.push_back(prot_line(b, tline, b.rng.below(32)));
    }
  }
  run_tagged(b, tb, t, uint64_t(20000 * o.scale));
  wait_quiet(b, 40000, "the traffic");
  uint64_t reads = b.tagmem.reads - tb.marks.tl_reads, writes = b.tagmem.writes - tb.marks.tl_writes;
  b.say("%llu tag-line reads and %llu write-backs during the traffic", (unsigned long long)reads,
        (unsigned long long)writes);
  if (writes == 0) b.fail("no tag line was written back, so no dirty line was evicted");
  tb.finish();
}

// Full cache sets: a partial store reaches a line whose fill and victim write-back both wait
inline void test_tag_partial_store_fill_victim(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true, 256)) return;
  set_backpressure(b, 1.0);
  for (int round = 0; round < 4; ++round) {
    uint64_t set = b.rng.below(128);
    uint64_t first = set + 128 * (1 + b.rng.below(8));
    b.tagmem.lat_min = b.tagmem.lat_max = 30;

    // Fill the set with dirty, partly valid lines
    for (int k = 0; k < 8; ++k) {
      Req s = make_req(REQ_WR_TAGS, prot_line(b, first + 128 * uint64_t(k), b.rng.below(32)), TAGOP_STORE,
                       uint8_t(1 << b.rng.below(4)));
      s.atag = uint16_t(b.rng.bits());
      b.host.issue(s);
    }
    wait_quiet(b, 20000, "the stores that fill a set");

    // A miss in the full set, then partial stores to the new line and to every line of the set
    int lat = 400;
    b.tagmem.lat_min = b.tagmem.lat_max = lat;
    uint64_t newcomer = first + 128 * 8;
    b.say("round %d: set %llu full of partial dirty lines, fetch of tag line %llu", round, (unsigned long long)set,
          (unsigned long long)newcomer);
    std::map<uint64_t, std::vector<std::pair<uint64_t, bool>>> seen;
    HookReset<decltype(b.tagmem.on_request)> clear_hook{b.tagmem.on_request};
    b.tagmem.on_request = [&seen](uint64_t addr, bool write, uint64_t now) { seen[addr].push_back({now, write}); };
    b.host.issue(make_req(REQ_RD_SHARED, prot_line(b, newcomer, 3), TAGOP_FETCH));
    for (int k = 0; k <= 8; ++k) {
      Req s = make_req(REQ_WR_TAGS, prot_line(b, first + 128 * uint64_t(k), 5 + b.rng.below(20)), TAGOP_STORE,
                       uint8_t(1 << b.rng.below(4)));
      s.atag = uint16_t(b.rng.bits());
      b.host.issue(s);
    }
    Req s = make_req(REQ_WR_TAGS, prot_line(b, newcomer, 3), TAGOP_STORE, uint8_t(1 << b.rng.below(4)));
    s.atag = uint16_t(b.rng.bits());
    b.host.issue(s);
    for (int k = 0; k <= 8; ++k)
      b.host.issue(make_req(REQ_RD_CUR, prot_line(b, first + 128 * uint64_t(k), b.rng.below(32)), TAGOP_FETCH));
    uint64_t issued = b.now;
    wait_quiet(b, 40000, "the stores into the waiting lines");
    b.tagmem.on_request = nullptr;

    // Check that the stores met a pending fill of the new line and a victim filled before its write-back
    auto reads_of = [&](uint64_t addr) {
      for (auto& r : seen[addr])
        if (!r.second) return int64_t(r.first);
      return int64_t(-1);
    };
    int64_t new_fill = reads_of(b.tagref.tline_addr(prot_line(b, newcomer, 0)));
    int64_t victim_fill = -1, victim_write = -1;
    for (int k = 0; k < 8 && victim_write < 0; ++k) {
      uint64_t addr = b.tagref.tline_addr(prot_line(b, first + 128 * uint64_t(k), 0));
      int64_t fill = reads_of(addr);
      for (auto& r : seen[addr])
        if (r.second && fill >= 0 && int64_t(r.first) > fill) {
          victim_fill = fill;
          victim_write = int64_t(r.first);
          break;
        }
    }
    b.say("round %d: new line filled from cycle %lld, a victim filled from %lld and written back at %lld, stores "
          "issued by %llu",
          round, (long long)new_fill, (long long)victim_fill, (long long)victim_write, (unsigned long long)issued);
    if (new_fill < 0 || victim_write < 0)
      b.fail("round %d never had the new line's fill and a victim's fill and write-back at the tag-line port", round);
    else if (int64_t(issued) >= new_fill + lat || int64_t(issued) >= victim_fill + lat)
      b.fail("round %d issued its stores after a fill had returned, so they met no pending fill", round);

    // Read everything back
    b.tagmem.lat_min = b.tagmem.lat_max = 30;
    for (int k = 0; k <= 8; ++k)
      for (uint64_t chunk = 0; chunk < 32; ++chunk)
        b.host.issue(make_req(REQ_RD_CUR, prot_line(b, first + 128 * uint64_t(k), chunk), TAGOP_FETCH));
    wait_quiet(b, 60000, "the fetches of the set");
  }
  tb.finish();
}

// A sync mismatching write, then reads of its line right behind it
inline void test_tag_sync_mismatch_read_behind(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.tagmem.lat_min = b.tagmem.lat_max = 200;
  for (int round = 0; round < 16; ++round) {
    uint64_t line = prot_line(b, 40 + uint64_t(round), b.rng.below(32));
    uint8_t g = uint8_t(b.rng.below(4));
    Req w = make_req(REQ_WR_LINE, line, TAGOP_CHECK, uint8_t(1 << g));
    w.ptag = uint8_t(b.tagref.tag(line, g) ^ (1 + b.rng.below(15)));
    w.data = b.rng.line();
    if (round & 1) {
      w.mask = 0xffffull << (16 * g);
    }
    b.host.issue(w);
    b.host.issue(make_req(round % 3 == 0 ? REQ_RD_SHARED : REQ_RD_CUR, line, TAGOP_NONE));
    Req c = make_req(REQ_RD_CUR, line, TAGOP_CHECK, uint8_t(1 << g));
    c.ptag = b.tagref.tag(line, g);
    b.host.issue(c);
    b.host.issue(make_req(REQ_RD_CUR, line, TAGOP_FETCH));
    wait_quiet(b, 20000, "the write and the reads behind it");
  }
  tb.finish();
}

// A held checked write and a plain read of its line with the memory-controller port stalled
inline void test_tag_held_write_mc_stall(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.tagmem.lat_min = b.tagmem.lat_max = 150;
  for (int round = 0; round < 12; ++round) {
    uint64_t x = prot_line(b, 100 + uint64_t(round), b.rng.below(32));
    uint64_t y = prot_line(b, 300 + uint64_t(round), b.rng.below(32));
    bool pass = round % 3 != 2;
    Req w = make_req(REQ_WR_LINE, x, TAGOP_CHECK, 0x1);
    w.ptag = pass ? b.tagref.tag(x, 0) : uint8_t(b.tagref.tag(x, 0) ^ 0x6);
    w.data = b.rng.line();
    Req wy = make_req(REQ_WR_LINE, y, TAGOP_NONE);
    wy.data = b.rng.line();
    b.mc.req_ready = 0;
    b.host.issue(w);
    b.host.issue(wy);
    b.host.issue(make_req(REQ_RD_SHARED, x, TAGOP_NONE));
    Req w2 = make_req(REQ_WR_LINE, x, TAGOP_NONE);
    w2.mask = 0xff00ull;
    w2.data = b.rng.line();
    b.host.issue(w2);
    b.host.issue(make_req(REQ_RD_CUR, x, TAGOP_NONE));
    b.run(round % 2 ? 400 : 60);
    b.mc.req_ready = round % 4 == 3 ? 0.3 : 1.0;
    wait_quiet(b, 20000, "the held write and the requests behind it");
  }
  b.mc.req_ready = 1.0;
  tb.finish();
}

// A plain write waits behind a check; a plain read arrives just after the check resolves
inline void test_tag_plain_write_behind_check(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  int lat = 300;
  b.tagmem.lat_min = b.tagmem.lat_max = lat;

  // Measure the cycles from rq_req to mc_req of a plain read
  uint64_t calib = prot_line(b, 900, 0);
  b.host.issue(make_req(REQ_RD_CUR, calib, TAGOP_NONE));
  int id = b.host.req.queue.back().msg.id;
  b.first_valid.clear();
  wait_quiet(b, 5000, "the timing read");
  int64_t trip = int64_t(b.first_valid[{Bench::CH_REQ, id}]) - int64_t(b.take_cycle[{Bench::CH_REQ, id}]);
  b.say("rq_req to mc_req takes %lld cycles", (long long)trip);

  uint64_t fill_at = 0;
  HookReset<decltype(b.tagmem.on_request)> clear_hook{b.tagmem.on_request};
  b.tagmem.on_request = [&](uint64_t, bool write, uint64_t now) {
    if (!write && fill_at == 0) fill_at = now;
  };
  for (int delta = -6; delta <= 10; ++delta) {
    uint64_t x = prot_line(b, 1000 + uint64_t(delta + 6) * 2, b.rng.below(32));
    bool read_check = delta % 2 == 0;
    Req c = make_req(read_check ? REQ_RD_SHARED : REQ_WR_LINE, x, TAGOP_CHECK, 0x2);
    c.ptag = delta % 3 == 0 ? uint8_t(b.tagref.tag(x, 1) ^ 0x9) : b.tagref.tag(x, 1);
    if (!read_check) c.data = b.rng.line();
    Req w = make_req(REQ_WR_LINE, x, TAGOP_NONE);
    w.data = b.rng.line();
    fill_at = 0;
    b.host.issue(c);
    b.host.issue(w);
    if (!b.run_until([&] { return fill_at != 0; }, 5000, "the fill of the check")) return;

    // The fill answers lat cycles after its request; aim the read at that cycle plus delta
    int64_t wait = int64_t(lat) + delta - trip;
    if (wait > 0) b.run(uint64_t(wait));
    b.host.issue(make_req(delta & 1 ? REQ_RD_SHARED : REQ_RD_CUR, x, TAGOP_NONE));
    b.host.issue(make_req(REQ_RD_CUR, x, TAGOP_FETCH));
    wait_quiet(b, 20000, "the check, the write and the read");
  }
  b.tagmem.on_request = nullptr;
  tb.finish();
}

// More than 64 held requests fill the tracker
inline void test_tag_tracker_full(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.tagmem.lat_min = b.tagmem.lat_max = 600;
  for (int round = 0; round < 3; ++round) {
    std::vector<uint64_t> held;
    for (int i = 0; i < 100; ++i) {
      uint64_t x = prot_line(b, 2000 + uint64_t(round) * 200 + uint64_t(i), b.rng.below(32));
      held.push_back(x);
      Req w = make_req(REQ_WR_LINE, x, TAGOP_CHECK, 0x1);
      w.ptag = i % 5 == 0 ? uint8_t(b.tagref.tag(x, 0) ^ 0x3) : b.tagref.tag(x, 0);
      w.data = b.rng.line();
      b.host.issue(w);
      if (i % 4 == 0) b.host.issue(make_req(REQ_RD_CUR, x, TAGOP_NONE));
    }

    // Plain requests to other lines and to held lines behind them
    for (int i = 0; i < 60; ++i) {
      Req r = make_req(REQ_RD_SHARED, (b.tagref.cfg.limit >> 6) + 0x100 + uint64_t(i), TAGOP_NONE);
      b.host.issue(r);
      b.host.issue(make_req(REQ_RD_CUR, held[b.rng.below(held.size())], TAGOP_FETCH));
    }
    uint64_t start = b.now;
    size_t most = 0;
    b.run_until(
        [&] {
          most = std::max(most, b.host.outstanding.size());
          return b.host.idle();
        },
        200000, "the held requests");
    b.say("round %d: %zu requests outstanding at most, done in %llu cycles", round, most,
          (unsigned long long)(b.now - start));
  }
  tb.finish();
}

// More than 16 tag-line misses outstanding with a slow tag memory
inline void test_tag_mshrs_busy(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.tagmem.lat_min = 500;
  b.tagmem.lat_max = 700;
  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < 48; ++i) {
      uint64_t tl = 4000 + uint64_t(round) * 64 + uint64_t(i);
      uint64_t x = prot_line(b, tl, b.rng.below(32));
      Req c = make_req(i % 3 ? REQ_RD_SHARED : REQ_RD_CUR, x, i % 2 ? TAGOP_CHECK : TAGOP_FETCH, 0xf);
      c.ptag = b.tagref.tag(x, 0);
      b.host.issue(c);

      // Stores that miss allocate without a fill, and some hit a line being filled
      Req s = make_req(REQ_WR_TAGS, prot_line(b, i % 4 ? tl : tl + 2000, b.rng.below(32)), TAGOP_STORE,
                       uint8_t(1 + b.rng.below(15)));
      s.atag = uint16_t(b.rng.bits());
      b.host.issue(s);
    }
    wait_quiet(b, 200000, "the misses");
    b.say("round %d: at most %llu tag-line reads outstanding", round, (unsigned long long)b.tagmem.max_reads_out);
  }
  if (b.tagmem.max_reads_out < 16)
    b.fail("at most %llu tag-line reads were outstanding, so the 16 miss buffers were never all busy",
           (unsigned long long)b.tagmem.max_reads_out);
  b.tagmem.lat_min = b.tagmem.lat_max = 40;
  tb.finish();
}

// Flush, flush-invalidate and invalidate of a range in mid-traffic
inline void test_tag_range_ops(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, b.seed % 2 == 0)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 30;
  b.tagmem.lat_min = 20;
  b.tagmem.lat_max = 80;
  TagTraffic t;
  t.lines = tb.lines(32, 8, 8);
  t.bad_rate = 0;
  const TagCfg& c = b.tagref.cfg;

  // Range of the lower half of the protected lines used
  std::vector<uint64_t> sorted = t.lines;
  std::sort(sorted.begin(), sorted.end());
  uint64_t split = ((sorted[sorted.size() / 3] << 6) + 0xffff) & ~0xffffull;
  uint64_t r_base = c.base, r_limit = std::max(split, c.base + 0x10000);
  auto in_r = [&](uint64_t laddr) { return (laddr << 6) >= r_base && (laddr << 6) < r_limit; };
  b.say("range 0x%llx to 0x%llx", (unsigned long long)r_base, (unsigned long long)r_limit);

  // Flush and flush-invalidate with stores into the range going on
  auto beside = [&] { t.tick(b); };
  run_tagged(b, tb, t, 3000);
  for (uint32_t op : {ROP_FLUSH, ROP_FLUSH_INVALIDATE, ROP_FLUSH}) {
    tb.range_op(op, r_base, r_limit, beside);
    run_tagged(b, tb, t, 1500);
  }

  // A second command while one runs is ignored
  reg_write(b, HOME, REG_TAG_RANGE_BASE, uint32_t(c.base >> 16));
  reg_write(b, HOME, REG_TAG_RANGE_LIMIT, uint32_t(c.limit >> 16));
  reg_write(b, HOME, REG_TAG_RANGE_CMD, ROP_FLUSH_INVALIDATE);
  run_tagged(b, tb, t, 20);
  uint32_t status = 0;
  reg_read(b, HOME, REG_TAG_RANGE_STATUS, status);
  b.say("TAG_RANGE_STATUS 0x%x just after a flush-invalidate of the whole range", status);
  if ((status & 3) != 1 && (status & 3) != 2) b.fail("TAG_RANGE_STATUS 0x%x after a command", status);
  reg_write(b, HOME, REG_TAG_RANGE_CMD, ROP_FLUSH);
  tb.wait_range(beside);
  wait_quiet(b, 40000, "traffic before the quiet flush");

  // Invalidate under traffic that stores only outside the range
  tb.range_op(ROP_FLUSH, c.base, c.limit);
  b.tagref.flushed_range(c.base, c.limit);
  tb.compare_carve();
  t.allow = [&](const Req& r) {
    bool store = r.tagop == TAGOP_STORE;
    return !(store && in_r(r.laddr));
  };
  run_tagged(b, tb, t, 1000);
  tb.range_op(ROP_INVALIDATE, r_base, r_limit, beside);
  run_tagged(b, tb, t, 3000);
  t.allow = nullptr;
  wait_quiet(b, 40000, "traffic before the quiet invalidate");

  // Dirty stores dropped by a quiet invalidate, then fetched back from the carve-out
  tb.range_op(ROP_FLUSH, c.base, c.limit);
  b.tagref.flushed_range(c.base, c.limit);
  std::vector<uint64_t> inside;
  for (uint64_t l : t.lines)
    if (in_r(l)) inside.push_back(l);
  for (uint64_t l : inside) {
    Req s = make_req(REQ_WR_TAGS, l, TAGOP_STORE);
    s.atag = uint16_t(b.rng.bits());
    b.host.issue(s);
    wait_quiet(b, 10000, "a store");
  }
  tb.range_op(ROP_INVALIDATE, r_base, r_limit);
  b.tagref.invalidated(r_base, r_limit);
  for (uint64_t l : inside) b.host.issue(make_req(REQ_RD_CUR, l, TAGOP_FETCH));
  wait_quiet(b, 40000, "the fetches after the invalidate");
  uint32_t irq = 0;
  reg_read(b, HOME, QD_REG_IRQ_STATUS, irq);
  if (!(irq & IRQ_RANGE_DONE)) b.fail("IRQ_STATUS 0x%x lacks bit 12 after range operations", irq);
  tb.finish();
}

// Home reset with tag-line reads outstanding; tag checking is off afterwards
inline void test_tag_reset_home(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.tagmem.lat_min = b.tagmem.lat_max = 40;
  TagTraffic t;
  t.lines = tb.lines(16, 8, 4);
  t.bad_rate = 0;
  for (int round = 0; round < 3; ++round) {
    run_tagged(b, tb, t, 3000);
    wait_quiet(b, 40000, "traffic before the flush");
    tb.settle_faults();
    tb.range_op(ROP_FLUSH_INVALIDATE, b.tagref.cfg.base, b.tagref.cfg.limit);
    b.tagref.flushed_range(b.tagref.cfg.base, b.tagref.cfg.limit);
    tb.compare_carve();

    // Misses to many tag lines with a slow tag memory, then the reset
    b.tagmem.lat_min = b.tagmem.lat_max = 2000;
    for (int i = 0; i < 24; ++i) {
      uint64_t x = prot_line(b, 5000 + uint64_t(round) * 32 + uint64_t(i), b.rng.below(32));
      b.host.issue(make_req(REQ_RD_CUR, x, TAGOP_FETCH));
      Req c = make_req(REQ_RD_SHARED, x + 1, TAGOP_CHECK, 0x1);
      c.ptag = b.tagref.tag(x + 1, 0);
      b.host.issue(c);
    }
    b.run_until([&] { return b.tagmem.reads_out.size() >= 8; }, 5000, "tag-line reads outstanding");
    b.say("resetting the home with %zu tag-line reads outstanding", b.tagmem.reads_out.size());
    TagCfg keep = b.tagref.cfg;
    b.reset_die(HOME, 40 + int(b.rng.below(40)));
    b.tagref.cfg = keep;
    b.tagref.cfg.enable = b.tagref.cfg.sync = false;
    b.tagmem.lat_min = b.tagmem.lat_max = 40;
    if (!b.run_until([&] { return !b.window_open; }, 80000, "the link after the home reset")) return;
    wait_quiet(b, 40000, "the requests cut by the reset");

    // Tag checking is off until software configures it again
    for (uint32_t r : {REG_TAG_CTRL, REG_TAG_PROT_BASE, REG_TAG_PROT_LIMIT, REG_TAG_CARVE_BASE, REG_TAG_RANGE_BASE,
                       REG_TAG_RANGE_LIMIT}) {
      uint32_t v = 0xffffffff;
      reg_read(b, HOME, r, v);
      if (v != 0) b.fail("tag register 0x%03x reads 0x%x after the home's reset, not its reset value 0", r, v);
    }
    uint64_t x = t.lines[0];
    uint64_t reads = b.tagmem.reads;
    b.host.issue(make_req(REQ_RD_CUR, x, TAGOP_FETCH));
    Req bad = make_req(REQ_RD_CUR, x, TAGOP_CHECK);
    bad.ptag = uint8_t(b.tagref.tag(x, 0) ^ 1);
    b.host.issue(bad);
    wait_quiet(b, 20000, "requests with tag checking off");
    if (b.tagmem.reads != reads) b.fail("tag-line reads with tag checking off");
    tb.configure(true, true);
    tb.mark();
    for (uint64_t l : t.lines) b.host.issue(make_req(REQ_RD_CUR, l, TAGOP_FETCH));
    wait_quiet(b, 40000, "fetches after the reset");
  }
  tb.finish();
}

// Link reset during a stream of tag stores; no stored tag is lost
inline void test_tag_link_reset_stores(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 0.9);
  b.host.req.pair_rate = 1.0;
  b.tagmem.lat_min = 20;
  b.tagmem.lat_max = 80;
  uint64_t first = 6000;
  for (int round = 0; round < 3; ++round) {
    // Every granule is stored once in the stream
    std::vector<uint64_t> stream_lines;
    for (uint64_t i = 0; i < 32 * 32; ++i) stream_lines.push_back(prot_line(b, first + i / 32, i % 32));
    first += 40;
    size_t next = 0;
    bool armed = true, hit = false;
    uint64_t trigger = b.now + 200 + b.rng.below(500);
    int die = round % 2;
    HookReset<decltype(b.phy.tamper)> clear_tamper{b.phy.tamper};
    while (next < stream_lines.size() || !b.host.idle()) {
      if (b.errors > b.max_errors) return;
      if (next < stream_lines.size() && !b.traffic_paused() && b.host.req.queue.size() < 4 && b.host.free_ids() > 0) {
        uint64_t l = stream_lines[next++];
        Req s = next % 3 ? make_req(REQ_WR_TAGS, l, TAGOP_STORE) : make_req(REQ_WR_LINE, l, TAGOP_STORE);
        s.atag = uint16_t(b.rng.bits());
        if (s.op == REQ_WR_LINE) s.data = b.rng.line();
        b.host.issue(s);
      }
      if (armed && b.now >= trigger) {
        armed = false;
        if (round < 2) {
          b.say("software link reset at the %s in mid tag-store stream, %zu requests outstanding", die_name(die),
                b.host.outstanding.size());
          b.apb[die].write(0x004, 0x2);
          b.open_window(die);
        } else {
          // An invalid slot kind with a good CRC is a fatal encoding error at the home. The flag lives as
          // long as the round, because the hook stays installed until the stream ends.
          b.phy.tamper = [&b, &hit](int d, int half, uint32_t* data, uint64_t) {
            if (d != HOST || half != 0 || hit || (data[0] & 3) != 1) return;
            if ((get_bits(data, 19, 14) & 1) || get_bits(data, 64, 4) == 0) return;
            set_bits(data, 64, 4, 6);
            reseal(data);
            hit = true;
            b.say("sent a host flit with slot 0 kind 6 and a good CRC");
          };
          b.say("fatal link error in mid tag-store stream, %zu requests outstanding", b.host.outstanding.size());
          b.open_window(HOME);
        }
      }
      if (b.now > trigger + 100000) {
        b.fail("tag-store stream did not finish after the link reset");
        return;
      }
      b.step();
    }
    b.phy.tamper = nullptr;
    if (!b.run_until([&] { return !b.window_open; }, 80000, "the link after the link reset")) return;
    b.say("stream done, %zu granules unsure after the link reset", b.tagref.unsure.size());

    // Fetch every line of the stream
    for (uint64_t l : stream_lines) {
      while (b.host.free_ids() == 0 || b.host.req.queue.size() > 8) b.step();
      b.host.issue(make_req(REQ_RD_CUR, l, TAGOP_FETCH));
    }
    wait_quiet(b, 80000, "fetches after the link reset");
    if (!b.tagref.unsure.empty()) b.fail("%zu granules never fetched back", b.tagref.unsure.size());
  }
  tb.finish();
}

// Fault ring overflow and the fault interrupts
inline void test_tag_fault_overflow(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, b.seed % 2 == 1)) return;
  set_backpressure(b, 1.0);
  reg_write(b, HOME, QD_REG_IRQ_ENABLE, IRQ_FAULT | IRQ_FAULT_LOST);
  reg_write(b, HOME, QD_REG_IRQ_STATUS, 0xffffffff);
  expect_irq(b, HOME, false, "before any fault");

  // One fault, then bit 8 alone
  uint64_t x = prot_line(b, 7000, 1);
  Req c = make_req(REQ_RD_SHARED, x, TAGOP_CHECK, 0x4);
  c.ptag = uint8_t(b.tagref.tag(x, 2) ^ 0xa);
  one_request(b, c);
  b.run(20);
  expect_irq_status(b, HOME, IRQ_FAULT, IRQ_FAULT_LOST);
  expect_irq(b, HOME, true, "after a fault record");
  reg_write(b, HOME, QD_REG_IRQ_STATUS, IRQ_FAULT);
  b.run(2);
  expect_irq(b, HOME, false, "after bit 8 was cleared");

  // 75 more faults on distinct lines overflow the ring
  for (int i = 0; i < 75; ++i) {
    uint64_t l = prot_line(b, 7001 + uint64_t(i % 25), uint64_t(i / 25) * 7 + 2);
    Req r = make_req(i % 3 ? REQ_RD_CUR : REQ_WR_LINE, l, TAGOP_CHECK, uint8_t(1 << (i % 4)));
    r.ptag = uint8_t(b.tagref.tag(l, i % 4) ^ (1 + i % 15));
    if (r.op == REQ_WR_LINE) r.data = b.rng.line();
    b.host.issue(r);
    if (i % 20 == 19) wait_quiet(b, 20000, "faulting requests");
  }
  wait_quiet(b, 20000, "faulting requests");
  b.run(50);
  uint32_t count = 0, lost = 0;
  reg_read(b, HOME, REG_FAULT_COUNT, count);
  reg_read(b, HOME, REG_FAULT_OVERFLOW, lost);
  b.say("FAULT_COUNT %u, FAULT_OVERFLOW %u after 76 faults", count, lost);
  if ((count & 0x7f) != 64 || lost != 12) b.fail("FAULT_COUNT %u and FAULT_OVERFLOW %u, expected 64 and 12", count, lost);
  expect_irq_status(b, HOME, IRQ_FAULT | IRQ_FAULT_LOST, 0);
  expect_irq(b, HOME, true, "after the ring overflowed");

  // Overflow reads again until cleared, and clears on a write
  uint32_t again = 0;
  reg_read(b, HOME, REG_FAULT_OVERFLOW, again);
  if (again != lost) b.fail("FAULT_OVERFLOW reads %u on a second read, %u before", again, lost);
  tb.read_overflow();
  reg_read(b, HOME, REG_FAULT_OVERFLOW, again);
  if (again != 0) b.fail("FAULT_OVERFLOW reads %u after it was written", again);

  // Pop everything; the interrupt falls once both bits are cleared
  tb.pop_faults();
  reg_read(b, HOME, REG_FAULT_COUNT, count);
  if (count & 0x7f) b.fail("FAULT_COUNT %u after 64 pops", count);
  uint32_t lo = 1;
  reg_read(b, HOME, REG_FAULT_ADDR_LO, lo);
  if (lo != 0) b.fail("FAULT_ADDR_LO reads 0x%x with the ring empty", lo);
  reg_write(b, HOME, REG_FAULT_POP, 1);
  reg_read(b, HOME, REG_FAULT_COUNT, count);
  if (count & 0x7f) b.fail("FAULT_COUNT %u after a pop of an empty ring", count);
  reg_write(b, HOME, QD_REG_IRQ_STATUS, IRQ_FAULT);
  b.run(2);
  expect_irq(b, HOME, true, "with bit 9 still set");
  reg_write(b, HOME, QD_REG_IRQ_STATUS, IRQ_FAULT_LOST);
  b.run(2);
  expect_irq(b, HOME, false, "after bits 8 and 9 were cleared");

  // The host's ring stays empty
  uint32_t host_count = 1;
  reg_read(b, HOST, REG_FAULT_COUNT, host_count);
  if (host_count != 0) b.fail("host FAULT_COUNT reads %u", host_count);
  tb.finish();
}

// Register writes in the first cycle after the home's reset, then tagged requests as soon as the link is up
inline void test_tag_first_cycle(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  TagTraffic t;
  t.lines = tb.lines(8, 4, 2);
  t.bad_rate = 0;
  run_tagged(b, tb, t, 2000);
  wait_quiet(b, 40000, "traffic before the flush");
  tb.settle_faults();
  tb.range_op(ROP_FLUSH, b.tagref.cfg.base, b.tagref.cfg.limit);
  b.tagref.flushed_range(b.tagref.cfg.base, b.tagref.cfg.limit);

  b.poll = false;
  TagCfg keep = b.tagref.cfg;
  b.reset_die(HOME, 30);
  b.tagref.cfg = keep;
  b.tagref.cfg.enable = b.tagref.cfg.sync = false;
  uint64_t release = b.release_at[HOME];
  b.run_until([&] { return b.now >= release + 3; }, 100, "the setup cycle");
  b.apb[HOME].write(REG_TAG_PROT_BASE, uint32_t(keep.base >> 16));
  uint64_t fifth = release + 4, done_at = 0;
  b.apb[HOME].read(REG_TAG_PROT_BASE, [&](uint32_t v, bool err) {
    done_at = b.now;
    if (err || v != uint32_t(keep.base >> 16)) b.fail("TAG_PROT_BASE reads 0x%x after the write at the fifth edge", v);
  });
  b.run_until([&] { return b.apb[HOME].idle(); }, 100, "the first register accesses");
  b.say("register write at the fifth edge %llu, read back at %llu", (unsigned long long)fifth,
        (unsigned long long)done_at);
  if (done_at == 0) b.fail("the register accesses after the reset never completed");
  b.poll = true;
  tb.configure(true, true);
  tb.mark();

  // Tagged requests waiting at the host the moment the link is back
  b.host.req.show_rate = 0;
  for (uint64_t l : t.lines) {
    b.host.issue(make_req(REQ_RD_CUR, l, TAGOP_FETCH));
    Req c = make_req(REQ_RD_SHARED, l, TAGOP_CHECK, 0x1);
    c.ptag = b.tagref.tag(l, 0);
    b.host.issue(c);
  }
  if (!b.run_until([&] { return !b.window_open; }, 80000, "the link after the home reset")) return;
  b.host.req.show_rate = 1.0;
  wait_quiet(b, 40000, "the first tagged requests");
  run_tagged(b, tb, t, 2000);
  tb.finish();
}

// A fetch or check of an invalid nibble, a store to the same granule right behind it, and a second check of the
// granule. The store does not wait for the first lookup's fill, so its completion comes before the read data.
inline void test_tag_fetch_then_store(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  int lat = 200;
  b.tagmem.lat_min = b.tagmem.lat_max = lat;
  int passed_reads = 0, same_line = 0;
  for (int i = 0; i < 24; ++i) {
    uint64_t x = prot_line(b, 8000 + uint64_t(i), b.rng.below(32));
    uint8_t g = uint8_t(b.rng.below(4));
    bool check = i % 2;
    bool other_line = i % 4 == 3;
    Req f = make_req(REQ_RD_SHARED, x, check ? TAGOP_CHECK : TAGOP_FETCH, check ? uint8_t(1 << g) : 0xf);
    f.ptag = b.tagref.tag(x, g);
    Req s = make_req(i % 3 ? REQ_WR_TAGS : REQ_WR_LINE, other_line ? x ^ 1 : x, TAGOP_STORE, uint8_t(1 << g));
    s.atag = uint16_t(~b.tagref.line_tags(x));
    if (s.op == REQ_WR_LINE) s.data = b.rng.line();
    Req again = make_req(REQ_RD_CUR, x, TAGOP_CHECK, uint8_t(1 << g));
    again.ptag = other_line ? b.tagref.tag(x, g) : uint8_t((s.atag >> (4 * g)) & 0xf);
    b.first_valid.clear();
    b.host.issue(f);
    int f_id = b.host.req.queue.back().msg.id;
    b.host.issue(s);
    int s_id = b.host.req.queue.back().msg.id;
    b.host.issue(again);
    b.host.issue(make_req(REQ_RD_CUR, x, TAGOP_FETCH));
    wait_quiet(b, 20000, "fetches and stores");

    // The read waited about the tag-line latency for its fill; the store's completion must come well before
    uint64_t read_at = b.first_valid[{Bench::CH_RDAT, f_id}], store_at = b.first_valid[{Bench::CH_CMP, s_id}];
    b.say("round %d: %s of tag line %d, store to %s line completed at %llu, read data at %llu", i,
          check ? "check" : "fetch", 8000 + i, other_line ? "the next" : "the same", (unsigned long long)store_at,
          (unsigned long long)read_at);
    if (!other_line) ++same_line;
    if (other_line) continue;
    if (store_at != 0 && read_at != 0 && store_at < read_at) {
      ++passed_reads;
    } else {
      b.fail("round %d: the store's completion (cycle %llu) came after the data of the earlier read of its line "
             "(cycle %llu), so the store waited for the read's tag-line fill", i, (unsigned long long)store_at,
             (unsigned long long)read_at);
    }
  }
  b.say("%d of %d stores completed ahead of the read data of their line", passed_reads, same_line);
  tb.finish();
}

// A 64-bit column of one row of a tag cache array in the home, through its macro's memory
inline uint64_t* tag_array_word(Bench& b, const char* array, int bank, int row, int column) {
  char path[200];
  if (std::string(array) == "dir")
    snprintf(path, sizeof path, ".g_bank[%d].u_bank.u_dir.u_ram.g_macro.g_row[0].g_col[%d].u_macro", bank, column);
  else if (std::string(array) == "data")
    snprintf(path, sizeof path, ".g_bank[%d].u_bank.u_rows.g_data[%d].u_ram.g_macro.g_row[%d].g_col[%d].u_macro",
             bank, column / 4, row / 64, column % 4);
  else
    snprintf(path, sizeof path, ".g_bank[%d].u_bank.u_rows.u_%s.g_macro.g_row[%d].g_col[%d].u_macro", bank, array,
             row / 64, column);
  return b.dut.memory_word(HOME, path, std::string(array) == "dir" ? row : row % 64);
}

// Way of the home's tag cache that holds a tag line, from the directory tags (tline bits 36:7 in the low 30 bits of
// each 37-bit entry); -1 when no entry matches
inline int tag_way(Bench& b, uint64_t tline) {
  int set = int(tline & 127);
  uint64_t row[5];
  for (int c = 0; c < 5; ++c) {
    uint64_t* word = tag_array_word(b, "dir", set % 4, set / 4, c);
    if (!word) return -1;
    row[c] = *word;
  }
  int found = -1;
  for (int way = 0; way < 8; ++way) {
    uint64_t tag = 0;
    for (int i = 0; i < 30; ++i) {
      int p = 37 * way + i;
      tag |= ((row[p / 64] >> (p % 64)) & 1) << i;
    }
    if (tag == (tline >> 7)) found = found < 0 ? way : -2;
  }
  return found < 0 ? -1 : found;
}

// Flip one or two bits of a row of a tag cache array: bit positions are those of the row, columns of 64 bits
inline bool flip_row_bits(Bench& b, const char* array, int bank, int row, int first, int second) {
  for (int p : {first, second}) {
    if (p < 0) continue;
    uint64_t* word = tag_array_word(b, array, bank, row, p / 64);
    if (!word) {
      b.fail("cannot reach the tag cache's %s macro of bank %d, row %d, column %d", array, bank, row, p / 64);
      return false;
    }
    *word ^= 1ull << (p % 64);
  }
  return true;
}

// Flip bits of data word k of the way that holds the tag line, or of every way of its set when the directory does
// not show the way
inline bool flip_tag_word(Bench& b, uint64_t tline, int k, int flips) {
  int set = int(tline & 127), bank = set % 4;
  int way = tag_way(b, tline);
  for (int w = 0; w < 8; ++w) {
    if (way >= 0 && w != way) continue;
    int row = 8 * (set / 4) + w;
    int first = int(b.rng.below(64));
    int second = flips > 1 ? (first + 1 + int(b.rng.below(63))) % 64 : -1;
    if (!flip_row_bits(b, "data", bank, row, 64 * k + first, second < 0 ? -1 : 64 * k + second)) return false;
  }
  if (way >= 0)
    b.say("flipped %d bit%s of data word %d of tag line %llu (set %d, way %d)", flips, flips > 1 ? "s" : "", k,
          (unsigned long long)tline, set, way);
  else
    b.say("flipped %d bit%s of data word %d in every way of set %d (bank %d)", flips, flips > 1 ? "s" : "", k, set,
          bank);
  return true;
}

// Flip bits of the directory entry or of mask word k of the way that holds the tag line
inline bool flip_tag_meta(Bench& b, uint64_t tline, bool directory, int k, int flips) {
  int set = int(tline & 127), bank = set % 4;
  int way = tag_way(b, tline);
  if (way < 0) {
    b.fail("no directory entry of set %d holds tag line %llu", set, (unsigned long long)tline);
    return false;
  }
  int first = int(b.rng.below(directory ? 37 : 16));
  int second = flips > 1 ? (first + 1 + int(b.rng.below(directory ? 36 : 15))) % (directory ? 37 : 16) : -1;

  // Directory bits 30 to 36 and mask bits 16 to 21 of a word are its check bits
  auto place = [&](int i) {
    if (i < 0) return -1;
    if (directory) return 37 * way + i;
    return i < 16 ? 16 * k + i : 128 + 6 * k + (i - 16);
  };
  bool ok = directory ? flip_row_bits(b, "dir", bank, set / 4, place(first), place(second))
                      : flip_row_bits(b, "mask", bank, 8 * (set / 4) + way, place(first), place(second));
  if (ok)
    b.say("flipped %d bit%s of the %s of tag line %llu (set %d, way %d)", flips, flips > 1 ? "s" : "",
          directory ? "directory entry" : ("mask word " + std::to_string(k)).c_str(), (unsigned long long)tline, set,
          way);
  return ok;
}

// Store every granule of a tag line, or of data word k of it, with new random tags
inline void store_tag_line(Bench& b, uint64_t tline, int k = -1) {
  for (uint64_t chunk = 0; chunk < 32; ++chunk) {
    if (k >= 0 && chunk / 4 != uint64_t(k)) continue;
    Req s = make_req(REQ_WR_TAGS, prot_line(b, tline, chunk), TAGOP_STORE);
    s.atag = uint16_t(b.rng.bits());
    b.host.issue(s);
  }
  wait_quiet(b, 20000, "the stores of a tag line");
}

// Range of 64 KB around a tag line
inline uint64_t tline_range_base(Bench& b, uint64_t tline) { return (b.tagref.cfg.base + (tline << 11)) & ~0xffffull; }

// Single and double errors in the stored tags, through the cache's data macros
inline void test_tag_ecc(Bench& b, const TestOptions& o, bool twice) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.tagmem.lat_min = b.tagmem.lat_max = 40;
  uint32_t bit = twice ? IRQ_TAG_UNCORR : IRQ_TAG_CORR;
  reg_write(b, HOME, QD_REG_IRQ_ENABLE, bit);
  reg_write(b, HOME, QD_REG_IRQ_STATUS, 0xffffffff);
  for (int round = 0; round < 4; ++round) {
    uint64_t tline = 300 + 37 * uint64_t(round);
    int k = int(b.rng.below(8));
    uint64_t r_base = tline_range_base(b, tline), r_limit = r_base + 0x10000;

    // A fully valid tag line written to the carve-out, then new dirty tags in word k
    store_tag_line(b, tline);
    tb.range_op(ROP_FLUSH, r_base, r_limit);
    b.tagref.flushed_range(r_base, r_limit);
    store_tag_line(b, tline, k);

    // Damage the word, then reach it with every kind of tag op
    if (!flip_tag_word(b, tline, k, twice ? 2 : 1)) return;
    if (twice) b.tagref.damage_word(tline, k, 0xffff);
    uint64_t base_line = prot_line(b, tline, uint64_t(4 * k));
    b.host.issue(make_req(REQ_RD_CUR, base_line + 1, TAGOP_FETCH));
    Req c = make_req(REQ_RD_SHARED, base_line + 2, TAGOP_CHECK, 0x1);
    c.ptag = b.tagref.tag(base_line + 2, 0);
    b.host.issue(c);
    Req w = make_req(REQ_WR_LINE, base_line + 3, TAGOP_STORE, 0x2);
    w.data = b.rng.line();
    w.atag = 0x0050;
    b.host.issue(w);
    Req s = make_req(REQ_WR_TAGS, base_line, TAGOP_STORE, 0x8);
    s.atag = 0x3000;
    b.host.issue(s);
    Req plain = make_req(REQ_WR_LINE, base_line, TAGOP_NONE);
    plain.data = b.rng.line();
    b.host.issue(plain);
    b.host.issue(make_req(REQ_RD_CUR, prot_line(b, tline, uint64_t((4 * k + 4) % 32)), TAGOP_FETCH));
    wait_quiet(b, 20000, "requests to the damaged word");
    b.run(20);
    expect_irq_status(b, HOME, bit, 0);
    expect_irq(b, HOME, true, twice ? "after an uncorrectable tag error" : "after a corrected tag error");
    reg_write(b, HOME, QD_REG_IRQ_STATUS, bit);

    // The error is found by one operation, which scrubs or drops the word
    uint32_t count = 0;
    reg_read(b, HOME, twice ? REG_CNT_TAG_UNCORR : REG_CNT_TAG_CORR, count);
    b.say("%s reads %u", twice ? "CNT_TAG_UNCORR" : "CNT_TAG_CORR", count);
    if (count != 1) b.fail("%s reads %u after one damaged word was looked up, not 1", twice ? "CNT_TAG_UNCORR" : "CNT_TAG_CORR", count);
    reg_write(b, HOME, twice ? REG_CNT_TAG_UNCORR : REG_CNT_TAG_CORR, 0);
    tb.marks.uncorr = b.tagref.cache_uncorr;

    // A flush keeps the carve-out's older tags for damaged granules, and neither it nor an invalidate heals them
    tb.range_op(ROP_FLUSH, r_base, r_limit);
    b.tagref.flushed_range(r_base, r_limit);
    tb.compare_carve();
    tb.range_op(ROP_INVALIDATE, r_base, r_limit);
    b.tagref.invalidated(r_base, r_limit);
    for (uint64_t chunk = 0; chunk < 32; ++chunk) b.host.issue(make_req(REQ_RD_CUR, prot_line(b, tline, chunk), TAGOP_FETCH));
    wait_quiet(b, 20000, "fetches after the invalidate");

    // New tags stored to every damaged granule empty the table
    if (twice) {
      store_tag_line(b, tline, k);
      uint32_t held = 99;
      reg_read(b, HOME, REG_TAG_DAMAGED, held);
      if ((held & 0x1f) != 0) b.fail("TAG_DAMAGED reads %u after every damaged granule had a new tag stored", held);
    }
  }
  tb.finish();
}

// Damaged granules of a dirty word stay damaged after a store to one of them: the store's pass meets the double
// error first, and every other granule of the word is answered ST_TAG_ERR in both modes
inline void test_tag_damaged_store(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.tagmem.lat_min = b.tagmem.lat_max = 40;
  reg_write(b, HOME, QD_REG_IRQ_ENABLE, IRQ_TAG_UNCORR);
  reg_write(b, HOME, QD_REG_IRQ_STATUS, 0xffffffff);
  for (int round = 0; round < 4; ++round) {
    bool sync = round % 2 == 0;
    tb.set_mode(sync);
    uint64_t tline = 500 + 41 * uint64_t(round);
    int k = int(b.rng.below(8));
    uint64_t r_base = tline_range_base(b, tline), r_limit = r_base + 0x10000;

    // A clean copy in the carve-out, then a dirty, fully valid word k
    store_tag_line(b, tline);
    tb.range_op(ROP_FLUSH, r_base, r_limit);
    b.tagref.flushed_range(r_base, r_limit);
    store_tag_line(b, tline, k);
    if (!flip_tag_word(b, tline, k, 2)) return;
    b.tagref.damage_word(tline, k, 0xffff);

    // One granule stored first, so that the store's own pass finds the error and re-encodes the row
    uint64_t chunk = uint64_t(4 * k) + b.rng.below(4);
    uint8_t g = uint8_t(b.rng.below(4));
    Req s = make_req(round < 2 ? REQ_WR_TAGS : REQ_WR_LINE, prot_line(b, tline, chunk), TAGOP_STORE, uint8_t(1 << g));
    s.atag = uint16_t(b.rng.bits());
    if (s.op == REQ_WR_LINE) {
      s.mask = 0xffffull << (16 * g);
      s.data = b.rng.line();
    }
    b.host.issue(s);
    wait_quiet(b, 20000, "the store into the damaged word");

    // Check every granule of the word with the tag it held before the damage, so a laundered word would pass
    for (int c = 0; c < 4; ++c)
      for (int h = 0; h < 4; ++h) {
        uint64_t line = prot_line(b, tline, uint64_t(4 * k + c));
        bool write = (c + h) % 5 == 0;
        Req r = make_req(write ? REQ_WR_LINE : REQ_RD_SHARED, line, TAGOP_CHECK, uint8_t(1 << h));
        r.ptag = b.tagref.tag(line, h);
        if (write) r.data = b.rng.line();
        b.host.issue(r);
      }
    wait_quiet(b, 20000, "the checks of the damaged word");
    b.run(20);
    expect_irq_status(b, HOME, IRQ_TAG_UNCORR, 0);
    reg_write(b, HOME, QD_REG_IRQ_STATUS, IRQ_TAG_UNCORR);
    uint32_t held = 0;
    reg_read(b, HOME, REG_TAG_DAMAGED, held);
    b.say("round %d (%s): TAG_DAMAGED reads %u, the reference holds %d words", round, sync ? "sync" : "async",
          held & 0x1f, b.tagref.damaged_words());
    if (int(held & 0x1f) != b.tagref.damaged_words())
      b.fail("TAG_DAMAGED reads %u, the reference holds %d damaged words", held & 0x1f, b.tagref.damaged_words());
    tb.settle_faults();
  }
  tb.finish();
}

// A double error in a dirty word that no lookup reaches, found by a flush: range done counts the damaged words, the
// interrupt and the fault record are seen, and later checks are answered ST_TAG_ERR
inline void test_tag_damaged_flush(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.tagmem.lat_min = b.tagmem.lat_max = 40;
  reg_write(b, HOME, QD_REG_IRQ_ENABLE, IRQ_TAG_UNCORR | IRQ_FAULT | IRQ_RANGE_DONE);
  for (int round = 0; round < 3; ++round) {
    uint64_t tline = 700 + 43 * uint64_t(round);
    int k = int(b.rng.below(8));
    uint64_t r_base = tline_range_base(b, tline), r_limit = r_base + 0x10000;
    store_tag_line(b, tline);
    tb.range_op(ROP_FLUSH, r_base, r_limit);
    b.tagref.flushed_range(r_base, r_limit);
    store_tag_line(b, tline, k);
    tb.settle_faults();
    reg_write(b, HOME, QD_REG_IRQ_STATUS, 0xffffffff);
    tb.mark();

    // Damage the dirty word and flush it without any lookup
    if (!flip_tag_word(b, tline, k, 2)) return;
    b.tagref.damage_word(tline, k, 0xffff);
    uint32_t op = round == 1 ? ROP_FLUSH_INVALIDATE : ROP_FLUSH;
    tb.range_op(op, r_base, r_limit);
    b.tagref.flushed_range(r_base, r_limit);
    if (op == ROP_FLUSH_INVALIDATE) b.tagref.invalidated(r_base, r_limit);
    uint32_t status = 0, irq = 0, held = 0;
    reg_read(b, HOME, REG_TAG_RANGE_STATUS, status);
    reg_read(b, HOME, QD_REG_IRQ_STATUS, irq);
    reg_read(b, HOME, REG_TAG_DAMAGED, held);
    b.say("round %d: TAG_RANGE_STATUS 0x%x (%u damaged words), IRQ_STATUS 0x%x, TAG_DAMAGED %u", round, status,
          (status >> 8) & 0x1f, irq, held & 0x1f);
    int words = b.tagref.damaged_words();
    if (int((status >> 8) & 0x1f) != words)
      b.fail("range done reports %u damaged words, the reference holds %d", (status >> 8) & 0x1f, words);
    if (int(held & 0x1f) != words) b.fail("TAG_DAMAGED reads %u, the reference holds %d", held & 0x1f, words);
    uint32_t want = IRQ_TAG_UNCORR | IRQ_FAULT | IRQ_RANGE_DONE;
    if ((irq & want) != want) b.fail("IRQ_STATUS 0x%x after a flush met a damaged dirty word, bits 8, 11 and 12 expected", irq);
    expect_irq(b, HOME, true, "after a flush met a damaged dirty word");
    tb.settle_faults();
    tb.check_counters(true);
    tb.compare_carve();

    // Later checks and fetches of the word, with the tags it held before the damage, are answered ST_TAG_ERR
    for (int c = 0; c < 4; ++c) {
      uint64_t line = prot_line(b, tline, uint64_t(4 * k + c));
      Req r = make_req(REQ_RD_SHARED, line, TAGOP_CHECK, uint8_t(1 << c));
      r.ptag = b.tagref.tag(line, c);
      b.host.issue(r);
      b.host.issue(make_req(REQ_RD_CUR, line, TAGOP_FETCH));
    }
    wait_quiet(b, 20000, "checks after the flush");
  }
  tb.finish();
}

// Single and double errors in a directory entry and in a mask word, of a clean and of a dirty tag line
inline void test_tag_ecc_meta(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.tagmem.lat_min = b.tagmem.lat_max = 40;
  reg_write(b, HOME, QD_REG_IRQ_ENABLE, IRQ_TAG_UNCORR | IRQ_TAG_CORR);
  const char* names[2] = {"mask word", "directory entry"};
  for (int round = 0; round < 8; ++round) {
    bool directory = round & 1, dirty = (round >> 1) & 1, twice = (round >> 2) & 1;
    uint64_t tline = 900 + 45 * uint64_t(round);
    int k = int(b.rng.below(8));
    uint64_t r_base = tline_range_base(b, tline), r_limit = r_base + 0x10000;
    b.say("round %d: %s error in the %s of a %s tag line", round, twice ? "double" : "single", names[directory],
          dirty ? "dirty" : "clean");

    // A fully valid line, clean in the carve-out or with dirty word k
    store_tag_line(b, tline);
    tb.range_op(ROP_FLUSH, r_base, r_limit);
    b.tagref.flushed_range(r_base, r_limit);
    if (dirty) store_tag_line(b, tline, k);
    tb.settle_faults();
    reg_write(b, HOME, QD_REG_IRQ_STATUS, 0xffffffff);
    for (uint32_t r : {REG_CNT_TAG_CORR, REG_CNT_TAG_UNCORR}) reg_write(b, HOME, r, 0);
    uint64_t reads = b.tagmem.reads;

    if (!flip_tag_meta(b, tline, directory, k, twice ? 2 : 1)) return;
    if (twice && dirty && directory) b.tagref.lose_line(tline);
    else if (twice && dirty) b.tagref.damage_word(tline, k, 0xffff);
    else if (twice) ++b.tagref.cache_uncorr;

    // Fetch a line of word k, then every line of the tag line
    b.host.issue(make_req(REQ_RD_CUR, prot_line(b, tline, uint64_t(4 * k)), TAGOP_FETCH));
    wait_quiet(b, 20000, "the fetch that meets the error");
    for (uint64_t chunk = 0; chunk < 32; ++chunk) b.host.issue(make_req(REQ_RD_CUR, prot_line(b, tline, chunk), TAGOP_FETCH));
    wait_quiet(b, 20000, "the fetches of the tag line");
    b.run(20);

    uint32_t corr = 0, uncorr = 0, irq = 0;
    reg_read(b, HOME, REG_CNT_TAG_CORR, corr);
    reg_read(b, HOME, REG_CNT_TAG_UNCORR, uncorr);
    reg_read(b, HOME, QD_REG_IRQ_STATUS, irq);
    b.say("CNT_TAG_CORR %u, CNT_TAG_UNCORR %u, IRQ_STATUS 0x%x, %llu tag-line reads", corr, uncorr, irq,
          (unsigned long long)(b.tagmem.reads - reads));
    if (corr != (twice ? 0u : 1u) || uncorr != (twice ? 1u : 0u))
      b.fail("CNT_TAG_CORR %u and CNT_TAG_UNCORR %u after one %s error, expected %u and %u", corr, uncorr,
             twice ? "double" : "single", twice ? 0u : 1u, twice ? 1u : 0u);
    uint32_t bit = twice ? IRQ_TAG_UNCORR : IRQ_TAG_CORR;
    if (!(irq & bit)) b.fail("IRQ_STATUS 0x%x lacks bit %d", irq, twice ? 11 : 10);
    if (twice && !dirty && b.tagmem.reads == reads)
      b.fail("no tag-line read after a double error in the %s of a clean line", names[directory]);
    reg_write(b, HOME, REG_CNT_TAG_UNCORR, 0);
    reg_write(b, HOME, REG_CNT_TAG_CORR, 0);
    tb.settle_faults();
    tb.marks.uncorr = b.tagref.cache_uncorr;
  }
  tb.finish();
}

// A checked read waits on a fill, stores make its line fully valid, lines of the same set press on it, and a
// flush-and-invalidate runs, all before the slow fill returns; every later fetch sees the last stored tag
inline void test_tag_fill_held_line(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true, 256)) return;
  set_backpressure(b, 1.0);
  uint64_t tlines = (b.tagref.cfg.limit - b.tagref.cfg.base) >> 11;
  for (int round = 0; round < 4; ++round) {
    uint64_t set = b.rng.below(128);
    uint64_t line_t = set + 128 * (1 + b.rng.below(4));
    b.tagmem.lat_min = b.tagmem.lat_max = 40;

    // A dirty, partly valid tag line
    for (uint64_t chunk = 0; chunk < 4; ++chunk) {
      Req s = make_req(REQ_WR_TAGS, prot_line(b, line_t, chunk), TAGOP_STORE, uint8_t(1 << b.rng.below(4)));
      s.atag = uint16_t(b.rng.bits());
      b.host.issue(s);
    }
    wait_quiet(b, 20000, "the stores that make the line dirty");

    // A checked read of an invalid granule waits on the slow fill
    int lat = 1500;
    b.tagmem.lat_min = b.tagmem.lat_max = lat;
    uint64_t chunk_r = 8 + b.rng.below(24);
    uint8_t g = uint8_t(b.rng.below(4));
    uint64_t line_r = prot_line(b, line_t, chunk_r);
    Req r = make_req(REQ_RD_SHARED, line_r, TAGOP_CHECK, uint8_t(1 << g));
    r.ptag = b.tagref.tag(line_r, g);
    b.host.issue(r);
    uint64_t fill_addr = b.tagref.tline_addr(line_r);
    auto fill_waiting = [&] {
      for (auto& read : b.tagmem.reads_out)
        if (read.addr == fill_addr) return true;
      return false;
    };
    if (!b.run_until(fill_waiting, 2000, "the fill of the checked read")) return;
    uint64_t fill_due = b.now + uint64_t(lat);

    // Stores to every granule of the line, the read's own granule included
    for (uint64_t chunk = 0; chunk < 32; ++chunk) {
      Req s = make_req(REQ_WR_TAGS, prot_line(b, line_t, chunk), TAGOP_STORE);
      s.atag = uint16_t(b.rng.bits());
      b.host.issue(s);
    }

    // Set pressure: stores to ten other tag lines of the set, then a flush-and-invalidate of the whole range
    for (int j = 0; j < 10; ++j) {
      uint64_t other = line_t + 128 * uint64_t(1 + j);
      if (other >= tlines) other = set + 128 * uint64_t(j % 4 + 8);
      Req s = make_req(REQ_WR_TAGS, prot_line(b, other, b.rng.below(32)), TAGOP_STORE, uint8_t(1 + b.rng.below(15)));
      s.atag = uint16_t(b.rng.bits());
      b.host.issue(s);
    }
    b.run(200);
    reg_write(b, HOME, REG_TAG_RANGE_BASE, uint32_t(b.tagref.cfg.base >> 16));
    reg_write(b, HOME, REG_TAG_RANGE_LIMIT, uint32_t((b.tagref.cfg.base + (4ull << 20)) >> 16));
    reg_write(b, HOME, REG_TAG_RANGE_CMD, ROP_FLUSH_INVALIDATE);

    // Another store to the read's granule, then a fetch of its line
    Req again = make_req(REQ_WR_TAGS, line_r, TAGOP_STORE, uint8_t(1 << g));
    again.atag = uint16_t(b.rng.bits());
    b.host.issue(again);
    b.host.issue(make_req(REQ_RD_CUR, line_r, TAGOP_FETCH));
    b.say("round %d: stores, set pressure and a flush-and-invalidate sent by cycle %llu, the fill is due at %llu", round,
          (unsigned long long)b.now, (unsigned long long)fill_due);
    if (b.now >= fill_due) b.fail("round %d sent its stores after the fill was due, so none met the waiting fill", round);
    tb.wait_range(nullptr, 60000);
    wait_quiet(b, 60000, "the read, the stores and the range operation");

    // Every line of the tag line and of the set fetched back with a fast tag memory
    b.tagmem.lat_min = b.tagmem.lat_max = 40;
    for (uint64_t chunk = 0; chunk < 32; ++chunk) b.host.issue(make_req(REQ_RD_CUR, prot_line(b, line_t, chunk), TAGOP_FETCH));
    for (int j = 0; j < 10; ++j) {
      uint64_t other = line_t + 128 * uint64_t(1 + j);
      if (other >= tlines) other = set + 128 * uint64_t(j % 4 + 8);
      for (uint64_t chunk = 0; chunk < 32; chunk += 5) b.host.issue(make_req(REQ_RD_CUR, prot_line(b, other, chunk), TAGOP_FETCH));
    }
    wait_quiet(b, 40000, "the fetches after the fill");
  }
  tb.finish();
}

// A range flush or invalidate is done only after every write-back of a line in its range has its response, also
// one started by a lookup that was already in the tag path when the command was written
inline void test_tag_range_writebacks(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true, 256)) return;
  set_backpressure(b, 1.0);
  const TagCfg& c = b.tagref.cfg;
  uint64_t r_base = c.base, r_limit = c.base + (4ull << 20);
  uint64_t carve_low = b.tagref.tline_addr(r_base >> 6), carve_high = b.tagref.tline_addr((r_limit >> 6) - 1) + 64;
  auto in_range = [&](uint64_t addr) { return addr >= carve_low && addr < carve_high; };

  // Tag-line writes of the range, with the cycle each was taken
  std::vector<std::pair<uint64_t, uint64_t>> writes;
  HookReset<decltype(b.tagmem.on_request)> clear_hook{b.tagmem.on_request};
  b.tagmem.on_request = [&](uint64_t addr, bool write, uint64_t now) {
    if (write && in_range(addr)) writes.push_back({now, addr});
  };

  // Time the trip of a store from the host to its eviction's write-back, then sweep the command around it
  int exercised = 0;
  int64_t trip = -1;
  for (int round = 0; round < 12; ++round) {
    uint32_t op = round % 3 == 0 ? ROP_INVALIDATE : round % 3 == 1 ? ROP_FLUSH : ROP_FLUSH_INVALIDATE;
    uint64_t set = b.rng.below(128);
    b.tagmem.lat_min = b.tagmem.lat_max = 40;
    tb.range_op(ROP_FLUSH_INVALIDATE, r_base, r_limit);
    b.tagref.flushed_range(r_base, r_limit);
    b.tagref.invalidated(r_base, r_limit);

    // Eight dirty, partly valid lines fill the set
    std::vector<uint64_t> stored;
    for (int k = 0; k < 8; ++k) {
      Req s = make_req(REQ_WR_TAGS, prot_line(b, set + 128 * uint64_t(k), b.rng.below(32)), TAGOP_STORE,
                       uint8_t(1 << b.rng.below(4)));
      s.atag = uint16_t(b.rng.bits());
      stored.push_back(s.laddr);
      b.host.issue(s);
    }
    wait_quiet(b, 20000, "the stores that fill the set");

    // A ninth line evicts one of them, whose write-back needs a slow fill first
    b.tagmem.lat_min = b.tagmem.lat_max = 150;
    Req s = make_req(REQ_WR_TAGS, prot_line(b, set + 128 * 8, b.rng.below(32)), TAGOP_STORE, 0x1);
    s.atag = uint16_t(b.rng.bits());
    stored.push_back(s.laddr);
    writes.clear();
    b.host.issue(s);
    int id = b.host.req.queue.back().msg.id;
    b.take_cycle.erase({Bench::CH_REQ, id});
    if (!b.run_until([&] { return b.take_cycle.count({Bench::CH_REQ, id}) != 0; }, 2000, "the evicting store")) return;
    uint64_t taken = b.take_cycle[{Bench::CH_REQ, id}];
    if (trip < 0) {
      wait_quiet(b, 20000, "the timing store");
      b.run(400);
      if (writes.empty()) {
        b.fail("the ninth line of a full set evicted no dirty line");
        return;
      }
      trip = int64_t(writes.front().first - taken);
      b.say("an evicting store's write-back reaches the tag-line port %lld cycles after rq_req took it", (long long)trip);
      continue;
    }

    // Write the command between the store's arrival at the home and its write-back
    int64_t aim = int64_t(taken) + 30 + (trip - 30) * int64_t(round % 6) / 5;
    reg_write(b, HOME, REG_TAG_RANGE_BASE, uint32_t(r_base >> 16));
    reg_write(b, HOME, REG_TAG_RANGE_LIMIT, uint32_t(r_limit >> 16));
    if (int64_t(b.now) < aim) b.run(uint64_t(aim - int64_t(b.now)));
    uint64_t command = b.now;
    reg_write(b, HOME, REG_TAG_RANGE_CMD, op);

    // At done, no write-back of the range may still wait for its response, and none may follow
    tb.wait_range();
    uint64_t done_at = b.now;
    int waiting = 0;
    for (auto& entry : b.tagmem.unanswered)
      if (in_range(entry.first)) waiting += entry.second;
    size_t before_done = writes.size();
    wait_quiet(b, 20000, "the evicting store");
    b.run(1000);
    int after = int(writes.size() - before_done);
    int since_command = 0;
    for (auto& w : writes)
      if (w.first >= command) ++since_command;
    b.say("round %d: %s written at %llu, done seen at %llu, %d range writes taken since the command, %d waiting at "
          "done, %d after it", round, op == ROP_FLUSH ? "flush" : op == ROP_INVALIDATE ? "invalidate" : "flush-invalidate",
          (unsigned long long)command, (unsigned long long)done_at, since_command, waiting, after);
    if (waiting || after)
      b.fail("round %d: the range operation reported done with %d write-backs of its range waiting for their "
             "responses and %d taken after done", round, waiting, after);
    if (op == ROP_INVALIDATE && since_command > 0) ++exercised;

    // Bring the reference up to date; an invalidate may or may not have met the evicted line's write-back
    if (op == ROP_INVALIDATE) {
      b.tagref.invalidated_either(r_base, r_limit);
    } else {
      b.tagref.flushed_range(r_base, r_limit);
      if (op == ROP_FLUSH_INVALIDATE) b.tagref.invalidated(r_base, r_limit);
    }
    b.tagmem.lat_min = b.tagmem.lat_max = 40;
    for (uint64_t l : stored) b.host.issue(make_req(REQ_RD_CUR, l, TAGOP_FETCH));
    wait_quiet(b, 20000, "the fetches of the set");
  }
  b.say("%d invalidates met an eviction's write-back of their range after the command", exercised);
  if (exercised == 0) b.fail("no invalidate met an eviction's write-back started before it, so the case was not run");
  tb.finish();
}

// One DRAM queue behind the memory-controller port and the tag-line port. Answers leave in arrival order, one at a
// time, and an answer is shown only after the one before it has been taken, so a read-data line stalled at mc_rdat
// would hold back every tag-line answer behind it.
class SharedDram : public BenchUnit {
 public:
  enum Kind { MC, TL_READ, TL_WRITE };
  struct Entry {
    Kind kind;
    uint64_t due;
    McModel::Pending item;
  };
  Bench& b;
  std::deque<Entry> queue;
  uint64_t answered = 0, longest = 0;
  int limit = 4000;

  explicit SharedDram(Bench& bench) : b(bench) {
    b.mc.hold_completions = true;
    reads_seen_ = b.tagmem.reads;
    writes_seen_ = b.tagmem.writes;
    b.units.push_back(this);
  }
  ~SharedDram() override {
    b.mc.hold_completions = false;
    b.units.erase(std::find(b.units.begin(), b.units.end(), this));
  }

  void drive(DieIo io[2], uint64_t now) override {
    if (showing_) {
      bool taken = shown_ == MC ? !b.mc.rdat.busy() && !b.mc.cmp.busy() : answered_tl() > left_;
      if (!taken) {
        if (now - shown_at_ == uint64_t(limit))
          b.fail("DRAM queue: the %s at its head has waited %d cycles to be taken, %zu answers behind it, "
                 "mc_rdat_ready %d, mc_cmp_ready %d", shown_ == MC ? "memory-controller answer" : "tag-line answer",
                 limit, queue.size(), io[HOME].mc_rdat.ready, io[HOME].mc_cmp.ready);
        return;
      }
      showing_ = false;
      ++answered;
      longest = std::max(longest, now - shown_at_);
    }
    if (queue.empty() || queue.front().due > now) return;
    Entry e = queue.front();
    queue.pop_front();
    showing_ = true;
    shown_ = e.kind;
    shown_at_ = now;
    if (e.kind == MC) {
      if (e.item.is_data) b.mc.rdat.push(e.item.dat, e.item.token);
      else b.mc.cmp.push(e.item.rsp, e.item.token);
    } else {
      left_ = answered_tl();
      (e.kind == TL_READ ? b.tagmem.reads_out.front().due : b.tagmem.writes_out.front().due) = now;
    }
  }

  // Queue what the two ports took this cycle, tag-line requests first. The tag-line memory's own answer times are
  // replaced, because it never answers before the queue shows an answer.
  void sample(DieIo io[2], uint64_t now) override {
    (void)io;
    auto due = [&] { return now + uint64_t(b.tagmem.lat_min) + b.rng.below(uint64_t(b.tagmem.lat_max - b.tagmem.lat_min + 1)); };
    for (; reads_seen_ < b.tagmem.reads; ++reads_seen_) {
      b.tagmem.reads_out[b.tagmem.reads_out.size() - size_t(b.tagmem.reads - reads_seen_)].due = UINT64_MAX;
      queue.push_back({TL_READ, due(), {}});
    }
    for (; writes_seen_ < b.tagmem.writes; ++writes_seen_) {
      b.tagmem.writes_out[b.tagmem.writes_out.size() - size_t(b.tagmem.writes - writes_seen_)].due = UINT64_MAX;
      queue.push_back({TL_WRITE, due(), {}});
    }
    for (auto& item : b.mc.pending) queue.push_back({MC, item.due, item});
    b.mc.pending.clear();
  }

  bool idle() const override { return queue.empty() && !showing_; }

 private:
  bool showing_ = false;
  Kind shown_ = MC;
  uint64_t left_ = 0;

  // Tag-line answers taken so far
  uint64_t answered_tl() const {
    return b.tagmem.reads + b.tagmem.writes - b.tagmem.reads_out.size() - b.tagmem.writes_out.size();
  }
  uint64_t shown_at_ = 0, reads_seen_ = 0, writes_seen_ = 0;
};

// Checked reads, writes and tag stores in sync and then async mode, with one DRAM queue behind both ports
inline void test_tag_shared_dram(Bench& b, const TestOptions& o) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.mc.lat_min = 20;
  b.mc.lat_max = 60;
  b.tagmem.lat_min = 30;
  b.tagmem.lat_max = 80;
  SharedDram dram(b);
  TagTraffic t;
  t.lines = tb.lines(48, 12, 8);
  t.rate = 0.9;
  t.bad_rate = 0;
  for (int mode = 0; mode < 2; ++mode) {
    if (mode == 1) {
      wait_quiet(b, 40000, "the sync-mode traffic");
      tb.set_mode(false);
      b.say("async mode");
    }
    run_tagged(b, tb, t, uint64_t(15000 * o.scale));
  }
  wait_quiet(b, 40000, "the traffic through the shared DRAM queue");
  b.say("shared DRAM queue: %llu answers, the longest wait at its head %llu cycles", (unsigned long long)dram.answered,
        (unsigned long long)dram.longest);
  tb.finish();
}

// 1 MB of 16-byte tag stores, then a flush of the range
inline bool test_tag_flush_target(Bench& b, const TestOptions& o, double& per_granule, uint64_t& reads) {
  TagBench tb(b);
  if (!tag_start(b, tb, o, true)) return false;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.tagmem.lat_min = b.tagmem.lat_max = 40;
  uint64_t start_line = b.tagref.cfg.base >> 6;
  uint64_t tline0 = 32 * (2 + b.rng.below(4));
  uint64_t first = start_line + tline0 * 32;
  uint64_t stores = 65536, issued = 0;
  uint64_t start = b.now;
  while (issued < stores && b.errors <= b.max_errors) {
    while (b.host.req.queue.size() < 4 && b.host.free_ids() > 0 && issued < stores) {
      Req s = make_req(REQ_WR_TAGS, first + issued / 4, TAGOP_STORE, uint8_t(1 << (issued % 4)));
      s.atag = uint16_t(b.rng.bits());
      b.host.issue(s);
      ++issued;
    }
    b.step();
    if (issued % 8192 == 0) b.say("%llu tag stores issued", (unsigned long long)issued);
    if (b.now - start > 2000000) {
      b.fail("tag-store stream stalled");
      return false;
    }
  }
  wait_quiet(b, 40000, "the tag stores");
  b.say("65,536 tag stores in %llu cycles", (unsigned long long)(b.now - start));
  uint64_t range_base = b.tagref.cfg.base + (tline0 << 11);
  uint64_t range_limit = range_base + (1ull << 20);
  tb.range_op(ROP_FLUSH, range_base, range_limit);
  b.tagref.flushed_range(range_base, range_limit);
  tb.compare_carve();
  uint32_t tl_read = 0, tl_write = 0;
  reg_read(b, HOME, REG_CNT_TL_READ, tl_read);
  reg_read(b, HOME, REG_CNT_TL_WRITE, tl_write);
  reads = b.tagmem.reads - tb.marks.tl_reads;
  uint64_t writes = b.tagmem.writes - tb.marks.tl_writes;
  b.say("tag-line reads %llu (CNT_TL_READ %u), writes %llu (CNT_TL_WRITE %u) for 65,536 granules",
        (unsigned long long)reads, tl_read, (unsigned long long)writes, tl_write);
  if (tl_read != reads || tl_write != writes) b.fail("tag-line counters disagree with the memory");
  per_granule = double(writes) / 65536.0;
  b.drain();
  return true;
}

// Reads home to host, every read a check in sync mode. mc_rdat_ready must stay high throughout.
inline Figures test_tag_checked_throughput(Bench& b, const TestOptions& o, int mc_latency = 20) {
  Figures fig;
  TagBench tb(b);

  // Every line's four granules share one tag, so a full check can pass
  auto uniform = [](uint64_t addr) {
    TagLine line{};
    for (int n = 0; n < 128; ++n) set_nibble(line, n, uint8_t(mix64((addr >> 6) * 32 + uint64_t(n / 4)) & 0xf));
    return line;
  };
  b.tagmem.initial = uniform;
  b.tagref.initial = uniform;
  if (!tag_start(b, tb, o, true, 256)) return fig;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.mc.lat_min = b.mc.lat_max = mc_latency;
  b.tagmem.lat_min = b.tagmem.lat_max = 40;
  uint64_t next_line = (b.tagref.cfg.base >> 6) + 0x1000;
  auto feed = [&] {
    while (b.host.req.queue.size() < 4 && b.host.free_ids() > 0) {
      Req r = make_req(REQ_RD_SHARED, next_line, TAGOP_CHECK);
      r.ptag = b.tagref.tag(next_line, 0);
      ++next_line;
      b.host.issue(r);
    }
  };
  uint64_t warm = 3000, window = uint64_t(40000 * std::max(0.25, o.scale));
  for (uint64_t i = 0; i < warm; ++i) {
    feed();
    b.step();
  }
  uint64_t start_lines = b.taken_rdat_lanes, stalls = 0;
  for (uint64_t i = 0; i < window && b.errors <= b.max_errors; ++i) {
    feed();
    b.step();
    if (!b.io[HOME].mc_rdat.ready && stalls++ == 0) b.fail("mc_rdat_ready low at the home in mid-traffic");
    if (i % 4000 == 3999)
      b.say("checked throughput so far: %.3f lines per flit",
            double(b.taken_rdat_lanes - start_lines) * 2.0 / double(i + 1));
  }
  fig.lines_per_flit = double(b.taken_rdat_lanes - start_lines) * 2.0 / double(window);
  b.say("checked throughput: %.3f lines per flit at the host port with %d cycles of memory latency, mc_rdat_ready low "
        "in %llu cycles", fig.lines_per_flit, mc_latency, (unsigned long long)stalls);
  tb.finish(true);
  return fig;
}

}  // namespace qd

namespace qd {

struct TagResult {
  int missed = 0;
  std::string note;
};

inline const std::vector<std::string>& tag_test_names() {
  static const std::vector<std::string> names = {
      "tag_directed", "tag_random_sync", "tag_random_async", "tag_random_evict", "tag_partial_store_fill_victim",
      "tag_sync_mismatch_read_behind", "tag_held_write_mc_stall", "tag_plain_write_behind_check", "tag_tracker_full",
      "tag_mshrs_busy", "tag_range_ops", "tag_reset_home", "tag_link_reset_stores", "tag_fault_overflow",
      "tag_first_cycle", "tag_fetch_then_store", "tag_ecc_single", "tag_ecc_double", "targets_tag_flush",
      "targets_tag_checked_throughput", "tag_shared_dram", "tag_fill_held_line", "tag_checked_slow_memory",
      "tag_damaged_store", "tag_damaged_flush", "tag_ecc_meta", "tag_range_writebacks"};
  return names;
}

inline bool is_tag_test(const std::string& name) {
  const auto& names = tag_test_names();
  return std::find(names.begin(), names.end(), name) != names.end();
}

// Run one tag test by name; a target's miss counts as an error
inline TagResult tag_test(const std::string& name, Bench& b, const TestOptions& o) {
  TagResult r;
  char text[200];
  if (name == "tag_directed") test_tag_directed(b, o);
  else if (name == "tag_random_sync") test_tag_random(b, o, true);
  else if (name == "tag_random_async") test_tag_random(b, o, false);
  else if (name == "tag_random_evict") test_tag_random_evict(b, o);
  else if (name == "tag_partial_store_fill_victim") test_tag_partial_store_fill_victim(b, o);
  else if (name == "tag_sync_mismatch_read_behind") test_tag_sync_mismatch_read_behind(b, o);
  else if (name == "tag_held_write_mc_stall") test_tag_held_write_mc_stall(b, o);
  else if (name == "tag_plain_write_behind_check") test_tag_plain_write_behind_check(b, o);
  else if (name == "tag_tracker_full") test_tag_tracker_full(b, o);
  else if (name == "tag_mshrs_busy") test_tag_mshrs_busy(b, o);
  else if (name == "tag_range_ops") test_tag_range_ops(b, o);
  else if (name == "tag_reset_home") test_tag_reset_home(b, o);
  else if (name == "tag_link_reset_stores") test_tag_link_reset_stores(b, o);
  else if (name == "tag_fault_overflow") test_tag_fault_overflow(b, o);
  else if (name == "tag_first_cycle") test_tag_first_cycle(b, o);
  else if (name == "tag_fetch_then_store") test_tag_fetch_then_store(b, o);
  else if (name == "tag_ecc_single") test_tag_ecc(b, o, false);
  else if (name == "tag_ecc_double") test_tag_ecc(b, o, true);
  else if (name == "tag_shared_dram") test_tag_shared_dram(b, o);
  else if (name == "tag_fill_held_line") test_tag_fill_held_line(b, o);
  else if (name == "tag_damaged_store") test_tag_damaged_store(b, o);
  else if (name == "tag_damaged_flush") test_tag_damaged_flush(b, o);
  else if (name == "tag_ecc_meta") test_tag_ecc_meta(b, o);
  else if (name == "tag_range_writebacks") test_tag_range_writebacks(b, o);
  else if (name == "tag_checked_slow_memory") {
    // The specification's read-data buffer covers 170 cycles of memory latency at the full read rate. The host's
    // 256 outstanding reads cover less at this latency, so the figure is reported, not held to 2.85.
    Figures fig = test_tag_checked_throughput(b, o, 170);
    snprintf(text, sizeof text, "FIGURE checked throughput at 170 cycles of memory latency: %.3f lines per flit",
             fig.lines_per_flit);
    r.note = text;
  }
  else if (name == "targets_tag_flush") {
    double per = 1.0;
    uint64_t reads = 1;
    bool ran = test_tag_flush_target(b, o, per, reads);
    snprintf(text, sizeof text,
             "TARGET tag coalescing: %llu tag-line reads (none allowed), %.4f tag-line writes per granule (at most %.4f)",
             (unsigned long long)reads, per, 1.0 / 128);
    r.note = text;
    if (!ran || reads != 0 || per > 1.0 / 128) ++r.missed;
  } else if (name == "targets_tag_checked_throughput") {
    Figures fig = test_tag_checked_throughput(b, o);
    snprintf(text, sizeof text, "TARGET checked throughput: %.3f lines per flit, every read checked (at least 2.85)",
             fig.lines_per_flit);
    r.note = text;
    if (fig.lines_per_flit < 2.85) ++r.missed;
  }
  return r;
}

}  // namespace qd
