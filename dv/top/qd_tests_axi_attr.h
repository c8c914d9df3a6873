// AXI attribute, device, FIXED, non-modifiable and exclusive tests

#pragma once

#include "qd_tests_axi.h"

namespace qd {

// Far manager transactions of directed bursts, seen at the memory of the other die
struct FarLog {
  AxiMemory& memory;
  size_t aw = 0, ar = 0, w = 0;

  explicit FarLog(AxiMemory& far) : memory(far) {
    memory.keep_seen = true;
    mark();
  }
  void mark() {
    aw = memory.seen_aw.size();
    ar = memory.seen_ar.size();
    w = memory.seen_wdata.size();
  }
  std::vector<Burst> bursts(bool write) const {
    const std::vector<Burst>& seen = write ? memory.seen_aw : memory.seen_ar;
    return std::vector<Burst>(seen.begin() + long(write ? aw : ar), seen.end());
  }
};

// Run one burst alone and return the far transactions it made
inline std::vector<Burst> axi_far(Bench& b, AxiUnit& axi, int die, const AxiTxn& t, AxiTxn* prepared = nullptr) {
  FarLog log(axi.memory[1 - die]);
  if (!axi.issue(die, t)) {
    b.fail("directed transaction %s conflicts with one outstanding", str(t.burst).c_str());
    return {};
  }
  AxiManager& m = axi.manager[die];
  if (prepared) *prepared = t.write ? m.aw_queue.back() : m.ar_queue.back();
  b.run_until([&] { return m.idle() && axi.memory[1 - die].idle(); }, 20000, "a directed AXI transaction");
  return log.bursts(t.write);
}

// Compare the far transactions of a burst with the ones a test expects, field by field
inline void expect_far(Bench& b, const char* what, const std::vector<Burst>& seen, const std::vector<Burst>& want) {
  bool same = seen.size() == want.size();
  for (size_t i = 0; same && i < seen.size(); ++i) same = same_burst(seen[i], want[i]);
  if (same) {
    b.say("%s: %zu far transaction%s as expected, the first %s", what, seen.size(), seen.size() == 1 ? "" : "s",
          seen.empty() ? "none" : str(seen[0]).c_str());
    return;
  }
  b.fail("%s: the far manager issued %zu transactions, the test expects %zu", what, seen.size(), want.size());
  for (size_t i = 0; i < std::max(seen.size(), want.size()); ++i)
    b.say("  %zu: seen %s, expected %s", i, i < seen.size() ? str(seen[i]).c_str() : "none",
          i < want.size() ? str(want[i]).c_str() : "none");
}

inline Burst with_beats(Burst bu, uint64_t addr, int beats) {
  bu.addr = addr;
  bu.len = uint8_t(beats - 1);
  return bu;
}

// Every attribute value on FIXED, INCR and WRAP bursts of several sizes, written and read both ways
inline void test_axi_attributes(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  int checked = 0;
  for (int d = 0; d < 2; ++d) {
    uint64_t page = AXI_WINDOW[1 - d] + 0x300000;
    for (uint8_t type : {BURST_FIXED, BURST_INCR, BURST_WRAP}) {
      b.say("%s to %s: %s bursts with every AxCACHE, AxPROT, AxQOS and AxREGION value", die_name(d), die_name(1 - d),
            type == BURST_FIXED ? "FIXED" : type == BURST_INCR ? "INCR" : "WRAP");
      for (int i = 0; i < 16; ++i) {
        Burst bu = random_burst(b.rng, page, 1, false);
        if (bu.burst != type) {
          bu.burst = type;
          if (type == BURST_WRAP) {
            static const uint8_t lens[4] = {1, 3, 7, 15};
            bu.len = lens[b.rng.below(4)];
            bu.addr &= ~((1ull << bu.size) - 1);
          } else if (type == BURST_INCR) {
            bu.addr &= ~0xfffull;
            bu.addr += b.rng.below(64) * 8;
          }
        }
        bu.id = uint8_t(i * 4 + type);
        bu.cache = uint8_t(i);
        bu.prot = uint8_t(i & 7);
        bu.qos = uint8_t(15 - i);
        bu.region = uint8_t((i * 7) & 15);
        if (!unsupported(bu).empty()) {
          b.fail("test built an unsupported burst %s: %s", str(bu).c_str(), unsupported(bu).c_str());
          continue;
        }
        for (bool write : {true, false}) {
          AxiTxn prepared;
          std::vector<Burst> seen = axi_far(b, axi, d, make_txn(b.rng, write, bu), &prepared);
          bool ok = seen.size() == prepared.requests.size();
          for (const Burst& f : seen)
            ok = ok && f.cache == bu.cache && f.prot == bu.prot && f.qos == bu.qos && f.region == bu.region &&
                 f.lock == 0 && f.size == bu.size && f.id == bu.id;
          if (!ok)
            b.fail("%s %s made %zu far transactions, %zu expected, not all with its size and attributes",
                   write ? "write" : "read", str(bu).c_str(), seen.size(), prepared.requests.size());
          ++checked;
        }
        page += 4096;
      }
    }
  }
  b.say("%d bursts checked at the far manager port", checked);
  axi_summary(b, axi, nullptr);
  b.drain();
}

// Narrow single transfers and FIXED bursts to a device register, which the far manager must issue as they were asked
inline void test_axi_device(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  for (int d = 0; d < 2; ++d) {
    int far = 1 - d;
    uint64_t device = AXI_WINDOW[far] + 0x400000 + uint64_t(d) * 0x10000;
    axi.counter_page(far, device);
    Burst reg{uint8_t(8 + d), device, 0, 0, BURST_INCR, 0, 0x0, 0x1, 0, 0};

    b.say("%s to %s: 1-, 2- and 4-byte reads and writes of a device register", die_name(d), die_name(far));
    for (uint8_t size : {0, 1, 2}) {
      uint64_t addr = device + 0x40 + 0x10 * size + (size == 0 ? 3 : size == 1 ? 6 : 4);
      Burst bu = reg;
      bu.addr = addr;
      bu.size = size;
      for (bool write : {true, false}) {
        char what[120];
        snprintf(what, sizeof what, "%d-byte %s at 0x%llx", 1 << size, write ? "write" : "read",
                 (unsigned long long)addr);
        expect_far(b, what, axi_far(b, axi, d, make_txn(b.rng, write, bu, 0)), {bu});
      }

      // A second read sees the register count up once, so the first read touched its bytes once
      axi_far(b, axi, d, make_txn(b.rng, false, bu));
    }

    b.say("%s to %s: FIXED bursts of 16 beats to one register", die_name(d), die_name(far));
    for (uint8_t size : {2, 5}) {
      Burst bu = reg;
      bu.addr = device + 0x800;
      bu.burst = BURST_FIXED;
      bu.size = size;
      bu.len = 15;
      int per = 64 >> size;
      std::vector<Burst> want;
      for (int first = 0; first < 16; first += per) want.push_back(with_beats(bu, bu.addr, std::min(per, 16 - first)));

      // Every beat's data reaches the far port in order
      AxiTxn t = make_txn(b.rng, true, bu, 0);
      FarLog log(axi.memory[far]);
      char what[120];
      snprintf(what, sizeof what, "FIXED write of 16 %d-byte beats", 1 << size);
      expect_far(b, what, axi_far(b, axi, d, t), want);
      int lost = 0;
      for (int beat = 0; beat < 16; ++beat) {
        size_t at = log.w + size_t(beat);
        uint32_t lanes = beat_lanes(bu, beat);
        bool ok = at < axi.memory[far].seen_wdata.size() && axi.memory[far].seen_wstrb[at] == lanes;
        for (int i = 0; ok && i < AXI_BYTES; ++i)
          ok = !(lanes >> i & 1) || axi.memory[far].seen_wdata[at][size_t(i)] == t.data[size_t(beat)][size_t(i)];
        if (!ok) ++lost;
      }
      if (lost) b.fail("%s: %d of 16 beats did not reach the far port with their data and strobes", what, lost);
      else b.say("%s: all 16 beats reached the far port with their data and strobes", what);

      // The register counts up at every beat read, so each of the 16 R beats carries its own value
      uint64_t before = axi.memory[far].r_beats;
      snprintf(what, sizeof what, "FIXED read of 16 %d-byte beats", 1 << size);
      expect_far(b, what, axi_far(b, axi, d, make_txn(b.rng, false, bu)), want);
      if (axi.memory[far].r_beats - before != 16)
        b.fail("%s: the far memory gave %llu R beats", what, (unsigned long long)(axi.memory[far].r_beats - before));
    }
  }
  axi_summary(b, axi, nullptr);
  b.drain();
}

// Non-modifiable bursts split only at line boundaries, with the original size and no extra beats
inline void test_axi_non_modifiable(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  for (int d = 0; d < 2; ++d) {
    int far = 1 - d;
    uint64_t page = AXI_WINDOW[far] + 0x500000;
    for (uint8_t cache : {0x0, 0x1}) {
      b.say("%s to %s: non-modifiable bursts with AxCACHE 0x%x", die_name(d), die_name(far), cache);
      for (bool write : {true, false}) {
        // INCR of four 4-byte beats, two on each side of a line boundary
        Burst bu{uint8_t(16 + cache), page + 0x40 - 8, 3, 2, BURST_INCR, 0, cache, 0x2, 4, 2};
        expect_far(b, write ? "INCR write across a line" : "INCR read across a line",
                   axi_far(b, axi, d, make_txn(b.rng, write, bu)),
                   {with_beats(bu, bu.addr, 2), with_beats(bu, page + 0x40, 2)});

        // Unaligned INCR of 8-byte beats over three lines
        bu = Burst{uint8_t(18 + cache), page + 0x100 + 0x3b, 16, 3, BURST_INCR, 0, cache, 0x0, 9, 5};
        expect_far(b, write ? "unaligned INCR write over three lines" : "unaligned INCR read over three lines",
                   axi_far(b, axi, d, make_txn(b.rng, write, bu)),
                   {with_beats(bu, bu.addr, 1), with_beats(bu, page + 0x140, 8), with_beats(bu, page + 0x180, 8)});

        // WRAP inside one line goes as it was asked
        bu = Burst{uint8_t(20 + cache), page + 0x200 + 0x18, 15, 2, BURST_WRAP, 0, cache, 0x5, 1, 7};
        expect_far(b, write ? "WRAP write inside a line" : "WRAP read inside a line",
                   axi_far(b, axi, d, make_txn(b.rng, write, bu)), {bu});

        // WRAP of four 32-byte beats from the middle of a line visits that line twice
        bu = Burst{uint8_t(22 + cache), page + 0x300 + 0x20, 3, 5, BURST_WRAP, 0, cache, 0x3, 12, 11};
        Burst part = bu;
        part.burst = BURST_INCR;
        expect_far(b, write ? "WRAP write over two lines" : "WRAP read over two lines",
                   axi_far(b, axi, d, make_txn(b.rng, write, bu)),
                   {with_beats(part, bu.addr, 1), with_beats(part, page + 0x340, 2), with_beats(part, page + 0x300, 1)});
      }
      page += 4096;
    }
  }
  axi_summary(b, axi, nullptr);
  b.drain();
}

// Exclusive pairs that succeed, one that the far monitor fails, and exclusive bursts larger than a line
inline void test_axi_exclusive(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  for (int d = 0; d < 2; ++d) {
    int far = 1 - d;
    uint64_t page = AXI_WINDOW[far] + 0x600000;
    auto run = [&](bool write, const Burst& bu, uint8_t want, const char* what) {
      AxiTxn prepared;
      std::vector<Burst> seen = axi_far(b, axi, d, make_txn(b.rng, write, bu, 0), &prepared);
      b.say("%s: %s, answered by the reference %u, %zu far transactions", what, str(bu).c_str(), prepared.resp,
            seen.size());
      if (prepared.resp != want)
        b.fail("%s: the reference answers %u where the test is built for %u", what, prepared.resp, want);
      return seen;
    };

    b.say("%s to %s: exclusive pairs that succeed", die_name(d), die_name(far));
    struct Pair {
      Burst burst;
      const char* what;
    };
    const Pair pairs[] = {
        {Burst{1, page + 0x40, 0, 3, BURST_INCR, 1, 0x3, 0x0, 0, 0}, "one 8-byte beat"},
        {Burst{2, page + 0x80, 3, 4, BURST_INCR, 1, 0x2, 0x1, 3, 1}, "four 16-byte beats filling a line"},
        {Burst{3, page + 0xc8, 3, 1, BURST_WRAP, 1, 0x0, 0x2, 8, 2}, "WRAP of four 2-byte beats"},
        {Burst{4, page + 0x104, 7, 2, BURST_FIXED, 1, 0x0, 0x0, 0, 0}, "FIXED of eight 4-byte beats"},
    };
    for (const Pair& p : pairs) {
      std::vector<Burst> seen = run(false, p.burst, RESP_EXOKAY, p.what);
      expect_far(b, "exclusive read", seen, {p.burst});
      seen = run(true, p.burst, RESP_EXOKAY, p.what);
      expect_far(b, "exclusive write", seen, {p.burst});
      Burst plain = p.burst;
      plain.lock = 0;
      run(false, plain, RESP_OKAY, "read back");
    }

    b.say("%s to %s: an exclusive pair that the far monitor fails", die_name(d), die_name(far));
    Burst lost{5, page + 0x200, 1, 3, BURST_INCR, 1, 0x3, 0x0, 0, 0};
    run(false, lost, RESP_EXOKAY, "exclusive read");
    axi.fail_exclusive(far, 0, 1);
    uint64_t performed = axi.memory[far].exokay_writes;
    run(true, lost, RESP_OKAY, "exclusive write failed at the far monitor");
    if (axi.memory[far].exokay_writes != performed) b.fail("the far memory performed the failed exclusive write");
    Burst plain = lost;
    plain.lock = 0;
    run(false, plain, RESP_OKAY, "read back after the failed exclusive write");

    b.say("%s to %s: an exclusive pair broken by a write of another ID", die_name(d), die_name(far));
    run(false, lost, RESP_EXOKAY, "exclusive read");
    Burst other{6, page + 0x208, 0, 3, BURST_INCR, 0, 0x3, 0x0, 0, 0};
    run(true, other, RESP_OKAY, "plain write of another ID");
    run(true, lost, RESP_OKAY, "exclusive write after it");
    run(false, plain, RESP_OKAY, "read back");

    b.say("%s to %s: exclusive bursts larger than a line answered OKAY", die_name(d), die_name(far));
    Burst big{7, page + 0x3e0, 3, 4, BURST_INCR, 1, 0x3, 0x0, 0, 0};
    run(false, big, RESP_OKAY, "exclusive read over two lines");
    std::vector<Burst> seen = run(true, big, RESP_OKAY, "exclusive write over two lines");
    expect_far(b, "exclusive write over two lines", seen, {});
    Burst fixed{8, page + 0x500, 15, 3, BURST_FIXED, 1, 0x0, 0x0, 0, 0};
    run(false, fixed, RESP_OKAY, "exclusive FIXED read of 128 bytes");
    seen = run(true, fixed, RESP_OKAY, "exclusive FIXED write of 128 bytes");
    expect_far(b, "exclusive FIXED write of 128 bytes", seen, {});
    big.lock = fixed.lock = 0;
    run(false, big, RESP_OKAY, "read back");
    run(false, fixed, RESP_OKAY, "read back");
  }
  for (int d = 0; d < 2; ++d)
    b.say("%s m_axi: %llu exclusive reads, %llu exclusive writes, %llu performed", die_name(d),
          (unsigned long long)axi.memory[d].exclusive_reads, (unsigned long long)axi.memory[d].exclusive_writes,
          (unsigned long long)axi.memory[d].exokay_writes);
  axi_summary(b, axi, nullptr);
  b.drain();
}

inline bool axi_attr_test_known(const std::string& name) {
  return name == "axi_attributes" || name == "axi_device" || name == "axi_non_modifiable" || name == "axi_exclusive";
}

inline void run_axi_attr_test(Bench& b, const TestOptions& o, const std::string& name) {
  if (name == "axi_attributes") test_axi_attributes(b, o);
  if (name == "axi_device") test_axi_device(b, o);
  if (name == "axi_non_modifiable") test_axi_non_modifiable(b, o);
  if (name == "axi_exclusive") test_axi_exclusive(b, o);
}

}  // namespace qd
