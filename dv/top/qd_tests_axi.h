// AXI4 and stream top-level tests

#pragma once

#include <memory>

#include "qd_axi.h"
#include "qd_stream.h"
#include "qd_tests_link.h"

namespace qd {

struct AxiOutcome {
  int missed = 0;
  std::string note;
};

// Address windows of the two memories, apart so that a stray address is seen
constexpr uint64_t AXI_WINDOW[2] = {0x0000123400000000ull, 0x0000567800000000ull};

// Strobes of one write beat inside its lanes
inline uint32_t random_strobe(Rng& rng, uint32_t lanes, int style) {
  if (style == 0) return lanes;
  if (style == 1) return lanes & uint32_t(rng.bits()) & uint32_t(rng.bits());
  if (style == 2) return 0;
  return lanes & uint32_t(rng.bits());
}

// A write or read burst with random payload, strobes chosen by style (0 full, 1 sparse, 2 empty, 3 mixed)
inline AxiTxn make_txn(Rng& rng, bool write, const Burst& burst, int style = 3) {
  AxiTxn t;
  t.write = write;
  t.burst = burst;
  if (write) {
    for (int beat = 0; beat < beat_count(burst); ++beat) {
      Beat data;
      for (auto& byte : data) byte = uint8_t(rng.bits());
      t.data.push_back(data);
      int pick = style == 3 ? int(rng.below(10)) : style;
      int beat_style = style == 3 ? (pick < 6 ? 0 : pick < 8 ? 1 : pick < 9 ? 3 : 2) : style;
      t.strb.push_back(random_strobe(rng, beat_lanes(burst, beat), beat_style));
    }
  }
  return t;
}

// A legal burst of random type, size, length and attributes in a window of pages, never exclusive
inline Burst random_burst(Rng& rng, uint64_t window, int pages, bool long_bursts = true) {
  Burst b;
  b.id = uint8_t(rng.below(64));
  b.cache = uint8_t(rng.below(16));
  b.prot = uint8_t(rng.below(8));
  b.qos = uint8_t(rng.below(16));
  b.region = uint8_t(rng.below(16));
  int type = int(rng.below(10));
  b.burst = type < 6 ? BURST_INCR : type < 8 ? BURST_WRAP : BURST_FIXED;
  b.size = rng.chance(0.6) ? 5 : uint8_t(rng.below(6));
  uint64_t bytes = 1ull << b.size;
  uint64_t page = window + rng.below(uint64_t(pages)) * 4096;
  if (b.burst == BURST_WRAP) {
    static const uint8_t lens[4] = {1, 3, 7, 15};
    b.len = lens[rng.below(4)];
    b.addr = page + (rng.below(4096) & ~(bytes - 1));
    return b;
  }
  if (b.burst == BURST_FIXED) {
    b.len = uint8_t(long_bursts && rng.chance(0.1) ? rng.below(256) : rng.below(16));
    b.addr = page + rng.below(4096 - bytes + 1);
    return b;
  }
  uint64_t max_beats = 4096 / bytes;
  uint64_t beats = long_bursts && rng.chance(0.3) ? 1 + rng.below(std::min<uint64_t>(256, max_beats))
                                                  : 1 + rng.below(std::min<uint64_t>(8, max_beats));
  uint64_t first = rng.below(max_beats - beats + 1) * bytes;
  b.len = uint8_t(beats - 1);
  b.addr = page + first + (rng.chance(0.3) ? rng.below(bytes) : 0);
  return b;
}

// An exclusive burst in the page of a random one: mostly inside one line, sometimes larger, of any type
inline Burst random_exclusive(Rng& rng, Burst b) {
  b.lock = 1;
  uint64_t page = b.addr & ~0xfffull;
  b.size = uint8_t(rng.below(6));
  uint64_t bytes = 1ull << b.size;
  int type = int(rng.below(3));
  b.burst = type == 0 ? BURST_FIXED : type == 1 ? BURST_INCR : BURST_WRAP;
  if (b.burst == BURST_WRAP) {
    static const uint8_t lens[4] = {1, 3, 7, 15};
    b.len = lens[rng.below(4)];
  } else {
    b.len = uint8_t(rng.chance(0.8) ? rng.below(uint64_t(64 / bytes)) : rng.below(16));
  }
  uint64_t total = bytes * (uint64_t(b.len) + 1);
  uint64_t span = b.burst == BURST_FIXED ? bytes : total;
  uint64_t align = 1;
  while (align < span) align <<= 1;
  if (rng.chance(0.8)) b.addr = page + rng.below(4096 / align) * align;
  else b.addr = page + (rng.below(4096 - span + 1) & ~(bytes - 1));
  return b;
}

// Random AXI and stream traffic from both dies, beside the coherent traffic
struct AxiTraffic {
  AxiUnit& axi;
  StreamUnit* stream = nullptr;
  double rate[2] = {0.3, 0.3};
  double stream_rate[2] = {0.05, 0.05};
  double write_share = 0.5;
  double unsupported_rate = 0.02;
  int pages = 64;
  size_t max_out = 96;
  bool long_bursts = true;
  bool on = true;
  uint64_t issued[2] = {0, 0}, packets[2] = {0, 0};
  int max_packet = 600;

  // Exclusive bursts, which only a run without link resets can predict. An exclusive read is followed by an
  // exclusive write of the same burst once the read is answered, unless another write gets there first. Only one
  // exclusive burst of an ID is in flight at a time, because the reference settles each one when it is issued and the
  // far port may see two of one ID in another order (a read crosses at AR, a write at its last W beat)
  double exclusive_rate = 0;
  std::deque<AxiTxn> exclusive_writes[2];
  uint64_t exclusive_issued[2] = {0, 0};

  explicit AxiTraffic(AxiUnit& unit) : axi(unit) {}

  void tick(Bench& b) {
    if (!on || b.traffic_paused()) return;
    for (int d = 0; d < 2; ++d) {
      if (!exclusive_writes[d].empty() && axi.manager[d].outstanding() < max_out &&
          !axi.manager[d].exclusive_open(exclusive_writes[d].front().burst.id) &&
          axi.issue(d, exclusive_writes[d].front())) {
        exclusive_writes[d].pop_front();
        ++issued[d];
        ++exclusive_issued[d];
      }
      if (axi.manager[d].outstanding() < max_out && b.rng.chance(rate[d])) {
        Burst bu = random_burst(b.rng, AXI_WINDOW[1 - d], pages, long_bursts);
        bool write = b.rng.chance(write_share);
        if (b.rng.chance(exclusive_rate)) {
          if (axi.manager[d].exclusive_open(bu.id)) continue;
          bu = random_exclusive(b.rng, bu);
          if (!write && exclusive_writes[d].size() < 4) exclusive_writes[d].push_back(make_txn(b.rng, true, bu));
          if (axi.issue(d, make_txn(b.rng, write, bu))) {
            ++issued[d];
            ++exclusive_issued[d];
          }
          continue;
        }
        if (b.rng.chance(unsupported_rate)) {
          int pick = int(b.rng.below(3));
          if (pick == 0) bu.burst = 3;
          if (pick == 1) bu.size = uint8_t(6 + b.rng.below(2));
          if (pick == 2) {
            bu.burst = BURST_INCR;
            bu.size = 5;
            bu.len = 3;
            bu.addr = (bu.addr | 0xfff) - 63;
          }
        }
        if (axi.issue(d, make_txn(b.rng, write, bu))) ++issued[d];
      }
      if (stream && stream->source[d].packets.size() < 4 && b.rng.chance(stream_rate[d])) {
        size_t length = 1 + b.rng.below(uint64_t(max_packet));
        std::vector<uint8_t> packet(length);
        for (auto& byte : packet) byte = uint8_t(b.rng.bits());
        stream->send(d, packet);
        ++packets[d];
      }
    }
  }
};

inline void axi_backpressure(AxiUnit& axi, StreamUnit* stream, double rate) {
  for (int d = 0; d < 2; ++d) {
    AxiManager& m = axi.manager[d];
    m.aw_show = m.w_show = m.ar_show = m.b_ready = m.r_ready = rate;
    AxiMemory& mem = axi.memory[d];
    mem.aw_ready = mem.w_ready = mem.ar_ready = mem.b_show = mem.r_show = rate;
    if (stream) {
      stream->source[d].show = rate;
      stream->sink_ready[d] = rate;
    }
  }
}

// Run with every kind of traffic for a number of cycles
inline void run_mixed(Bench& b, AxiTraffic& axi, Traffic* coherent, uint64_t cycles) {
  uint64_t next = b.now + 5000;
  for (uint64_t i = 0; i < cycles && b.errors <= b.max_errors; ++i) {
    axi.tick(b);
    if (coherent) coherent->tick(b);
    b.step();
    if (b.now >= next) {
      next += 5000;
      b.say("AXI issued host %llu home %llu, B %llu/%llu, R bursts %llu/%llu; stream beats out %llu/%llu",
            (unsigned long long)axi.issued[0], (unsigned long long)axi.issued[1],
            (unsigned long long)axi.axi.manager[0].b_count, (unsigned long long)axi.axi.manager[1].b_count,
            (unsigned long long)axi.axi.manager[0].r_count, (unsigned long long)axi.axi.manager[1].r_count,
            axi.stream ? (unsigned long long)axi.stream->delivered_beats[0] : 0ull,
            axi.stream ? (unsigned long long)axi.stream->delivered_beats[1] : 0ull);
    }
  }
}

inline void axi_summary(Bench& b, AxiUnit& axi, StreamUnit* stream) {
  for (int d = 0; d < 2; ++d) {
    const AxiManager& m = axi.manager[d];
    b.say("%s s_axi: %llu writes (%llu W beats), %llu reads (%llu R beats), %llu error completions; m_axi: %llu AW, "
          "%llu W beats, %llu AR, %llu R beats",
          m.name.c_str(), (unsigned long long)m.aw_count, (unsigned long long)m.w_beats, (unsigned long long)m.ar_count,
          (unsigned long long)m.r_beats, (unsigned long long)m.error_completions,
          (unsigned long long)axi.memory[d].aw_count, (unsigned long long)axi.memory[d].w_beats,
          (unsigned long long)axi.memory[d].ar_count, (unsigned long long)axi.memory[d].r_beats);
    if (stream)
      b.say("%s st_out: %llu beats, %llu bytes, %llu packets, %llu cut and %llu lost by link resets", die_name(d),
            (unsigned long long)stream->delivered_beats[d], (unsigned long long)stream->delivered_bytes[d],
            (unsigned long long)stream->delivered_packets[d], (unsigned long long)stream->cut_packets[d],
            (unsigned long long)stream->lost_packets[d]);
  }
  b.say("AXI transactions completed %llu, checked %llu", (unsigned long long)axi.completed_txns,
        (unsigned long long)axi.checked_txns);
}

// Wait for one transaction issued alone to finish
inline bool axi_one(Bench& b, AxiUnit& axi, int die, const AxiTxn& t, uint64_t timeout = 20000) {
  if (!axi.issue(die, t)) {
    b.fail("directed transaction %s conflicts with one outstanding", str(t.burst).c_str());
    return false;
  }
  return b.run_until([&] { return axi.manager[die].idle(); }, timeout, "a directed AXI transaction");
}

// Every burst type, size and length edge, written and read back both ways
inline void test_axi_directed(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  for (int d = 0; d < 2; ++d) {
    uint64_t base = AXI_WINDOW[1 - d] + 0x100000;
    uint64_t page = base;
    int count = 0;
    auto both = [&](Burst bu, int style) {
      bu.id = uint8_t(count++ % 64);
      if (!axi_one(b, axi, d, make_txn(b.rng, true, bu, style))) return;
      axi_one(b, axi, d, make_txn(b.rng, false, bu));
    };
    b.say("%s to %s: INCR lengths 1 and 256, and up to a 4 KB boundary", die_name(d), die_name(1 - d));
    both(Burst{0, page, 0, 5, BURST_INCR}, 0);
    both(Burst{0, page + 4096, 255, 4, BURST_INCR}, 0);
    both(Burst{0, page + 8192, 127, 5, BURST_INCR}, 0);
    both(Burst{0, page + 3 * 4096 + 4096 - 32, 0, 5, BURST_INCR}, 0);
    both(Burst{0, page + 4 * 4096 + 4096 - 8 * 32, 7, 5, BURST_INCR}, 3);
    both(Burst{0, page + 5 * 4096 + 4096 - 256 * 16, 255, 4, BURST_INCR}, 3);
    page += 6 * 4096;

    b.say("%s to %s: WRAP of 2, 4, 8 and 16 beats at every size, from a start inside the span", die_name(d),
          die_name(1 - d));
    for (uint8_t size = 0; size <= 5; ++size)
      for (uint8_t len : {1, 3, 7, 15}) {
        uint64_t span = (uint64_t(len) + 1) << size;
        uint64_t start = page + span * 3 + (span / 2 + (1ull << size)) % span;
        both(Burst{0, start & ~((1ull << size) - 1), len, size, BURST_WRAP}, 3);
        page += 4096;
      }

    b.say("%s to %s: FIXED, narrow and unaligned transfers", die_name(d), die_name(1 - d));
    for (uint8_t size = 0; size <= 5; ++size) {
      both(Burst{0, page + 0x40 + 3, 3, size, BURST_FIXED}, 3);
      both(Burst{0, page + 0x200 + 5, 15, size, BURST_FIXED}, 3);
      both(Burst{0, page + 0x400 + 7, 9, size, BURST_INCR}, 3);
      both(Burst{0, page + 0x800 + 1 + 64, 0, size, BURST_INCR}, 3);
      page += 4096;
    }

    b.say("%s to %s: sparse and empty strobes", die_name(d), die_name(1 - d));
    both(Burst{0, page, 15, 5, BURST_INCR}, 1);
    both(Burst{0, page + 0x400, 15, 5, BURST_INCR}, 2);
    both(Burst{0, page + 0x800, 31, 5, BURST_INCR}, 3);
    both(Burst{0, page + 0xc00 + 17, 20, 3, BURST_INCR}, 1);
    page += 4096;

    b.say("%s to %s: FIXED of 256 beats, and WRAP bursts that visit a line twice", die_name(d), die_name(1 - d));
    both(Burst{0, page + 0x100 + 9, 255, 5, BURST_FIXED}, 3);
    both(Burst{0, page + 0x400 + 32, 3, 5, BURST_WRAP}, 3);
    both(Burst{0, page + 0x800 + 96, 7, 5, BURST_WRAP}, 3);
    both(Burst{0, page + 0xc00 + 48, 15, 4, BURST_WRAP}, 3);
    page += 4096;

    b.say("%s to %s: unsupported bursts, answered with SLVERR and nothing sent", die_name(d), die_name(1 - d));
    both(Burst{0, page + 0x40, 3, 5, 3}, 3);
    both(Burst{0, page + 0x80, 1, 6, BURST_INCR}, 3);
    both(Burst{0, page + 0x80, 0, 7, BURST_FIXED}, 3);
    both(Burst{0, page + 0x100, 2, 5, BURST_WRAP}, 3);
    both(Burst{0, page + 0x100 + 4, 3, 3, BURST_WRAP}, 3);
    both(Burst{0, page + 4096 - 64, 3, 5, BURST_INCR}, 3);
    both(Burst{0, page + 4096 - 2, 255, 0, BURST_INCR}, 3);
    page += 2 * 4096;

    b.say("%s to %s: reads of memory never written", die_name(d), die_name(1 - d));
    for (int i = 0; i < 8; ++i) {
      Burst bu = random_burst(b.rng, page, 4);
      axi_one(b, axi, d, make_txn(b.rng, false, bu));
    }
  }
  axi_summary(b, axi, nullptr);
  b.drain();
}

// Random bursts both ways with every channel backpressured, error pages and reordering
inline void test_axi_random(Bench& b, const TestOptions& o, double pressure) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  AxiTraffic t(axi);
  axi_backpressure(axi, nullptr, pressure);

  // Offer W beats ahead of their AW from the host, which the subordinate must not take early
  axi.manager[HOST].w_before_aw = true;
  t.exclusive_rate = 0.05;
  for (int d = 0; d < 2; ++d) {
    axi.memory[d].lat_min = 1;
    axi.memory[d].lat_max = 60;
    for (int i = 0; i < 3; ++i)
      axi.ref[d].errors.pages[(AXI_WINDOW[d] >> 12) + b.rng.below(uint64_t(t.pages))] =
          i == 2 ? RESP_DECERR : RESP_SLVERR;
  }
  run_mixed(b, t, nullptr, uint64_t(30000 * o.scale));
  t.on = false;
  b.drain(60000);
  axi_summary(b, axi, nullptr);
  for (int d = 0; d < 2; ++d)
    b.say("%s issued %llu exclusive bursts; the %s m_axi saw %llu exclusive reads and %llu exclusive writes, %llu of "
          "them performed",
          die_name(d), (unsigned long long)t.exclusive_issued[d], die_name(1 - d),
          (unsigned long long)axi.memory[1 - d].exclusive_reads, (unsigned long long)axi.memory[1 - d].exclusive_writes,
          (unsigned long long)axi.memory[1 - d].exokay_writes);
}

// Sixty-four identifiers in flight from each die, several deep
inline void test_axi_ids(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  for (int d = 0; d < 2; ++d) {
    axi.memory[d].lat_min = 200;
    axi.memory[d].lat_max = 400;
  }
  for (int round = 0; round < 3; ++round) {
    for (int d = 0; d < 2; ++d)
      for (int depth = 0; depth < 2; ++depth)
        for (int id = 0; id < 64; ++id) {
          uint64_t page = uint64_t(round * 256 + depth * 64 + id);
          Burst bu{uint8_t(id), AXI_WINDOW[1 - d] + page * 4096, uint8_t(b.rng.below(4)), 5, BURST_INCR};
          axi.issue(d, make_txn(b.rng, (id + depth + round) % 2 == 0, bu));
        }
    size_t peak[2] = {0, 0};
    b.run_until(
        [&] {
          for (int d = 0; d < 2; ++d) {
            std::set<int> ids;
            for (auto& e : axi.manager[d].writes) ids.insert(e.first);
            for (auto& e : axi.manager[d].reads) ids.insert(e.first);
            peak[d] = std::max(peak[d], ids.size());
          }
          return axi.idle();
        },
        40000, "the identifier round to finish");
    b.say("round %d: peak identifiers in flight host %zu, home %zu", round, peak[0], peak[1]);
    for (int d = 0; d < 2; ++d)
      if (peak[d] < 64) b.fail("%s had only %zu identifiers in flight, the test wants 64", die_name(d), peak[d]);
  }
  axi_summary(b, axi, nullptr);
  (void)o;
  b.drain();
}

// Packets of every length edge both ways, and last-beat counts of 0 and above 64
inline void test_stream_directed(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  const int lengths[] = {1, 2, 63, 64, 65, 127, 128, 129, 1000, 4096};
  const int odd_counts[][2] = {{64, 0}, {128, 0}, {64, 65}, {192, 127}, {1, 100}};
  int total = 0;
  for (int d = 0; d < 2; ++d) {
    for (int length : lengths) {
      std::vector<uint8_t> packet(static_cast<size_t>(length));
      for (auto& byte : packet) byte = uint8_t(b.rng.bits());
      st.send(d, packet);
    }
    for (auto& odd : odd_counts) {
      std::vector<uint8_t> packet(static_cast<size_t>(odd[0]));
      for (auto& byte : packet) byte = uint8_t(b.rng.bits());
      st.send(d, packet, odd[1]);
    }
  }
  total = int(sizeof lengths / sizeof lengths[0] + sizeof odd_counts / sizeof odd_counts[0]);
  b.say("sending %d packets each way, five with a last-beat count of 0 or above 64", total);
  b.run_until([&] { return st.idle(); }, 20000, "the directed packets");
  for (int d = 0; d < 2; ++d) {
    b.say("%s st_out delivered %llu packets, %llu beats", die_name(d), (unsigned long long)st.delivered_packets[d],
          (unsigned long long)st.delivered_beats[d]);
    if (st.delivered_packets[d] != uint64_t(total))
      b.fail("%s st_out delivered %llu packets of %d", die_name(d), (unsigned long long)st.delivered_packets[d], total);
  }
  (void)o;
  b.drain();
}

// Random packets both ways with backpressure at both ends
inline void test_stream_random(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  AxiTraffic t(axi);
  t.stream = &st;
  t.rate[0] = t.rate[1] = 0;
  t.stream_rate[0] = t.stream_rate[1] = 0.3;
  axi_backpressure(axi, &st, 0.6);
  run_mixed(b, t, nullptr, uint64_t(20000 * o.scale));
  t.on = false;
  b.drain();
  axi_summary(b, axi, &st);
}

// AXI and stream both ways with coherent traffic, optionally under flit errors and retrains
inline void test_axi_mixed(Bench& b, const TestOptions& o, double error_rate, int retrains) {
  b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = error_rate;
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  AxiTraffic t(axi);
  t.stream = &st;
  axi_backpressure(axi, &st, 0.8);
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 30;
  Traffic coherent;
  coherent.lines = line_pool(b.rng, 64);
  coherent.rate = 0.3;
  b.mc.snoop_lines.assign(coherent.lines.begin(), coherent.lines.begin() + 8);
  b.mc.snoop_rate = 0.03;
  uint64_t cycles = uint64_t(20000 * o.scale);
  for (int round = 0; round <= retrains; ++round) {
    run_mixed(b, t, &coherent, cycles / uint64_t(retrains + 1));
    if (round < retrains) {
      b.say("PHY retrains with %zu AXI transactions outstanding",
            axi.manager[0].outstanding() + axi.manager[1].outstanding());
      b.phy.force_retrain(b.now);
    }
  }
  t.on = false;
  coherent.on = false;
  b.mc.snoop_rate = 0;
  b.drain(60000);
  axi_summary(b, axi, &st);
}

// A link reset, or a reset of one die, with AXI and stream traffic outstanding
inline void test_axi_reset(Bench& b, const TestOptions& o, int die, bool link_reset) {
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  AxiTraffic t(axi);
  t.stream = &st;
  axi_backpressure(axi, &st, 0.8);
  set_backpressure(b, 0.8);
  b.mc.lat_min = 1;
  b.mc.lat_max = 40;
  Traffic coherent;
  coherent.lines = line_pool(b.rng, 32);
  coherent.rate = 0.3;
  for (int round = 0; round < 4; ++round) {
    run_mixed(b, t, &coherent, uint64_t(3000 * o.scale));
    int which = die < 0 ? round & 1 : die;
    b.say("%s at the %s with %zu and %zu AXI transactions and %zu and %zu stream beats outstanding",
          link_reset ? "software link reset" : "reset", die_name(which), axi.manager[0].outstanding(),
          axi.manager[1].outstanding(), st.expect[0].size(), st.expect[1].size());
    if (link_reset) {
      b.apb[which].write(0x004, 0x2);
      b.open_window(which);
    } else {
      b.reset_die(which, 40 + int(b.rng.below(40)));
    }
    if (!wait_window(b, nullptr)) return;
  }
  run_mixed(b, t, &coherent, uint64_t(3000 * o.scale));
  t.on = false;
  coherent.on = false;
  b.drain(60000);
  axi_summary(b, axi, &st);
}

// Link resets in the middle of long packets, two of them while both outputs are stalled
inline void test_stream_reset(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  auto feed = [&] {
    for (int d = 0; d < 2; ++d)
      if (st.source[d].packets.size() < 3) {
        std::vector<uint8_t> packet(size_t(600 + b.rng.below(2400)));
        for (auto& byte : packet) byte = uint8_t(b.rng.bits());
        st.send(d, packet);
      }
  };
  auto run_fed = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && b.errors <= b.max_errors; ++i) {
      feed();
      b.step();
    }
  };
  auto link_reset = [&](int die) {
    b.say("software link reset at the %s with %zu and %zu packets on their way", die_name(die), st.expect[0].size(),
          st.expect[1].size());
    b.apb[die].write(0x004, 0x2);
    b.open_window(die);
    return b.run_until([&] {
      feed();
      return !b.window_open;
    }, 80000, "the link to come back after the link reset");
  };
  for (int round = 0; round < 3; ++round) {
    st.sink_ready[0] = st.sink_ready[1] = 0.8;
    run_fed(uint64_t(1500 * o.scale) + b.rng.below(200));
    if (!link_reset(round & 1)) return;

    // Stall both outputs across two more link resets
    st.sink_ready[0] = st.sink_ready[1] = 0;
    b.say("stalling both stream outputs");
    run_fed(300 + b.rng.below(100));
    if (!link_reset(HOST) || !link_reset(HOME)) return;
    st.sink_ready[0] = st.sink_ready[1] = 0.8;
    b.say("releasing the stream outputs");
    run_fed(uint64_t(1500 * o.scale));
  }
  b.run_until([&] { return st.idle(); }, 40000, "the packets to drain");
  for (int d = 0; d < 2; ++d)
    b.say("%s st_out: %llu packets, %llu cut by an abort beat, %llu lost whole", die_name(d),
          (unsigned long long)st.delivered_packets[d], (unsigned long long)st.cut_packets[d],
          (unsigned long long)st.lost_packets[d]);
  if (st.cut_packets[0] + st.cut_packets[1] == 0) b.fail("no link reset cut a packet, so no abort beat was checked");
  b.drain();
}

// A transfer at every AXI and stream input in the first cycle a port can take it
inline void test_axi_first_cycle(Bench& b, const TestOptions& o) {
  b.start();
  StreamUnit st(b);
  AxiUnit axi(b);
  b.release_at[HOST] = b.release_at[HOME] = 5;
  b.poll = false;

  // Offer at the fifth edge after release. W follows its AW, so its first chance is the sixth edge
  auto offer = [&](std::vector<int> dies, const char* when) {
    uint64_t fifth = b.release_at[dies[0]] + 4;
    b.run_until([&] { return b.now >= fifth; }, 200, "the fifth edge");
    uint64_t aw[2], ar[2], w[2], in[2];
    for (int die : dies) {
      aw[die] = axi.manager[die].aw_count;
      ar[die] = axi.manager[die].ar_count;
      w[die] = axi.manager[die].w_beats;
      in[die] = st.source[die].beats;
      uint64_t page = AXI_WINDOW[1 - die] + 0x4000000 + (b.now & 0xff) * 4096;
      axi.issue(die, make_txn(b.rng, true, Burst{1, page, 1, 5, BURST_INCR}, 0));
      axi.issue(die, make_txn(b.rng, false, Burst{2, page + 0x800, 3, 5, BURST_INCR}));
      axi.manager[die].w_before_aw = true;
      st.send(die, std::vector<uint8_t>(100, uint8_t(die + 1)));
    }
    b.step();
    bool took[2][4];
    for (int die : dies) {
      axi.manager[die].w_before_aw = false;
      took[die][0] = axi.manager[die].aw_count > aw[die];
      took[die][2] = axi.manager[die].ar_count > ar[die];
      took[die][3] = st.source[die].beats > in[die];
    }
    uint64_t w_edge[2] = {0, 0};
    for (int k = 0; k < 6; ++k) {
      b.step();
      for (int die : dies)
        if (!w_edge[die] && axi.manager[die].w_beats > w[die]) w_edge[die] = b.now - 1 - b.release_at[die] + 1;
    }
    b.poll = true;
    static const char* names[4] = {"s_axi AW", "s_axi W", "s_axi AR", "st_in"};
    for (int die : dies) {
      took[die][1] = w_edge[die] != 0;
      for (int i = 0; i < 4; ++i) {
        if (i == 1)
          b.say("%s: %s s_axi W, valid from the fifth edge behind its AW, was taken at edge %llu after release", when,
                die_name(die), (unsigned long long)w_edge[die]);
        else
          b.say("%s: %s %s %s the transfer at the fifth edge after release", when, die_name(die), names[i],
                took[die][i] ? "took" : "did not take");
        if (!took[die][i])
          b.fail("%s: %s %s had not taken its transfer %s", when, die_name(die), names[i],
                 i == 1 ? "six edges after its AW" : "at the fifth edge after release");
      }
    }
  };
  offer({HOST, HOME}, "power on");
  b.wait_active(60000);
  b.run_until([&] { return axi.idle() && st.idle(); }, 20000, "the first transfers to complete");
  for (int die : {HOST, HOME}) {
    b.poll = false;
    b.reset_die(die, 30);
    offer({die}, die ? "home reset" : "host reset");
    b.run_until([&] { return !b.window_open; }, 80000, "the link after the reset");
    b.run_until([&] { return axi.idle() && st.idle(); }, 20000, "first transfers to complete");
  }
  (void)o;
  axi_summary(b, axi, &st);
  b.drain();
}

// Beats a cycle at the ports with the link to AXI or streams alone
inline AxiOutcome test_axi_rate(Bench& b, const TestOptions& o) {
  AxiOutcome out;
  if (!power_on(b, o)) {
    ++out.missed;
    return out;
  }
  StreamUnit st(b);
  AxiUnit axi(b);
  const uint64_t warm = 2000, window = uint64_t(4000 * std::max(0.5, o.scale));

  // Long INCR bursts from one die, counting W or R beats at its subordinate port
  auto axi_rate = [&](int die, bool write, bool interleave) {
    axi.memory[1 - die].interleave = interleave;
    axi.memory[1 - die].lat_min = interleave ? 2 : 20;
    axi.memory[1 - die].lat_max = interleave ? 30 : 20;
    uint64_t page = 0, start_beats = 0, start = 0;
    auto beats = [&] { return write ? axi.manager[die].w_beats : axi.manager[die].r_beats; };
    for (uint64_t i = 0; i < window + warm && b.errors <= b.max_errors; ++i) {
      while (axi.manager[die].outstanding() < 32) {
        Burst bu{uint8_t(page % 64), AXI_WINDOW[1 - die] + 0x2000000 + (page % 1024) * 4096, 127, 5, BURST_INCR};
        ++page;
        if (!axi.issue(die, make_txn(b.rng, write, bu, 0))) break;
      }
      if (i == warm) {
        start_beats = beats();
        start = b.now;
      }
      b.step();
    }
    double rate = double(beats() - start_beats) / double(b.now - start);
    b.run_until([&] { return axi.idle(); }, 40000, "the AXI rate run to finish");
    b.say("%s %s, %s at s_axi: %.3f beats a cycle (target 1)", die_name(die), write ? "writes" : "reads",
          write ? "W beats" : interleave ? "R beats, memory interleaving lines of different IDs" : "R beats", rate);
    return rate;
  };

  // Packets of 64 beats from one die, counting beats at both ends
  auto stream_rate = [&](int die, double& in_rate, double& out_rate) {
    uint64_t start_in = 0, start_out = 0, start = 0;
    for (uint64_t i = 0; i < window + warm && b.errors <= b.max_errors; ++i) {
      while (st.source[die].packets.size() < 4) st.send(die, std::vector<uint8_t>(4096, uint8_t(i)));
      if (i == warm) {
        start_in = st.source[die].beats;
        start_out = st.delivered_beats[1 - die];
        start = b.now;
      }
      b.step();
    }
    in_rate = double(st.source[die].beats - start_in) / double(b.now - start);
    out_rate = double(st.delivered_beats[1 - die] - start_out) / double(b.now - start);
    b.run_until([&] { return st.idle(); }, 40000, "the stream rate run to finish");
    b.say("%s stream: %.3f beats a cycle at st_in, %.3f at the %s st_out (target 1)", die_name(die), in_rate, out_rate,
          die_name(1 - die));
  };

  double worst[4] = {2, 2, 2, 2};
  for (int die = 0; die < 2; ++die) {
    worst[0] = std::min(worst[0], axi_rate(die, true, false));
    worst[1] = std::min(worst[1], axi_rate(die, false, false));
    axi_rate(die, false, true);
    double in_rate, out_rate;
    stream_rate(die, in_rate, out_rate);
    worst[2] = std::min(worst[2], in_rate);
    worst[3] = std::min(worst[3], out_rate);
  }
  char text[300];
  snprintf(text, sizeof text,
           "TARGET port rate with the link alone, worst die: W %.3f, R %.3f, st_in %.3f, st_out %.3f beats a cycle "
           "(at least 0.99)",
           worst[0], worst[1], worst[2], worst[3]);
  out.note = text;
  for (double rate : worst)
    if (rate < 0.99) ++out.missed;
  b.drain();
  return out;
}

// Messages a flit by pool, from the flits a die transmits
struct FlitTally {
  struct Flit {
    uint64_t cycle;
    int pool[10];
    int halves;
    int proto_halves[3];
  };
  std::vector<Flit> flits;
  FlitMonitor* attached = nullptr;

  // Detach from the monitor, which outlives the tally
  ~FlitTally() {
    if (attached) attached->on_flit = nullptr;
  }

  void attach(FlitMonitor& monitor) {
    attached = &monitor;
    monitor.on_flit = [this, &monitor](const int* pool, int halves, uint64_t cycle) {
      Flit f{cycle, {}, halves, {}};
      for (int p = 0; p < 10; ++p) f.pool[p] = pool[p];
      for (int k = 0; k < 3; ++k) f.proto_halves[k] = monitor.proto_halves[k];
      flits.push_back(f);
    };
  }
};

static const char* const POOL_NAMES[10] = {"C_REQ", "C_WD",  "C_SNP", "C_RSP", "C_DAT",
                                           "A_REQ", "A_WD",  "A_RSP", "A_DAT", "S_DAT"};


// Flit composition with every class backlogged, and the protocols' shares
inline AxiOutcome test_axi_share(Bench& b, const TestOptions& o) {
  AxiOutcome out;
  if (!power_on(b, o)) {
    ++out.missed;
    return out;
  }
  StreamUnit st(b);
  AxiUnit axi(b);
  FlitTally tally[2];
  for (int d = 0; d < 2; ++d) tally[d].attach(b.phy.monitor[d]);
  set_backpressure(b, 1.0);
  b.mc.lat_min = b.mc.lat_max = 20;
  b.mc.snoop_lines = line_pool(b.rng, 64);
  b.mc.snoop_rate = 1.0;

  // Feed reads, evictions, snoop answers, AXI reads and write responses from the host, and the rest from the home.
  // The reads give the home's coherent protocol lines to send, so that it can fill any share of a flit
  uint64_t next_line = 0x200000;
  uint64_t read_page = 0, write_page = 0;
  bool coherent_reads = true;
  auto feed = [&](uint64_t i) {
    while (b.host.req.queue.size() < 4 && b.host.free_ids() > 0) {
      Req r;
      r.op = coherent_reads && next_line % 4 ? REQ_RD_SHARED : REQ_EVICT;
      r.laddr = next_line++;
      r.gmask = 0xf;
      b.host.issue(r);
    }
    while (axi.manager[HOST].ar_queue.size() < 2) {
      Burst bu{uint8_t(read_page % 64), AXI_WINDOW[HOME] + 0x3000000 + (read_page % 512) * 4096, 127, 5, BURST_INCR};
      ++read_page;
      if (!axi.issue(HOST, make_txn(b.rng, false, bu))) break;
    }
    while (axi.manager[HOME].aw_queue.size() < 2) {
      Burst bu{uint8_t(write_page % 64), AXI_WINDOW[HOST] + 0x3000000 + (write_page % 512) * 4096, 127, 5, BURST_INCR};
      ++write_page;
      if (!axi.issue(HOME, make_txn(b.rng, true, bu, 0))) break;
    }
    while (st.source[HOME].packets.size() < 4) st.send(HOME, std::vector<uint8_t>(256, uint8_t(i)));
  };

  // Average messages a flit by pool over a range of flits
  auto average = [&](int d, size_t from, size_t to, double* per_pool, double& halves) {
    std::fill(per_pool, per_pool + 10, 0.0);
    halves = 0;
    for (size_t f = from; f < to; ++f) {
      for (int p = 0; p < 10; ++p) per_pool[p] += tally[d].flits[f].pool[p];
      halves += tally[d].flits[f].halves;
    }
    double n = double(std::max<size_t>(1, to - from));
    for (int p = 0; p < 10; ++p) per_pool[p] /= n;
    halves /= n;
  };
  auto describe = [&](const double* per_pool) {
    std::string text;
    for (int p = 0; p < 10; ++p)
      if (per_pool[p] > 0) {
        char part[40];
        snprintf(part, sizeof part, " %s %.2f", POOL_NAMES[p], per_pool[p]);
        text += part;
      }
    return text;
  };
  auto coherent = [](const FlitTally::Flit& f) { return f.pool[0] + f.pool[1] + f.pool[2] + f.pool[3] + f.pool[4]; };

  std::string note = "TARGET flit mix:";
  uint64_t i = 0;
  const uint64_t window = uint64_t(6000 * std::max(0.5, o.scale));

  // Run the home with one set of protocol weights and check the shares it sends
  struct WeightCase {
    uint32_t reg;
    double weight[3];
    int starve_window;
    bool spare = false;  // coherent cannot fill its share, and the others must take the rest
  };
  auto measure_shares = [&](const WeightCase& wc) {
    reg_write(b, HOME, QD_REG_ARB_WEIGHT_PROTO, wc.reg);
    size_t from[2] = {0, 0};
    for (uint64_t k = 0; k < window + 3000 && b.errors <= b.max_errors; ++k) {
      if (k == 3000)
        for (int d = 0; d < 2; ++d) from[d] = tally[d].flits.size();
      feed(i++);
      b.step();
    }
    size_t to[2] = {tally[0].flits.size(), tally[1].flits.size()};
    double share[3] = {0, 0, 0};
    for (int d = 0; d < 2; ++d) {
      double per_pool[10], halves;
      average(d, from[d], to[d], per_pool, halves);
      double proto[3] = {0, 0, 0};
      for (size_t f = from[d]; f < to[d]; ++f)
        for (int k = 0; k < 3; ++k) proto[k] += tally[d].flits[f].proto_halves[k];
      double total = proto[0] + proto[1] + proto[2];
      b.say("%s, home weights 0x%03x, %zu flits: messages a flit%s, %.1f of 28 half-slots used", die_name(d), wc.reg,
            to[d] - from[d], describe(per_pool).c_str(), halves);
      if (total > 0)
        b.say("%s, home weights 0x%03x: protocol shares of half-slots coherent %.3f, AXI %.3f, stream %.3f",
              die_name(d), wc.reg, proto[0] / total, proto[1] / total, proto[2] / total);
      if (d == HOME)
        for (int k = 0; k < 3; ++k) share[k] = total > 0 ? proto[k] / total : 0;
    }

    // With snoops and completions alone the home's coherent protocol sends at most 12 half-slots a flit, so AXI and
    // stream must take the rest of the flit whatever their weights
    char part[200];
    if (wc.spare) {
      int most = 0;
      for (size_t f = from[HOME]; f < to[HOME]; ++f) most = std::max(most, tally[HOME].flits[f].proto_halves[0]);
      double others = share[1] + share[2], floor = 1.0 - 12.0 / 28.0 - 0.1;
      b.say("home, weights 0x%03x, coherent without lines: at most %d coherent half-slots a flit (12 allowed), AXI and "
            "stream %.3f of the half-slots sent (at least %.3f)",
            wc.reg, most, others, floor);
      snprintf(part, sizeof part, " weights 0x%03x without coherent lines: AXI and stream %.2f (at least %.2f);",
               wc.reg, others, floor);
      note += part;
      if (to[HOME] - from[HOME] < 1000 || most > 12 || others < floor) ++out.missed;
      return;
    }

    // Shares follow the weights where all three protocols compete for full flits
    double sum = wc.weight[0] + wc.weight[1] + wc.weight[2];
    snprintf(part, sizeof part, " weights 0x%03x home shares %.2f %.2f %.2f (expected %.2f %.2f %.2f, within 0.10);",
             wc.reg, share[0], share[1], share[2], wc.weight[0] / sum, wc.weight[1] / sum, wc.weight[2] / sum);
    note += part;
    if (to[HOME] - from[HOME] < 1000) {
      b.say("home: only %zu flits measured, at least 1000 are needed", to[HOME] - from[HOME]);
      ++out.missed;
    }
    for (int k = 0; k < 3; ++k)
      if (to[HOME] == from[HOME] || std::fabs(share[k] - wc.weight[k] / sum) > 0.1) {
        b.say("home: protocol %d share %.2f is off its weight %.2f", k, share[k], wc.weight[k] / sum);
        ++out.missed;
      }

    // A coherent protocol of weight 1 gets a message into at least one flit of every window of flits
    if (wc.starve_window > 0) {
      int run = 0, longest = 0;
      for (size_t f = from[HOME]; f < to[HOME]; ++f) {
        run = coherent(tally[HOME].flits[f]) ? 0 : run + 1;
        longest = std::max(longest, run);
      }
      b.say("home, weights 0x%03x: at most %d flits in a row without a coherent message (fewer than %d allowed)",
            wc.reg, longest, wc.starve_window);
      snprintf(part, sizeof part, " coherent gap %d flits (below %d);", longest, wc.starve_window);
      note += part;
      if (longest >= wc.starve_window || share[0] == 0) {
        b.say("home: the weight-1 coherent protocol waited %d flits", longest);
        ++out.missed;
      }
    }
  };

  // Steady state at the reset weights, then at two other sets with coherent at weight 1. The bound of 64 flits is
  // stated for weight 1 beside two of weight 15, and the refills come sooner beside weight 2, so it holds there too
  b.say("home protocol shares of half-slots at the reset weights, coherent 4, AXI 2, stream 2");
  measure_shares(WeightCase{0x224, {4, 2, 2}, 0});
  b.say("home protocol shares of half-slots at coherent 1, AXI 2, stream 2");
  measure_shares(WeightCase{0x221, {1, 2, 2}, 64});
  b.say("home protocol shares of half-slots at coherent 1, AXI 15, stream 15");
  measure_shares(WeightCase{0xFF1, {1, 15, 15}, 64});
  b.say("home protocol shares of half-slots at coherent 15, AXI 1, stream 1, with coherent snoops and completions only");
  coherent_reads = false;
  measure_shares(WeightCase{0x11F, {15, 1, 1}, 0, true});
  reg_write(b, HOME, QD_REG_ARB_WEIGHT_PROTO, 0x224);

  // Drain, so that every credit is back and no host class has a message inside the adapter
  b.say("draining before the backlog");
  b.mc.snoop_rate = 0;
  if (!b.run_until([&] { return b.host.idle() && b.mc.idle() && b.units_idle(); }, 60000, "the traffic to drain")) {
    ++out.missed;
    out.note = note;
    return out;
  }

  // Host classes counted by what their ports took: evictions, snoop answers, one-line AXI reads, write responses
  const int CLASSES = 4;
  const int CLASS_POOL[CLASSES] = {0, 3, 5, 7};
  auto taken_now = [&](uint64_t* taken) {
    uint64_t waiting = b.host.srsp.queue.size() + size_t(b.host.srsp.shown()) + b.host.sdat.queue.size() +
                       size_t(b.host.sdat.shown());
    taken[0] = b.tokens.size();
    taken[1] = b.host.answered - waiting;
    taken[2] = axi.manager[HOST].ar_count;
    taken[3] = axi.memory[HOST].b_count;
  };
  uint64_t base[CLASSES];
  taken_now(base);
  size_t phase_flit = tally[HOST].flits.size();
  uint64_t phase_cycle = b.now;
  std::vector<std::array<uint64_t, CLASSES>> taken_at;
  auto record = [&] {
    std::array<uint64_t, CLASSES> taken;
    taken_now(taken.data());
    for (int k = 0; k < CLASSES; ++k) taken[size_t(k)] -= base[k];
    while (taken_at.size() <= b.now - phase_cycle) taken_at.push_back(taken);
  };

  // Hold the snoop answers and the write responses at the host while snoops and writes arrive
  b.say("holding snoop answers and write responses at the host");
  b.host.srsp.show_rate = 0;
  axi.memory[HOST].b_show = 0;
  b.mc.snoop_rate = 1.0;
  for (int k = 0; k < 1500; ++k) {
    record();
    while (axi.manager[HOME].aw_queue.size() < 2) {
      Burst bu{uint8_t(write_page % 64), AXI_WINDOW[HOST] + 0x3000000 + (write_page % 512) * 4096, 127, 5, BURST_INCR};
      ++write_page;
      if (!axi.issue(HOME, make_txn(b.rng, true, bu, 0))) break;
    }
    b.step();
  }
  b.mc.snoop_rate = 0;

  // Release everything at the retrain, with both lanes of every two-lane port, and keep every class fed
  bool host_left = false;
  uint64_t host_active = 0;
  auto backlog = [&] {
    record();
    host_left = host_left || b.link_state[HOST] != LS_ACTIVE;
    if (host_left && !host_active && b.link_state[HOST] == LS_ACTIVE) host_active = b.now;
    while (b.host.req.queue.size() < 16 && b.host.free_ids() > 0) {
      Req r;
      r.op = REQ_EVICT;
      r.laddr = next_line++;
      r.gmask = 0xf;
      b.host.issue(r);
    }
    while (axi.manager[HOST].ar_queue.size() < 8) {
      Burst bu{uint8_t(read_page % 64), AXI_WINDOW[HOME] + 0x3000000 + (read_page % 4096) * 64, 1, 5, BURST_INCR};
      ++read_page;
      if (!axi.issue(HOST, make_txn(b.rng, false, bu))) break;
    }
  };
  b.say("held %llu snoop answers; retraining with every host class fed",
        (unsigned long long)(b.host.srsp.queue.size() + size_t(b.host.srsp.shown())));
  uint64_t falls = b.phy.retrains;
  b.phy.force_retrain(b.now);
  b.host.srsp.show_rate = 1.0;
  b.host.srsp.pair_rate = 1.0;
  b.host.req.pair_rate = 1.0;
  axi.memory[HOST].b_show = 1.0;
  if (!wait_relinked(b, nullptr, falls, 40000, backlog)) {
    ++out.missed;
    out.note = note;
    return out;
  }
  for (int k = 0; k < 400; ++k) {
    backlog();
    b.step();
  }
  b.host.srsp.pair_rate = b.host.req.pair_rate = 0.7;

  // A class is backlogged for a flit when four of its messages were taken at the port early enough to reach the
  // flit's frame and were not sent before it. The flit's frame takes its heads four and five cycles before half 0,
  // and the monitor stamps a flit at half 1, so ten cycles before the stamp leaves a cycle of margin. The first
  // flits counted are the host's first new ones once it is active again, which can be before the home is, and
  // not the flits that the fall cut off and resynchronization sends again. The bench polls the link state every
  // 32 cycles over APB, so flits stamped up to 40 cycles before it saw the host active count. That is still after
  // resynchronization's own flits, because every CRD_INIT and CRD_DONE crosses the sideband between them.
  const uint64_t REACH = 10;
  const uint64_t STATE_LAG = 40;
  const size_t FLITS = 12;
  std::array<uint64_t, CLASSES> sent{};
  for (size_t f = phase_flit; f < tally[HOST].flits.size() && tally[HOST].flits[f].cycle + STATE_LAG < host_active; ++f)
    for (int k = 0; k < CLASSES; ++k) sent[size_t(k)] += uint64_t(tally[HOST].flits[f].pool[CLASS_POOL[k]]);
  size_t first = phase_flit;
  while (first < tally[HOST].flits.size() && tally[HOST].flits[first].cycle + STATE_LAG < host_active) ++first;
  while (first < tally[HOST].flits.size() && tally[HOST].flits[first].halves == 0) ++first;
  size_t last = std::min(first + FLITS, tally[HOST].flits.size());
  int all_backlogged = 0, short_flits = 0;
  for (size_t f = first; f < last; ++f) {
    const FlitTally::Flit& flit = tally[HOST].flits[f];
    uint64_t reach = flit.cycle - REACH;
    const std::array<uint64_t, CLASSES>& taken =
        taken_at[size_t(std::min<uint64_t>(reach - phase_cycle, taken_at.size() - 1))];
    int backlogged = 0;
    std::string text;
    for (int k = 0; k < CLASSES; ++k) {
      int count = flit.pool[CLASS_POOL[k]];
      bool waiting = taken[size_t(k)] >= sent[size_t(k)] + 4;
      char part[60];
      snprintf(part, sizeof part, " %s %d%s", POOL_NAMES[CLASS_POOL[k]], count, waiting ? "" : " (not backlogged)");
      text += part;
      if (waiting) {
        ++backlogged;
        if (count < 4 && flit.halves < 27) {
          ++short_flits;
          b.say("host: %s carries %d in the flit at cycle %llu, below four, with %d half-slots used and %llu waiting",
                POOL_NAMES[CLASS_POOL[k]], count, (unsigned long long)flit.cycle, flit.halves,
                (unsigned long long)(taken[size_t(k)] - sent[size_t(k)]));
        }
      }
      sent[size_t(k)] += uint64_t(count);
    }
    if (backlogged == CLASSES) ++all_backlogged;
    b.say("host flit %zu after the retrain, cycle %llu:%s, %d of 28 half-slots", f - first,
          (unsigned long long)flit.cycle, text.c_str(), flit.halves);
  }
  double per_pool[10], halves;
  average(HOST, first, last, per_pool, halves);
  b.say("host, first %zu flits after the retrain: messages a flit%s, %.1f of 28 half-slots used, %d with every class "
        "backlogged",
        last - first, describe(per_pool).c_str(), halves, all_backlogged);
  char part[300];
  snprintf(part, sizeof part,
           " host after a retrain%s, %.1f half-slots, %d of %zu flits with all four classes backlogged, %d short "
           "(four of each backlogged class, or 27 half-slots)",
           describe(per_pool).c_str(), halves, all_backlogged, last - first, short_flits);
  note += part;
  // The AXI classes come one a cycle from their ports, so only their queued backlog gives four a flit, and the
  // coherent ports give exactly four a flit once their backlog is gone. One flit must find all four backlogged.
  if (!host_active || last - first < FLITS || all_backlogged < 1) {
    b.say("host: %d flits after the retrain had every class backlogged, at least one is needed", all_backlogged);
    ++out.missed;
  }
  out.missed += short_flits;
  out.note = note;
  b.drain(60000);
  return out;
}

// First handshake and first valid cycles at the AXI and stream ports since the probe was armed
class PortProbe : public BenchUnit {
 public:
  enum Event { AR_TAKE, W_LAST_TAKE, M_B_TAKE, M_R_LAST_TAKE, ST_IN_TAKE, M_AR_VALID, M_AW_VALID, S_B_VALID,
               S_R_VALID, ST_OUT_VALID, EVENTS };
  Bench& b;
  uint64_t at[2][EVENTS];

  explicit PortProbe(Bench& bench) : b(bench) {
    arm();
    b.units.push_back(this);
  }
  ~PortProbe() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }

  void arm() {
    for (auto& die : at)
      for (auto& cycle : die) cycle = 0;
  }
  void drive(DieIo io[2], uint64_t now) override {
    (void)io;
    (void)now;
  }
  void sample(DieIo io[2], uint64_t now) override {
    for (int d = 0; d < 2; ++d) {
      const DieIo& p = io[d];
      note(d, AR_TAKE, p.s_axi.ar.valid && p.s_axi.ar.ready, now);
      note(d, W_LAST_TAKE, p.s_axi.w.valid && p.s_axi.w.ready && p.s_axi.w.last, now);
      note(d, M_B_TAKE, p.m_axi.b.valid && p.m_axi.b.ready, now);
      note(d, M_R_LAST_TAKE, p.m_axi.r.valid && p.m_axi.r.ready && p.m_axi.r.last, now);
      note(d, ST_IN_TAKE, p.st_in.valid && p.st_in.ready, now);
      note(d, M_AR_VALID, p.m_axi.ar.valid, now);
      note(d, M_AW_VALID, p.m_axi.aw.valid, now);
      note(d, S_B_VALID, p.s_axi.b.valid, now);
      note(d, S_R_VALID, p.s_axi.r.valid, now);
      note(d, ST_OUT_VALID, p.st_out.valid, now);
    }
  }

 private:
  void note(int d, int event, bool seen, uint64_t now) {
    if (seen && !at[d][event]) at[d][event] = now;
  }
};

// Idle latency of every AXI and stream message kind, over both flit phases
inline AxiOutcome test_axi_latency(Bench& b, const TestOptions& o) {
  AxiOutcome out;
  if (!power_on(b, o)) {
    ++out.missed;
    return out;
  }
  StreamUnit st(b);
  AxiUnit axi(b);
  PortProbe probe(b);
  b.run(300);

  struct Kind {
    const char* name;
    int kind, take, valid;
    bool by_id;
  };
  const Kind kinds[] = {
      {"AXI read request", MK_A_RREQ, PortProbe::AR_TAKE, PortProbe::M_AR_VALID, true},
      {"AXI write request", MK_A_WREQ, PortProbe::W_LAST_TAKE, PortProbe::M_AW_VALID, true},
      {"AXI write response", MK_A_RSP, PortProbe::M_B_TAKE, PortProbe::S_B_VALID, true},
      {"AXI read data", MK_A_DAT, PortProbe::M_R_LAST_TAKE, PortProbe::S_R_VALID, true},
      {"stream beat", MK_S_DAT, PortProbe::ST_IN_TAKE, PortProbe::ST_OUT_VALID, false},
  };
  int worst_tx = -1, worst_rx = -1;
  bool phase_seen[5][2] = {};
  uint64_t page = 0;
  for (int die = 0; die < 2; ++die)
    for (int k = 0; k < 5; ++k)
      for (int trial = 0; trial < 8 && b.errors <= b.max_errors; ++trial) {
        const Kind& kind = kinds[k];
        int sender = k == 2 || k == 3 ? 1 - die : die;
        axi.memory[1 - die].lat_min = axi.memory[1 - die].lat_max = 4 + trial;
        b.run(uint64_t(trial % 4));
        probe.arm();
        uint8_t id = uint8_t((k * 8 + trial) % 64);
        Burst line{id, AXI_WINDOW[1 - die] + 0x5000000 + (page++ % 256) * 4096, 1, 5, BURST_INCR};
        if (k == 4) st.send(die, std::vector<uint8_t>(64, uint8_t(trial)));
        else axi.issue(die, make_txn(b.rng, k == 1 || k == 2, line, 0));

        // Wait for the message at its far port
        int far = 1 - sender;
        if (!b.run_until([&] { return probe.at[far][kind.valid] != 0; }, 3000, kind.name)) break;
        uint64_t take = probe.at[sender][kind.take];
        const FlitMsg* found = nullptr;
        for (const FlitMsg& m : b.phy.monitor[sender].log)
          if (m.kind == kind.kind && m.announce_cycle >= take && (!kind.by_id || m.id == id)) {
            found = &m;
            break;
          }
        if (!take || !found || !found->complete) {
          b.fail("no transmitted flit carries the %s taken at cycle %llu", kind.name, (unsigned long long)take);
          continue;
        }
        int tx = int(found->announce_cycle - take);
        int rx = int(probe.at[far][kind.valid] - (found->complete_cycle + 1 + uint64_t(b.phy.cfg.latency)));
        phase_seen[k][take & 1] = true;
        b.say("latency %-18s from the %s, taken at cycle %llu: port to PHY %d cycles, last half to port %d cycles",
              kind.name, die_name(sender), (unsigned long long)take, tx, rx);
        worst_tx = std::max(worst_tx, tx);
        worst_rx = std::max(worst_rx, rx);
        b.run_until([&] { return axi.idle() && st.idle(); }, 5000, "the latency transfer to finish");
        b.run(20);
      }
  for (int k = 0; k < 5; ++k)
    if (!phase_seen[k][0] || !phase_seen[k][1]) b.fail("%s was not measured at both flit phases", kinds[k].name);
  char text[200];
  snprintf(text, sizeof text,
           "TARGET AXI and stream latency: worst port to PHY %d (at most 6), last half to port %d (at most 8)",
           worst_tx, worst_rx);
  out.note = text;
  if (worst_tx < 0 || worst_rx < 0 || worst_tx > 6 || worst_rx > 8) ++out.missed;
  b.drain();
  return out;
}

inline bool axi_test_known(const std::string& name) {
  static const char* names[] = {"axi_directed",  "axi_random",     "axi_random_stall", "axi_ids",
                                "stream_directed", "stream_random", "axi_mixed",        "axi_mixed_errors",
                                "axi_link_reset", "axi_reset_host", "axi_reset_home",   "axi_first_cycle",
                                "targets_axi_rate", "targets_axi_share", "targets_axi_latency", "stream_reset"};
  for (const char* n : names)
    if (name == n) return true;
  return false;
}

inline AxiOutcome run_axi_test(Bench& b, const TestOptions& o, const std::string& name) {
  AxiOutcome out;
  if (name == "axi_directed") test_axi_directed(b, o);
  if (name == "axi_random") test_axi_random(b, o, 0.8);
  if (name == "axi_random_stall") test_axi_random(b, o, 0.3);
  if (name == "axi_ids") test_axi_ids(b, o);
  if (name == "stream_directed") test_stream_directed(b, o);
  if (name == "stream_random") test_stream_random(b, o);
  if (name == "axi_mixed") test_axi_mixed(b, o, 0.0, 0);
  if (name == "axi_mixed_errors") test_axi_mixed(b, o, 5e-3, 3);
  if (name == "axi_link_reset") test_axi_reset(b, o, -1, true);
  if (name == "axi_reset_host") test_axi_reset(b, o, HOST, false);
  if (name == "axi_reset_home") test_axi_reset(b, o, HOME, false);
  if (name == "axi_first_cycle") test_axi_first_cycle(b, o);
  if (name == "stream_reset") test_stream_reset(b, o);
  if (name == "targets_axi_rate") out = test_axi_rate(b, o);
  if (name == "targets_axi_share") out = test_axi_share(b, o);
  if (name == "targets_axi_latency") out = test_axi_latency(b, o);
  return out;
}

}  // namespace qd
