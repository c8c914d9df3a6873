// AXI and stream tests across link events

#pragma once

#include "qd_tests_axi.h"
#include "qd_tests_axi_attr.h"
#include "qd_tests_axi_excl.h"
#include "qd_tests_lp.h"

namespace qd {

inline size_t axi_outstanding(const AxiUnit& axi) {
  return axi.manager[0].outstanding() + axi.manager[1].outstanding();
}

inline size_t stream_outstanding(const StreamUnit& st) {
  return st.expect[0].size() + st.expect[1].size() + st.source[0].packets.size() + st.source[1].packets.size();
}

// Long INCR reads from one die with the link to themselves, in R beats a cycle at its subordinate port
inline double axi_read_rate(Bench& b, AxiUnit& axi, int die, uint64_t window) {
  const uint64_t warm = 1500;
  axi.memory[1 - die].lat_min = axi.memory[1 - die].lat_max = 20;
  uint64_t page = 0, start_beats = 0, start = 0;
  for (uint64_t i = 0; i < window + warm && b.errors <= b.max_errors; ++i) {
    while (axi.manager[die].outstanding() < 32) {
      Burst bu{uint8_t(page % 64), AXI_WINDOW[1 - die] + 0x6000000 + (page % 1024) * 4096, 127, 5, BURST_INCR};
      ++page;
      if (!axi.issue(die, make_txn(b.rng, false, bu))) break;
    }
    if (i == warm) {
      start_beats = axi.manager[die].r_beats;
      start = b.now;
    }
    b.step();
  }
  double rate = double(axi.manager[die].r_beats - start_beats) / double(std::max<uint64_t>(1, b.now - start));
  b.run_until([&] { return axi.idle(); }, 40000, "the read rate run to finish");
  return rate;
}

// WRAP bursts that start at every beat, WRAP of two that wraps, and empty and sparse strobes on every burst type
inline void test_axi_burst_edges(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  for (int d = 0; d < 2; ++d) {
    uint64_t page = AXI_WINDOW[1 - d] + 0x200000;
    int count = 0;
    auto both = [&](Burst bu, int style) {
      bu.id = uint8_t(count++ % 64);
      if (!axi_one(b, axi, d, make_txn(b.rng, true, bu, style))) return;
      axi_one(b, axi, d, make_txn(b.rng, false, bu));
    };

    b.say("%s to %s: WRAP of 2, 4, 8 and 16 beats from the second and the last beat of the window, every size",
          die_name(d), die_name(1 - d));
    for (uint8_t size = 0; size <= 5; ++size) {
      for (uint8_t len : {1, 3, 7, 15}) {
        uint64_t bytes = 1ull << size;
        uint64_t span = (uint64_t(len) + 1) * bytes;
        uint64_t lower = page + 2 * span;
        both(Burst{0, lower + bytes, len, size, BURST_WRAP}, 3);
        both(Burst{0, lower + span * 4 + uint64_t(len) * bytes, len, size, BURST_WRAP}, 3);
      }
      page += 4096;
    }

    b.say("%s to %s: WRAP of 16 full beats from every beat of the window", die_name(d), die_name(1 - d));
    for (int start = 0; start < 16; ++start)
      both(Burst{0, page + 512 * uint64_t(start % 8) + 32 * uint64_t(start), 15, 5, BURST_WRAP}, 3);
    page += 4096;

    b.say("%s to %s: empty and sparse strobes on FIXED, INCR and WRAP bursts, narrow and full", die_name(d),
          die_name(1 - d));
    for (int style : {2, 1})
      for (uint8_t size : {0, 2, 5}) {
        uint64_t bytes = 1ull << size;
        both(Burst{0, page + 0x100 + 3 * bytes, 7, size, BURST_FIXED}, style);
        both(Burst{0, page + 0x400 + (size ? 1 : 0), 11, size, BURST_INCR}, style);
        both(Burst{0, page + 0x800 + 5 * bytes, 7, size, BURST_WRAP}, style);
        page += 4096;
      }

    b.say("%s to %s: narrow and unaligned bursts that end on a 4 KB boundary", die_name(d), die_name(1 - d));
    both(Burst{0, page + 4095, 0, 0, BURST_INCR}, 0);
    both(Burst{0, page + 4096 + 4096 - 256, 255, 0, BURST_INCR}, 3);
    both(Burst{0, page + 2 * 4096 + 4096 - 33, 1, 5, BURST_INCR}, 3);
    both(Burst{0, page + 3 * 4096 + 4096 - 7, 1, 2, BURST_INCR}, 3);
    page += 4 * 4096;
  }
  axi_summary(b, axi, nullptr);
  (void)o;
  b.drain();
}

// Traffic both ways under flit errors through a degrade to x8 and back, with a retrain at x8, and the read beat rate
// at each width
inline AxiOutcome test_axi_degrade(Bench& b, const TestOptions& o) {
  AxiOutcome out;
  if (!power_on(b, o)) {
    ++out.missed;
    return out;
  }
  StreamUnit st(b);
  AxiUnit axi(b);
  AxiTraffic t(axi);
  t.stream = &st;
  t.on = false;
  t.stream_rate[0] = t.stream_rate[1] = 0.08;
  t.unsupported_rate = 0.01;
  Traffic coherent;
  coherent.lines = line_pool(b.rng, 64);
  coherent.rate = 0.2;
  coherent.on = false;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 30;
  const uint64_t window = uint64_t(4000 * std::max(0.5, o.scale));
  const uint64_t span = uint64_t(4000 * o.scale);
  clear_counters(b);

  // Measure reads at x16
  double x16 = axi_read_rate(b, axi, HOST, window);
  b.say("host AXI reads at x16: %.3f R beats a cycle", x16);

  // Start the mix, with one flit in 500 corrupted each way while it runs
  auto mix = [&](bool on) {
    t.on = coherent.on = on;
    b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = on ? 2e-3 : 0.0;
    axi_backpressure(axi, &st, on ? 0.9 : 1.0);
    for (int d = 0; d < 2; ++d) {
      axi.memory[d].lat_min = 2;
      axi.memory[d].lat_max = 40;
    }
  };
  auto quiesce = [&] {
    mix(false);
    return b.run_until([&] { return axi.idle() && st.idle() && b.host.idle() && b.mc.idle(); }, 60000,
                       "the traffic to finish");
  };
  auto change = [&](bool x8, bool width) {
    uint64_t falls = b.phy.retrains;
    b.say("PHY retrains %s with %zu AXI transactions and %zu stream packets outstanding",
          width ? (x8 ? "to x8" : "to x16") : "at the same width", axi_outstanding(axi), stream_outstanding(st));
    if (width) b.phy.degrade(b.now, x8);
    else b.phy.force_retrain(b.now);
    bool ok = wait_relinked(b, &coherent, falls, 40000, [&] { t.tick(b); });
    if (ok && b.phy.width_x8 != x8) b.fail("the link came back at %s", b.phy.width_x8 ? "x8" : "x16");
    return ok;
  };
  mix(true);
  run_mixed(b, t, &coherent, span);

  // Degrade in mid-traffic, run at x8 and retrain there
  if (!change(true, true)) return out;
  uint64_t done_before = axi.completed_txns, beats_before = st.delivered_beats[0] + st.delivered_beats[1];
  run_mixed(b, t, &coherent, span);
  if (!change(true, false)) return out;
  run_mixed(b, t, &coherent, span / 2);
  b.say("at x8: %llu AXI transactions completed, %llu stream beats delivered",
        (unsigned long long)(axi.completed_txns - done_before),
        (unsigned long long)(st.delivered_beats[0] + st.delivered_beats[1] - beats_before));
  if (axi.completed_txns == done_before || st.delivered_beats[0] + st.delivered_beats[1] == beats_before)
    b.fail("no AXI transaction or no stream beat completed at x8");

  // Measure reads at x8
  if (!quiesce()) return out;
  double x8 = axi_read_rate(b, axi, HOST, window);
  b.say("host AXI reads at x8: %.3f R beats a cycle", x8);

  // Return to x16 in mid-traffic
  mix(true);
  run_mixed(b, t, &coherent, span / 2);
  if (!change(false, true)) return out;
  run_mixed(b, t, &coherent, span);
  mix(false);
  b.drain(60000);

  // The width changes must not have cost a link reset
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) break;
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
  }
  axi_summary(b, axi, &st);
  char text[160];
  snprintf(text, sizeof text, "AXI read beats a cycle at x8 %.3f against %.3f at x16 (%.2f, for information)", x8, x16,
           x16 > 0 ? x8 / x16 : 0.0);
  out.note = text;
  return out;
}

// Reads and writes from both dies that the memories hold for hundreds of cycles, and packets both ways
inline void lp_load(Bench& b, AxiUnit& axi, StreamUnit& st, uint64_t& page, int bursts) {
  for (int d = 0; d < 2; ++d) {
    for (int i = 0; i < bursts; ++i) {
      Burst bu = random_burst(b.rng, AXI_WINDOW[1 - d] + 0x7000000 + (page++ % 512) * 4096, 1, false);
      axi.issue(d, make_txn(b.rng, i % 2 == 0, bu));
    }
    for (int i = 0; i < 2; ++i) {
      std::vector<uint8_t> packet(size_t(1 + b.rng.below(400)));
      for (auto& byte : packet) byte = uint8_t(b.rng.bits());
      st.send(d, packet);
    }
  }
}

// Every address and stream beat offered has been taken
inline bool lp_ports_taken(Bench& b, AxiUnit& axi, StreamUnit& st) {
  bool ok = b.run_until(
      [&] {
        for (int d = 0; d < 2; ++d)
          if (!axi.manager[d].aw_queue.empty() || !axi.manager[d].ar_queue.empty() || !st.source[d].idle())
            return false;
        return true;
      },
      10000, "the AXI addresses and stream beats to be taken");

  // Stay quiet past the 64 cycles after which a die counts as calm
  b.run(100);
  return ok;
}

// Offer one transfer at a closed request port of a die
inline void lp_offer(Bench& b, AxiUnit& axi, StreamUnit& st, int die, int kind, uint64_t& page) {
  static const char* names[3] = {"an AXI read", "an AXI write", "a stream packet"};
  b.say("%s arrives at the %s's closed port", names[kind], die_name(die));
  Burst bu{uint8_t(40 + kind), AXI_WINDOW[1 - die] + 0x7800000 + (page++ % 512) * 4096 + 0x40, 3, 5, BURST_INCR};
  if (kind < 2) axi.issue(die, make_txn(b.rng, kind == 1, bu));
  else st.send(die, std::vector<uint8_t>(200, uint8_t(page)));
}

// Low power entered and left with AXI bursts and packets outstanding from both dies
inline void test_lp_axi(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  uint64_t page = 0;
  set_backpressure(b, 1.0);

  // Refused while the peer's AXI subordinate or stream input takes requests
  for (int asker : {HOST, HOME}) {
    int peer = 1 - asker;
    bool use_stream = asker == HOME;
    b.say("the %s asks for low power while the %s's %s takes requests", die_name(asker), die_name(peer),
          use_stream ? "stream input" : "AXI subordinate");
    uint64_t done = axi.completed_txns, beats = st.delivered_beats[asker];
    auto feed = [&] {
      if (use_stream) {
        while (st.source[peer].packets.size() < 3) st.send(peer, std::vector<uint8_t>(300, uint8_t(b.now)));
      } else {
        while (axi.manager[peer].ar_queue.size() < 2) {
          Burst bu{uint8_t(page % 64), AXI_WINDOW[asker] + 0x7400000 + (page % 512) * 4096, 3, 5, BURST_INCR};
          ++page;
          if (!axi.issue(peer, make_txn(b.rng, false, bu))) break;
        }
      }
    };
    for (int i = 0; i < 500; ++i) {
      feed();
      b.step();
    }
    b.apb[asker].write(QD_REG_LP_CTRL, QD_LP_CTRL_REQUEST);
    for (int i = 0; i < 800; ++i) {
      feed();
      b.step();
    }
    expect_lp_result(b, asker, QD_LP_REFUSED);
    if (use_stream ? st.delivered_beats[asker] == beats : axi.completed_txns == done)
      b.fail("the %s's traffic stopped while the %s asked for low power", die_name(peer), die_name(asker));
    if (!b.run_until([&] { return axi.idle() && st.idle(); }, 20000, "the peer's traffic to finish")) return;
  }

  // Drains that must wait for open bursts, held write responses and stalled stream outputs
  for (int d = 0; d < 2; ++d) {
    axi.memory[d].lat_min = 200;
    axi.memory[d].lat_max = 600;
    axi.memory[d].b_show = axi.memory[d].r_show = 0.5;
  }
  const int rounds = int(std::max(4.0, 8 * o.scale));
  int held_b_rounds = 0;
  for (int round = 0; round < rounds && b.errors <= b.max_errors; ++round) {
    int asker = round % 2 ? HOME : HOST;

    // Hold both stream outputs until the request, so that packets wait there through the drain
    st.sink_ready[0] = st.sink_ready[1] = 0;
    lp_load(b, axi, st, page, 8);
    if (!lp_ports_taken(b, axi, st)) return;
    size_t bursts = axi_outstanding(axi), packets = stream_outstanding(st);
    size_t held_b = axi.memory[0].open_writes + axi.memory[1].open_writes;
    held_b_rounds += held_b != 0;
    b.say("round %d: %zu AXI bursts, %zu line writes waiting for their B at the manager ports and %zu packets "
          "outstanding",
          round, bursts, held_b, packets);
    if (bursts == 0) b.fail("no AXI burst was outstanding at the request, so the drain's wait is not tested");
    if (packets == 0) b.fail("no stream packet was outstanding at the request");

    // Ask by software, or in some rounds by the idle timer
    bool by_timer = round % 6 == 1;
    if (by_timer) {
      b.say("the %s's idle timer asks for low power after 300 quiet cycles", die_name(asker));
      reg_write(b, asker, QD_REG_LP_IDLE, 300);
    } else {
      request_lp(b, asker);
    }
    st.sink_ready[0] = st.sink_ready[1] = 0.2;

    // A request at a closed port in the drain abandons it every third round
    if (round % 3 == 2) {
      if (!b.run_until([&] { return both_in(b, QD_LS_LP_DRAIN); }, 5000, "both dies draining")) return;
      int die = int(b.rng.below(2));
      lp_offer(b, axi, st, die, int(b.rng.below(3)), page);
      if (!b.run_until([&] { return axi.idle() && st.idle(); }, 30000, "the traffic of the abandoned drain")) return;
      expect_lp_result(b, die, QD_LP_PORT);
      expect_lp_result(b, 1 - die, QD_LP_PEER);
      if (!b.run_until([&] { return b.both_active(); }, 20000, "both links active")) return;
      continue;
    }

    // Low power only once nothing is outstanding on either die
    if (!wait_low_power(b, 30000)) return;
    if (by_timer) reg_write(b, asker, QD_REG_LP_IDLE, 0);
    b.say("both dies in low power");
    if (!axi.idle() || !st.idle())
      b.fail("low power entered with %zu AXI bursts and %zu stream packets outstanding", axi_outstanding(axi),
             stream_outstanding(st));
    for (int d = 0; d < 2; ++d) expect_lp_result(b, d, QD_LP_ENTERED);
    expect_silent(b, 300);

    // Wake by a transfer at a closed port, or by software
    uint64_t falls = b.phy.retrains;
    int how = round % 4;
    int waker = int(b.rng.below(2));
    if (how < 3) {
      lp_offer(b, axi, st, waker, how, page);
    } else {
      b.say("software wakes the %s", die_name(waker));
      reg_write(b, waker, QD_REG_LP_CTRL, QD_LP_CTRL_WAKE);
    }
    if (!wait_relinked(b, nullptr, falls)) return;
    if (!b.run_until([&] { return axi.idle() && st.idle(); }, 30000, "the waking transfer to complete")) return;
    for (int d = 0; d < 2; ++d) expect_lp_result(b, d, QD_LP_WOKEN);
  }
  if (held_b_rounds == 0) b.fail("no request found a write waiting for its B at a manager port");
  axi_summary(b, axi, &st);
  b.drain(60000);
}

// After a link reset, AR waits for the reads taken before it and AW for the writes, each on its own
inline void test_axi_reset_reopen(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  AxiUnit axi(b);
  uint64_t page = 0;
  auto next_page = [&](int die) { return AXI_WINDOW[1 - die] + 0x7c00000 + (page++ % 512) * 4096; };
  auto link_reset = [&](int die) {
    b.say("software link reset at the %s", die_name(die));
    b.apb[die].write(QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET);
    b.open_window(die);
    return wait_window(b, nullptr);
  };

  // Note the cycle of the first handshake of the new AR and the new AW
  uint64_t ar_before = 0, aw_before = 0, ar_at = 0, aw_at = 0;
  auto watch = [&](int die) {
    AxiManager& m = axi.manager[die];
    if (!ar_at && m.ar_count != ar_before) ar_at = b.now - 1;
    if (!aw_at && m.aw_count != aw_before) aw_at = b.now - 1;
  };
  auto step_watching = [&](int die, int cycles) {
    for (int i = 0; i < cycles && b.errors <= b.max_errors; ++i) {
      b.step();
      watch(die);
    }
  };

  // Offer a new read and a new write
  auto offer_new = [&](int die) {
    AxiManager& m = axi.manager[die];
    ar_before = m.ar_count;
    aw_before = m.aw_count;
    ar_at = aw_at = 0;
    axi.issue(die, make_txn(b.rng, false, Burst{21, next_page(die), 3, 5, BURST_INCR}));
    axi.issue(die, make_txn(b.rng, true, Burst{22, next_page(die), 3, 5, BURST_INCR}, 0));
    b.say("  %s s_axi offers a new AR and AW at cycle %llu", die_name(die), (unsigned long long)b.now);
  };

  // Let exactly the given number of old R beats through, then stall R again
  auto take_r_beats = [&](int die, uint64_t count) {
    AxiManager& m = axi.manager[die];
    m.r_ready = 1.0;
    bool ok = b.run_until(
        [&] {
          watch(die);
          return m.r_beats >= count;
        },
        3000, "the old read's R beats");
    m.r_ready = 0;
    return ok;
  };

  for (int die : {HOST, HOME}) {
    AxiManager& m = axi.manager[die];
    int resetter = int(b.rng.below(2));

    // An old write whose W beats are held back keeps AW closed and leaves AR open
    b.say("%s: a 16-beat write is taken and its W beats held back across a link reset", die_name(die));
    m.w_show = 0;
    uint64_t aw_old = m.aw_count, w_old = m.w_beats;
    axi.issue(die, make_txn(b.rng, true, Burst{5, next_page(die), 15, 5, BURST_INCR}, 0));
    if (!b.run_until([&] { return m.aw_count > aw_old; }, 2000, "the old write's AW")) return;
    b.run(100);
    if (!link_reset(resetter)) return;
    b.run(200);
    uint64_t reads_done = m.r_count;
    offer_new(die);
    step_watching(die, 1500);
    b.say("  with the old W beats held: new AR taken at cycle %llu, new AW at %llu, %llu reads answered (0 for none)",
          (unsigned long long)ar_at, (unsigned long long)aw_at, (unsigned long long)(m.r_count - reads_done));
    if (!ar_at)
      b.fail("%s s_axi did not take a new AR in 1500 cycles while only a write from before the link reset was open",
             die_name(die));
    else if (m.r_count == reads_done)
      b.fail("%s s_axi did not answer the new read while the old write's W beats were held", die_name(die));
    if (aw_at)
      b.fail("%s s_axi took a new AW while a write from before the link reset waits for its W beats", die_name(die));

    // Release the old W beats and note the last one
    m.w_show = 1.0;
    uint64_t w_last_at = 0;
    if (!b.run_until(
            [&] {
              watch(die);
              if (!w_last_at && m.w_beats >= w_old + 16) w_last_at = b.now - 1;
              return ar_at && aw_at;
            },
            20000, "the new AR and AW to be taken"))
      return;
    b.say("  last old W beat at cycle %llu, new AW taken at %llu", (unsigned long long)w_last_at,
          (unsigned long long)aw_at);
    if (!w_last_at || aw_at <= w_last_at)
      b.fail("%s s_axi took the new AW before the old write's last W beat", die_name(die));
    if (!b.run_until([&] { return axi.idle(); }, 20000, "the bursts to finish")) return;

    // An old read with its R beats stalled keeps AR closed and leaves AW open. Its data is either received before
    // the link reset or cut by it
    for (bool received : {true, false}) {
      b.say("%s: an 8-beat read %s the link reset, with its R beats stalled", die_name(die),
            received ? "answered before" : "still at the far memory at");
      axi.memory[1 - die].lat_min = axi.memory[1 - die].lat_max = received ? 20 : 4000;
      m.r_ready = 0;
      uint64_t ar_far = axi.memory[1 - die].ar_count, r_far = axi.memory[1 - die].r_beats;
      uint64_t r_old = m.r_beats, errors_old = m.error_completions, writes_done = m.b_count;
      axi.issue(die, make_txn(b.rng, false, Burst{9, next_page(die), 7, 5, BURST_INCR}));
      bool ok = received ? b.run_until([&] { return axi.memory[1 - die].r_beats >= r_far + 8; }, 3000,
                                       "the far memory to answer the old read")
                         : b.run_until([&] { return axi.memory[1 - die].ar_count >= ar_far + 4; }, 3000,
                                       "the far memory to take the old read's lines");
      if (!ok) return;
      b.run(200);
      if (!link_reset(resetter)) return;
      b.run(200);

      // Take the received read's beats up to its last line, which starts at the seventh beat
      if (received && !take_r_beats(die, r_old + 6)) return;
      offer_new(die);
      step_watching(die, 1500);
      b.say("  with the old read open: new AR taken at cycle %llu, new AW at %llu, %llu writes answered",
            (unsigned long long)ar_at, (unsigned long long)aw_at, (unsigned long long)(m.b_count - writes_done));
      if (ar_at)
        b.fail("%s s_axi took a new AR while a read from before the link reset was open, %s", die_name(die),
               received ? "with the first beat of its last line not taken" : "with none of its SLVERR beats taken");
      if (!aw_at)
        b.fail("%s s_axi did not take a new AW in 1500 cycles while only a read from before the link reset was open",
               die_name(die));

      // Take the one beat that closes the old read and keep the rest stalled
      uint64_t closing = received ? r_old + 7 : r_old + 1;
      if (!take_r_beats(die, closing)) return;
      uint64_t closed_at = b.now - 1;
      step_watching(die, 1500);
      b.say("  old read closed by its beat %llu at cycle %llu, new AR taken at %llu with the later beats stalled",
            (unsigned long long)(closing - r_old), (unsigned long long)closed_at, (unsigned long long)ar_at);
      if (ar_at && ar_at < closed_at)
        b.fail("%s s_axi took the new AR before the old read closed", die_name(die));
      if (!ar_at)
        b.fail("%s s_axi did not take a new AR in 1500 cycles after %s of a read from before the link reset was "
               "taken",
               die_name(die), received ? "the first beat of the last line" : "the first SLVERR beat");
      m.r_ready = 1.0;
      if (!b.run_until([&] { return axi.idle(); }, 20000, "the bursts to finish")) return;
      uint64_t errored = m.error_completions - errors_old;
      b.say("  old read answered %s", errored ? "with SLVERR" : "normally");
      if (received && errored)
        b.fail("%s s_axi answered a read received before the link reset with SLVERR", die_name(die));
      if (!received && !errored) b.fail("%s s_axi answered a read cut by the link reset normally", die_name(die));
      axi.memory[1 - die].lat_min = 2;
      axi.memory[1 - die].lat_max = 30;
    }
  }
  axi_summary(b, axi, nullptr);
  b.drain(60000);
}

// First valid cycle of every AXI and stream output of one die since its release
class OutputProbe : public BenchUnit {
 public:
  enum Port { M_AW, M_W, M_AR, S_B, S_R, ST_OUT, PORTS };
  Bench& b;
  int die;
  uint64_t first[PORTS] = {};

  OutputProbe(Bench& bench, int which) : b(bench), die(which) { b.units.push_back(this); }
  ~OutputProbe() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }

  bool all_seen() const {
    for (uint64_t cycle : first)
      if (!cycle) return false;
    return true;
  }
  void drive(DieIo io[2], uint64_t now) override {
    (void)io;
    (void)now;
  }
  void sample(DieIo io[2], uint64_t now) override {
    if (b.rst[die]) return;
    const DieIo& p = io[die];
    bool valid[PORTS] = {p.m_axi.aw.valid, p.m_axi.w.valid, p.m_axi.ar.valid, p.s_axi.b.valid, p.s_axi.r.valid,
                         p.st_out.valid};
    for (int port = 0; port < PORTS; ++port)
      if (valid[port] && !first[port]) first[port] = now;
  }
};

// After a reset of either die, traffic offered on both sides from the first cycle out of reset, with every ready
// of the die's AXI and stream outputs high from that cycle, until each output has carried a transfer
inline void test_axi_first_cycle_out(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  static const char* names[OutputProbe::PORTS] = {"m_axi AW", "m_axi W", "m_axi AR", "s_axi B", "s_axi R", "st_out"};
  uint64_t page = 0;
  for (int die : {HOST, HOME}) {
    b.say("resetting the %s, with traffic offered on both sides from its first cycle out of reset", die_name(die));
    b.reset_die(die, 150);
    OutputProbe probe(b, die);
    uint64_t release = b.release_at[die];
    if (!b.run_until([&] { return b.now >= release; }, 1000, "the release")) return;

    // Offer transfers from both sides, and again from the peer whenever its last ones are done, since those the
    // peer takes before its own link reset are cut
    auto offer = [&](int side) {
      uint64_t base = AXI_WINDOW[1 - side] + 0x7e00000 + (page++ % 256) * 4096;
      axi.issue(side, make_txn(b.rng, true, Burst{30, base, 3, 5, BURST_INCR}, 3));
      axi.issue(side, make_txn(b.rng, false, Burst{31, base + 0x800, 3, 5, BURST_INCR}));
      st.send(side, std::vector<uint8_t>(size_t(130 + page % 64), uint8_t(page)));
    };
    offer(die);
    offer(1 - die);
    b.step();
    for (int port = 0; port < OutputProbe::PORTS; ++port)
      if (probe.first[port] == release)
        b.fail("%s %s is valid in the first cycle after reset", die_name(die), names[port]);
    bool ok = b.run_until(
        [&] {
          if (probe.all_seen() && axi.idle() && st.idle()) return true;
          if (!probe.all_seen() && axi.manager[1 - die].idle() && st.source[1 - die].idle()) offer(1 - die);
          return false;
        },
        20000, "a transfer at every output of the reset die");
    for (int port = 0; port < OutputProbe::PORTS; ++port)
      if (probe.first[port])
        b.say("  %s %s: first valid %llu cycles after release", die_name(die), names[port],
              (unsigned long long)(probe.first[port] - release));
      else
        b.say("  %s %s: never valid", die_name(die), names[port]);
    if (!ok) {
      for (int d = 0; d < 2; ++d)
        b.say("  %s s_axi: %zu AW and %zu AR waiting, %zu writes and %zu reads open; st_in %zu packets waiting",
              die_name(d), axi.manager[d].aw_queue.size(), axi.manager[d].ar_queue.size(), axi.manager[d].open_writes,
              axi.manager[d].open_reads, st.source[d].packets.size());
      return;
    }
    if (!b.run_until([&] { return !b.window_open; }, 80000, "the link after the reset")) return;
  }
  axi_summary(b, axi, &st);
  b.drain(60000);
}

inline bool axi_link_test_known(const std::string& name) {
  return name == "axi_burst_edges" || name == "axi_degrade" || name == "lp_axi" || name == "axi_reset_reopen" ||
         name == "axi_first_cycle_out" || axi_attr_test_known(name) || axi_excl_test_known(name);
}

inline AxiOutcome run_axi_link_test(Bench& b, const TestOptions& o, const std::string& name) {
  AxiOutcome out;
  if (name == "axi_burst_edges") test_axi_burst_edges(b, o);
  if (name == "axi_degrade") out = test_axi_degrade(b, o);
  if (name == "lp_axi") test_lp_axi(b, o);
  if (name == "axi_reset_reopen") test_axi_reset_reopen(b, o);
  if (name == "axi_first_cycle_out") test_axi_first_cycle_out(b, o);
  if (axi_attr_test_known(name)) run_axi_attr_test(b, o, name);
  if (axi_excl_test_known(name)) run_axi_excl_test(b, o, name);
  return out;
}

}  // namespace qd
