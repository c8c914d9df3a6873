// Top-level tests

#pragma once

#include <algorithm>
#include <cmath>

#include "qd_bench.h"

namespace qd {

struct TestOptions {
  bool ideal = false;  // port-level stand-in: no PHY, sideband or resets
  double scale = 1.0;  // length of random runs
};

struct Figures {
  double lines_per_flit = 0;
  int worst_tx = -1, worst_rx = -1;
};

// Pool of lines for random traffic, some shared with the snoop set
inline std::vector<uint64_t> line_pool(Rng& rng, int count) {
  std::vector<uint64_t> lines;
  uint64_t base = (rng.bits() & 0xffffff) << 10;
  for (int i = 0; i < count; ++i) lines.push_back(base + uint64_t(i) * 3 + (rng.below(2) ? (1ull << 30) : 0));
  return lines;
}

inline uint8_t mask_granules(uint64_t mask) {
  uint8_t g = 0;
  for (int i = 0; i < 4; ++i)
    if ((mask >> (16 * i)) & 0xffff) g |= uint8_t(1 << i);
  return g;
}

// One random request with an allowed tag op
inline Req random_request(Bench& b, const std::vector<uint64_t>& lines) {
  Rng& rng = b.rng;
  Req r;
  r.laddr = lines[rng.below(lines.size())];
  int pick = int(rng.below(100));
  const MemLine& now_line = b.ref.mem.at(r.laddr);
  auto pick_ptag = [&](uint8_t gmask) {
    int g = 0;
    while (g < 3 && !((gmask >> g) & 1)) ++g;
    return rng.chance(0.7) ? uint8_t((now_line.tags >> (4 * g)) & 0xf) : uint8_t(rng.below(16));
  };
  if (pick < 45) {
    r.op = pick < 22 ? REQ_RD_SHARED : pick < 35 ? REQ_RD_UNIQUE : REQ_RD_CUR;
    r.gmask = rng.chance(0.5) ? 0xf : uint8_t(1 + rng.below(15));
    int t = int(rng.below(10));
    r.tagop = t < 4 ? TAGOP_NONE : t < 7 ? TAGOP_CHECK : TAGOP_FETCH;
    if (r.tagop == TAGOP_CHECK) r.ptag = pick_ptag(r.gmask);
  } else if (pick < 80) {
    r.op = REQ_WR_LINE;
    r.data = rng.line();
    if (pick < 62) {
      r.mask = ~0ull;
    } else {
      int density = int(rng.below(4));
      do {
        r.mask = rng.bits();
        if (density == 0) r.mask &= rng.bits() & rng.bits();
        if (density == 1) r.mask = 1ull << rng.below(64);
      } while (r.mask == ~0ull || r.mask == 0);
    }
    r.gmask = mask_granules(r.mask);
    int t = int(rng.below(10));
    r.tagop = t < 4 ? TAGOP_NONE : t < 7 ? TAGOP_CHECK : TAGOP_STORE;
    if (r.tagop == TAGOP_CHECK) r.ptag = pick_ptag(r.gmask);
    r.atag = uint16_t(rng.bits());
  } else if (pick < 90) {
    r.op = REQ_WR_TAGS;
    r.tagop = TAGOP_STORE;
    r.gmask = rng.chance(0.5) ? 0xf : uint8_t(1 + rng.below(15));
    r.atag = uint16_t(rng.bits());
  } else {
    r.op = REQ_EVICT;
    if (!b.host.cache.empty() && rng.chance(0.7)) {
      auto it = b.host.cache.begin();
      std::advance(it, rng.below(b.host.cache.size()));
      r.laddr = it->first;
      b.host.cache.erase(it);
    }
    r.gmask = 0xf;
  }
  return r;
}

// Start both dies and wait for the link
inline bool power_on(Bench& b, const TestOptions& o, uint64_t host_release = 5, uint64_t home_release = 5) {
  b.start();
  b.release_at[HOST] = host_release;
  b.release_at[HOME] = home_release;
  b.say("power on: host leaves reset at cycle %llu, home at %llu, PHY up at %llu", (unsigned long long)host_release,
        (unsigned long long)home_release, (unsigned long long)b.phy.cfg.first_up);
  if (!b.wait_active(60000 + std::max(host_release, home_release))) return false;
  b.say("both links active");
  (void)o;
  return true;
}

// Issue one request and wait for its completion
inline bool one_request(Bench& b, Req r, uint64_t timeout = 20000) {
  if (!b.host.issue(r)) return false;
  size_t before = b.completed;
  return b.run_until([&] { return b.completed > before && b.host.idle(); }, timeout, "a directed request to complete");
}

// Random traffic for a number of requests
inline void random_traffic(Bench& b, const std::vector<uint64_t>& lines, uint64_t count, int max_out = 256) {
  uint64_t issued = 0;
  uint64_t next_report = 1000;
  uint64_t budget = b.now + count * 40 + 20000;
  while (issued < count && b.errors <= b.max_errors) {
    if (b.now >= budget) {
      b.say("traffic stopped after %llu of %llu requests, %zu outstanding", (unsigned long long)issued,
            (unsigned long long)count, b.host.outstanding.size());
      break;
    }
    if (!b.traffic_paused() && b.rng.chance(0.6)) {
      int burst = 1 + int(b.rng.below(2));
      for (int i = 0; i < burst && issued < count; ++i) {
        if (b.host.req.queue.size() > 4 || 256 - b.host.free_ids() >= max_out) break;
        if (b.host.issue(random_request(b, lines))) ++issued;
      }
    }

    // Write back or dirty a cached line now and then
    if (!b.traffic_paused() && !b.host.cache.empty() && b.rng.chance(0.02)) {
      auto it = b.host.cache.begin();
      std::advance(it, b.rng.below(b.host.cache.size()));
      if (it->second.state == 2) {
        it->second.state = 3;
        it->second.data = b.rng.line();
      } else if (it->second.state == 3) {
        Req w;
        w.op = REQ_WR_LINE;
        w.laddr = it->first;
        w.mask = ~0ull;
        w.gmask = 0xf;
        w.data = it->second.data;
        b.host.cache.erase(it);
        if (b.host.issue(w)) ++issued;
      }
    }
    b.step();
    if (issued >= next_report) {
      b.say("%llu requests issued, %llu completed", (unsigned long long)issued, (unsigned long long)b.completed);
      next_report += 1000;
    }
  }
}

inline void set_backpressure(Bench& b, double rate) {
  b.host.req.show_rate = b.host.srsp.show_rate = b.host.sdat.show_rate = rate;
  b.host.snp_ready = b.host.cmp_ready = b.host.rdat_ready = rate;
  b.mc.cmp.show_rate = b.mc.rdat.show_rate = b.mc.snp.show_rate = rate;
  b.mc.req_ready = b.mc.srsp_ready = b.mc.sdat_ready = rate;
}

// Link initialization, idle flits and the sideband exchange
inline void test_link_up(Bench& b, const TestOptions& o, int late_die) {
  uint64_t late = 2000 + b.rng.below(2000);
  uint64_t host_release = late_die == HOST ? late : 5;
  uint64_t home_release = late_die == HOME ? late : 5;
  if (!power_on(b, o, host_release, home_release)) return;

  // Identification registers
  for (int d = 0; d < 2; ++d) {
    b.apb[d].read(0x000, [&b, d](uint32_t v, bool err) {
      if (err || (v >> 16) != 0x0D2D || ((v >> 8) & 0xff) != 1 || (v & 1) != uint32_t(d))
        b.fail("ID register of the %s reads 0x%08x (error %d)", d ? "home" : "host", v, err);
    });
  }

  // Idle flits flow back to back
  uint64_t halves[2] = {b.phy.halves_tx[0], b.phy.halves_tx[1]};
  uint64_t payload[2] = {b.phy.monitor[0].payload_flits, b.phy.monitor[1].payload_flits};
  b.run(2000);
  for (int d = 0; d < 2; ++d) {
    uint64_t sent = b.phy.halves_tx[d] - halves[d];
    b.say("%s sent %llu halves in 2000 cycles, %llu payload flits", d ? "home" : "host", (unsigned long long)sent,
          (unsigned long long)(b.phy.monitor[d].payload_flits - payload[d]));
    if (sent != 2000) b.fail("%s did not send a half every cycle while the link is up", d ? "home" : "host");
  }

  // Sideband messages of the exchange
  if (!o.ideal) {
    for (int d = 0; d < 2; ++d) {
      bool param = false, peer_seen = false, sync = false, drained = false, done = false;
      int crd[10];
      std::fill(crd, crd + 10, -1);
      for (auto& entry : b.phy.sb_log[d]) {
        uint32_t m = entry.second;
        unsigned type = m >> 28;
        uint32_t payload_bits = m & 0xffffff;
        if (type == 1) {
          param = true;
          if ((payload_bits & 1) != uint32_t(d) || ((payload_bits >> 2) & 0xf) != 1 || !((payload_bits >> 6) & 1))
            b.fail("%s PARAM 0x%08x has a wrong role, version or x16 bit", d ? "home" : "host", m);
          peer_seen |= (payload_bits >> 1) & 1;
        } else if (type == 2) {
          sync = true;
        } else if (type == 3) {
          drained = true;
        } else if (type == 4) {
          crd[payload_bits & 0xf] = int((payload_bits >> 4) & 0x1ff);
        } else if (type == 5) {
          done = true;
        } else if (type == 0 || type > 9) {
          b.fail("%s sent sideband message 0x%08x of unknown type", d ? "home" : "host", m);
        }
      }
      b.say("%s sideband: %zu messages, PARAM %d (peer seen %d), SEQ_SYNC %d, DRAINED %d, CRD_DONE %d",
            d ? "home" : "host", b.phy.sb_log[d].size(), param, peer_seen, sync, drained, done);
      if (!param || !peer_seen || !sync || !drained || !done)
        b.fail("%s skipped part of the initialization exchange", d ? "home" : "host");
      for (int p = 0; p < 10; ++p) {
        int want = advertised(p, d == HOME);
        if ((want != 0 || crd[p] >= 0) && crd[p] != want)
          b.fail("%s advertised %d entries for pool %d, the specification gives %d", d ? "home" : "host", crd[p], p,
                 want);
      }
    }
  }

  // Some traffic over the fresh link
  std::vector<uint64_t> lines = line_pool(b.rng, 32);
  random_traffic(b, lines, 200);
  b.drain();
}

// Every opcode with every allowed tag op, and snoops of each kind
inline void test_directed(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  uint64_t base = 0x123400;
  auto tags_of = [&](uint64_t laddr) { return b.ref.mem.at(laddr).tags; };
  auto make = [](uint8_t op, uint64_t laddr, uint8_t tagop) {
    Req r;
    r.op = op;
    r.laddr = laddr;
    r.tagop = tagop;
    r.gmask = 0xf;
    return r;
  };
  int steps = 0;
  auto run = [&](Req r, const char* what) {
    ++steps;
    b.say("directed %d: %s", steps, what);
    one_request(b, r);
  };

  for (int variant = 0; variant < 2; ++variant) {
    uint64_t line = base + uint64_t(variant) * 0x40;
    for (uint8_t op : {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_RD_CUR}) {
      run(make(op, line, TAGOP_NONE), "read, no tag op");
      run(make(op, line, TAGOP_FETCH), "read with fetch");

      // Store one tag in every granule, then check it
      Req t = make(REQ_WR_TAGS, line, TAGOP_STORE);
      t.atag = uint16_t(0x1111 * (5 + op));
      run(t, "tag store of all granules");
      Req c = make(op, line, TAGOP_CHECK);
      c.ptag = uint8_t(5 + op);
      run(c, "read with a passing check");
      c.ptag = uint8_t((5 + op) ^ 0x9);
      run(c, "read with a failing check");
      c.gmask = 0x4;
      c.ptag = uint8_t(5 + op);
      run(c, "read with a passing check of one granule");
    }

    // Full and partial writes with each tag op
    Req w = make(REQ_WR_LINE, line, TAGOP_NONE);
    w.mask = ~0ull;
    w.data = b.rng.line();
    run(w, "full write");
    w.mask = 0x00ff00000000ff01ull;
    w.gmask = mask_granules(w.mask);
    w.data = b.rng.line();
    run(w, "partial write");
    w.mask = ~0ull;
    w.gmask = 0xf;
    w.tagop = TAGOP_STORE;
    w.atag = 0xa5c3;
    w.data = b.rng.line();
    run(w, "full write with tag store");
    w.mask = 0xffff0000ull;
    w.gmask = 0x2;
    w.atag = 0x00e0;
    w.data = b.rng.line();
    run(w, "partial write with tag store of granule 1");
    w.tagop = TAGOP_CHECK;
    w.mask = ~0ull;
    w.gmask = 0xf;
    w.atag = 0;
    uint16_t tags = tags_of(line);
    w.gmask = 0x2;
    w.ptag = uint8_t((tags >> 4) & 0xf);
    w.data = b.rng.line();
    run(w, "full write with a passing check");
    w.ptag ^= 0x3;
    w.data = b.rng.line();
    run(w, "full write with a failing check, suppressed");
    w.mask = 0x8000000000000001ull;
    w.gmask = 0x9;
    w.data = b.rng.line();
    run(w, "partial write with a failing check, suppressed");
    Req t = make(REQ_WR_TAGS, line, TAGOP_STORE);
    t.gmask = 0x6;
    t.atag = 0x7bd2;
    run(t, "tag store of granules 1 and 2");
    run(make(REQ_RD_CUR, line, TAGOP_FETCH), "read back with fetch");
    run(make(REQ_EVICT, line, TAGOP_NONE), "evict");
  }

  // Two requests a cycle on both lanes
  for (int i = 0; i < 8; ++i) {
    Req r = make(i % 2 ? REQ_RD_CUR : REQ_WR_LINE, base + 0x100 + uint64_t(i), TAGOP_NONE);
    r.mask = ~0ull;
    r.data = b.rng.line();
    if (r.op != REQ_WR_LINE) r.data = Line{};
    if (r.op != REQ_WR_LINE) r.mask = 0;
    b.host.issue(r);
  }
  b.run_until([&] { return b.host.idle(); }, 20000, "paired requests");

  // Snoops against an absent, a shared, a unique and a modified line
  uint64_t snoop_line = base + 0x200;
  for (uint8_t op : {SNP_INV, SNP_SHARED, SNP_CUR}) {
    for (int state = 0; state < 4; ++state) {
      b.host.cache.erase(snoop_line);
      if (state == 1) run(make(REQ_RD_SHARED, snoop_line, TAGOP_NONE), "read to hold the line");
      if (state >= 2) run(make(REQ_RD_UNIQUE, snoop_line, TAGOP_FETCH), "read for ownership");
      if (state == 3 && b.host.cache.count(snoop_line)) {
        b.host.cache[snoop_line].state = 3;
        b.host.cache[snoop_line].data = b.rng.line();
      }
      b.say("directed snoop op %u with the line %s", op,
            state == 0 ? "absent" : state == 1 ? "shared" : state == 2 ? "unique" : "modified");
      uint64_t answered = b.mc.snoops_answered;
      b.mc.issue_snoop(op, snoop_line, b.epoch);
      b.run_until([&] { return b.mc.snoops_answered > answered; }, 20000, "a snoop answer");
    }
  }
  b.drain();
}

// Long random mix with backpressure everywhere
inline void test_random(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.6 + 0.3 * double(b.rng.below(2)));
  b.mc.lat_min = 1;
  b.mc.lat_max = 40;
  std::vector<uint64_t> lines = line_pool(b.rng, 48);
  b.mc.snoop_lines.assign(lines.begin(), lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  random_traffic(b, lines, uint64_t(30000 * o.scale));
  b.mc.snoop_rate = 0;
  b.drain();
}

// Show one held message at a flit phase and measure its port to PHY and last half to port cycles
inline void measure_latency(Bench& b, Figures& fig, const char* name, int die, int channel, int kind, int phase,
                            double& show_rate, int id) {
  b.first_valid.clear();
  b.take_cycle.erase({channel, id});
  for (int i = 0; i < 8; ++i) {
    if (b.phy.next_half(die) == phase) break;
    b.step();
  }
  show_rate = 1.0;
  b.step();
  show_rate = 0;
  std::pair<int, int> key{channel, id};
  if (!b.run_until([&] { return b.first_valid.count(key) != 0; }, 3000, name)) return;
  uint64_t take = b.take_cycle[key];
  const FlitMsg* found = nullptr;
  for (const FlitMsg& m : b.phy.monitor[die].log)
    if (m.kind == kind && m.id == id && m.announce_cycle >= take) {
      found = &m;
      break;
    }
  if (!found || !found->complete) {
    b.fail("no transmitted flit carries the %s with id %d", name, id);
    return;
  }
  int tx = int(found->announce_cycle - take);
  int rx = int(b.first_valid[key] - (found->complete_cycle + 1 + uint64_t(b.phy.cfg.latency)));
  b.say("latency %-20s phase %d: port to PHY %d cycles, last half to port %d cycles", name, phase, tx, rx);
  fig.worst_tx = std::max(fig.worst_tx, tx);
  fig.worst_rx = std::max(fig.worst_rx, rx);
  b.run(100);
}

// Idle latency of every message kind at both flit phases
inline Figures test_latency(Bench& b, const TestOptions& o) {
  Figures fig;
  if (!power_on(b, o)) return fig;
  b.phy.monitor[0].keep_log = b.phy.monitor[1].keep_log = true;
  set_backpressure(b, 1.0);
  b.mc.hold_completions = true;
  b.run(500);

  // Hold every sender until the chosen cycle
  auto hold_all = [&] {
    b.host.req.show_rate = b.host.srsp.show_rate = b.host.sdat.show_rate = 0;
    b.mc.snp.show_rate = b.mc.cmp.show_rate = b.mc.rdat.show_rate = 0;
  };
  hold_all();

  struct Kind {
    const char* name;
    int die, channel, kind;
  };
  const Kind kinds[] = {
      {"request", HOST, Bench::CH_REQ, MK_C_REQ},          {"write, full line", HOST, Bench::CH_REQ, MK_C_WREQ},
      {"write, partial line", HOST, Bench::CH_REQ, MK_C_WREQ}, {"completion", HOME, Bench::CH_CMP, MK_C_RSP},
      {"read data", HOME, Bench::CH_RDAT, MK_C_DAT},       {"snoop", HOME, Bench::CH_SNP, MK_C_SNP},
      {"snoop response", HOST, Bench::CH_SRSP, MK_C_RSP},  {"snoop data", HOST, Bench::CH_SDAT, MK_C_DAT},
  };

  auto measure = [&](const Kind& k, int phase, double& show_rate, int id) {
    measure_latency(b, fig, k.name, k.die, k.channel, k.kind, phase, show_rate, id);
  };

  uint64_t line = 0x40000;
  for (int phase = 0; phase < 2; ++phase) {
    for (int variant = 0; variant < 3; ++variant) {
      Req r;
      r.laddr = line++;
      r.gmask = 0xf;
      r.op = variant == 0 ? REQ_RD_SHARED : REQ_WR_LINE;
      if (variant > 0) {
        r.data = b.rng.line();
        r.mask = variant == 1 ? ~0ull : 0x0000ffff0000ff00ull;
        r.gmask = variant == 1 ? 0xf : mask_granules(r.mask);
      }
      b.host.issue(r);
      int id = b.host.req.queue.back().msg.id;
      measure(kinds[variant], phase, b.host.req.show_rate, id);

      // Release the held completion
      b.run(50);
      b.mc.hold_completions = false;
      b.mc.tick(b.now, b.rng, b.epoch, false);
      b.mc.hold_completions = true;
      if (variant == 0) measure(kinds[4], phase, b.mc.rdat.show_rate, id);
      else measure(kinds[3], phase, b.mc.cmp.show_rate, id);
    }

    // Snoop answered without data, then one answered with data
    for (int with_data = 0; with_data < 2; ++with_data) {
      uint64_t laddr = line++;
      if (with_data) b.host.cache[laddr] = HostAgent::Cached{3, b.rng.line(), 0x1234};
      b.mc.issue_snoop(with_data ? SNP_INV : SNP_SHARED, laddr, b.epoch);
      int id = b.mc.snp.queue.back().msg.id;
      measure(kinds[5], phase, b.mc.snp.show_rate, id);
      b.run(20);
      if (with_data) measure(kinds[7], phase, b.host.sdat.show_rate, id);
      else measure(kinds[6], phase, b.host.srsp.show_rate, id);
    }
  }
  b.say("latency worst: port to PHY %d cycles (target 6), last half to port %d cycles (target 8)", fig.worst_tx,
        fig.worst_rx);
  set_backpressure(b, 1.0);
  b.mc.hold_completions = false;
  b.drain();
  return fig;
}

// Reads home to host with 256 outstanding
inline Figures test_throughput(Bench& b, const TestOptions& o, double error_rate) {
  Figures fig;
  b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = error_rate;
  if (!power_on(b, o)) return fig;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.mc.lat_min = b.mc.lat_max = 20;
  uint64_t next_line = 0x100000;
  auto feed = [&] {
    while (b.host.req.queue.size() < 4 && b.host.free_ids() > 0) {
      Req r;
      r.op = REQ_RD_SHARED;
      r.laddr = next_line++;
      r.gmask = 0xf;
      b.host.issue(r);
    }
  };
  uint64_t warm = 3000, window = uint64_t(40000 * std::max(0.25, o.scale));
  for (uint64_t i = 0; i < warm; ++i) {
    feed();
    b.step();
  }
  uint64_t start_lines = b.taken_rdat_lanes;
  for (uint64_t i = 0; i < window && b.errors <= b.max_errors; ++i) {
    feed();
    b.step();
    if (i % 2000 == 1999)
      b.say("throughput so far: %.3f lines per flit", double(b.taken_rdat_lanes - start_lines) * 2.0 / double(i + 1));
  }
  fig.lines_per_flit = double(b.taken_rdat_lanes - start_lines) * 2.0 / double(window);
  b.say("throughput: %.3f lines per flit at the host port (target 2.85), %llu errors injected", fig.lines_per_flit,
        (unsigned long long)(b.phy.injected[0] + b.phy.injected[1]));
  b.drain();
  return fig;
}

// Reset one die alone in mid-traffic
inline void test_reset(Bench& b, const TestOptions& o, int die) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.8);
  b.mc.lat_min = 1;
  b.mc.lat_max = 40;
  std::vector<uint64_t> lines = line_pool(b.rng, 32);
  b.mc.snoop_lines.assign(lines.begin(), lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  for (int round = 0; round < 4; ++round) {
    random_traffic(b, lines, uint64_t(1500 * o.scale));
    b.say("resetting the %s with %zu requests outstanding and %zu snoops open", die ? "home" : "host",
          b.host.outstanding.size(), b.mc.open_snoops.size());
    b.reset_die(die, 40 + int(b.rng.below(40)));
    if (!b.run_until([&] { return !b.window_open; }, 80000, "the link to come back after the reset")) return;
  }
  random_traffic(b, lines, 600);
  b.mc.snoop_rate = 0;
  b.drain();
}

// A transfer at every input port in the first cycle a port can take it
inline void test_first_cycle(Bench& b, const TestOptions& o) {
  b.start();
  set_backpressure(b, 1.0);
  b.host.req.show_rate = 0;
  b.mc.snp.show_rate = 0;
  b.release_at[HOST] = b.release_at[HOME] = 5;
  b.poll = false;
  Req r;
  r.op = REQ_RD_UNIQUE;
  r.laddr = 0x777;
  r.gmask = 0xf;
  r.tagop = TAGOP_FETCH;

  // Offer at the fifth edge after release, and wait for the link
  auto offer = [&](int die, const char* when) {
    uint64_t release = b.release_at[die];
    uint64_t fifth = release + 4;

    // Register read with its access phase at the fifth edge
    b.run_until([&] { return b.now >= release + 3; }, 100, "the setup cycle");
    b.apb[die].read(0x000, [&b, die, when, fifth](uint32_t v, bool err) {
      b.say("%s: %s ID register read 0x%08x completed at cycle %llu (fifth edge %llu)", when, die ? "home" : "host", v,
            (unsigned long long)b.now, (unsigned long long)fifth);
      if (err || (v >> 16) != 0x0D2D || (v & 1) != uint32_t(die))
        b.fail("ID register of the %s reads 0x%08x", die ? "home" : "host", v);
      if (b.now != fifth) b.fail("register access completed at edge %llu, not the fifth edge after release",
                                 (unsigned long long)(b.now - fifth + 5));
    });
    b.step();
    if (die == HOST) {
      b.host.issue(r);
      b.host.req.show_rate = 1.0;
    } else {
      b.mc.issue_snoop(SNP_SHARED, 0x778, b.epoch);
      b.mc.snp.show_rate = 1.0;
    }
    b.poll = true;
    std::pair<int, int> key = die == HOST ? std::make_pair(int(Bench::CH_REQ), int(b.host.req.queue.back().msg.id))
                                          : std::make_pair(int(Bench::CH_SNP), int(b.mc.snp.queue.back().msg.id));
    b.take_cycle.erase(key);
    b.run_until([&] { return b.take_cycle.count(key) != 0; }, 80000, "the offered transfer to be taken");
    if (!b.take_cycle.count(key)) return;
    uint64_t taken = b.take_cycle[key];
    b.say("%s: %s port took the transfer offered at cycle %llu (fifth edge) at cycle %llu", when,
          die ? "home mc_snp" : "host rq_req", (unsigned long long)fifth, (unsigned long long)taken);
    if (taken != fifth)
      b.fail("%s: %s first accepted at edge %llu after release, the specification gives the fifth", when,
             die ? "mc_snp" : "rq_req", (unsigned long long)(taken - release + 1));
  };
  offer(HOST, "power on");
  b.run_until([&] { return b.both_active(); }, 60000, "both links active");
  b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 20000, "first transfers to complete");
  b.say("power-on transfers complete");

  for (int die : {HOST, HOME}) {
    b.host.req.show_rate = 0;
    b.mc.snp.show_rate = 0;
    b.poll = false;
    b.reset_die(die, 30);
    offer(die, die ? "home reset" : "host reset");
    b.run_until([&] { return !b.window_open; }, 80000, "the link after the reset");
    b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 20000, "first transfers to complete");
  }
  (void)o;
  b.drain();
}

// Long stalls at every consumer, then release at full rate
inline void test_stall(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  b.mc.lat_min = 1;
  b.mc.lat_max = 10;
  std::vector<uint64_t> lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(lines.begin(), lines.begin() + 16);
  b.mc.snoop_rate = 0.3;
  for (int round = 0; round < 6; ++round) {
    set_backpressure(b, 1.0);
    if (round % 2 == 0) {
      b.mc.req_ready = b.mc.srsp_ready = b.mc.sdat_ready = 0;
    } else {
      b.host.snp_ready = b.host.cmp_ready = b.host.rdat_ready = 0;
    }
    b.say("stalling the %s consumers", round % 2 ? "host" : "home");
    random_traffic(b, lines, uint64_t(200 * o.scale));
    b.run(3000);
    b.say("releasing the stall");
    set_backpressure(b, 1.0);
    random_traffic(b, lines, uint64_t(1500 * o.scale));
  }
  b.mc.snoop_rate = 0;
  b.drain();
}

// Software link reset in mid-traffic, neither die reset
inline void test_link_reset(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.8);
  b.mc.lat_min = 1;
  b.mc.lat_max = 40;
  std::vector<uint64_t> lines = line_pool(b.rng, 32);
  b.mc.snoop_lines.assign(lines.begin(), lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  for (int round = 0; round < 4; ++round) {
    random_traffic(b, lines, uint64_t(1500 * o.scale));
    int die = round & 1;
    b.say("software link reset at the %s with %zu requests outstanding and %zu snoops open", die ? "home" : "host",
          b.host.outstanding.size(), b.mc.open_snoops.size());
    b.apb[die].write(0x004, 0x2);
    b.open_window(die);
    if (!b.run_until([&] { return !b.window_open; }, 80000, "the link to come back after the link reset")) return;
  }
  random_traffic(b, lines, uint64_t(1500 * o.scale));
  b.mc.snoop_rate = 0;
  b.drain();
}

// PHY retrains in mid-traffic with a slow sideband
inline void test_retrain(Bench& b, const TestOptions& o, int sb_latency) {
  b.phy.cfg.sb_latency = sb_latency;
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 30;
  std::vector<uint64_t> lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(lines.begin(), lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  for (int round = 0; round < 6; ++round) {
    random_traffic(b, lines, uint64_t(1500 * o.scale));
    b.say("PHY retrains on its own with %zu requests outstanding", b.host.outstanding.size());
    b.phy.force_retrain(b.now);
  }
  random_traffic(b, lines, uint64_t(800 * o.scale));
  b.mc.snoop_rate = 0;
  b.drain();
}

// Corrupted flits both ways, with traffic
inline void test_errors(Bench& b, const TestOptions& o, double rate) {
  b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = rate;
  b.phy.cfg.error_flits[0] = {3000, 3001, 3005};
  b.phy.cfg.error_flits[1] = {3000, 3002, 3003};
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 10;
  b.mc.lat_max = 30;
  std::vector<uint64_t> lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(lines.begin(), lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  random_traffic(b, lines, uint64_t(30000 * o.scale));
  b.mc.snoop_rate = 0;
  b.drain();
}

}  // namespace qd
