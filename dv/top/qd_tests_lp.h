// Low-power tests

#pragma once

#include "qd_tests_phy.h"

namespace qd {

inline unsigned lp_result(Bench& b, int die) {
  uint32_t v = 0;
  reg_read(b, die, QD_REG_LP_STATUS, v);
  return v & QD_LP_STATUS_RESULT_MASK;
}

inline const char* lp_result_name(unsigned r) {
  static const char* names[8] = {"none", "entered", "refused", "drain timeout", "port request", "peer", "woken", "?"};
  return names[r & 7];
}

inline void expect_lp_result(Bench& b, int die, unsigned want) {
  unsigned seen = lp_result(b, die);
  b.say("  %s LP_STATUS result %s", die_name(die), lp_result_name(seen));
  if (seen != want) b.fail("%s low-power result %s, expected %s", die_name(die), lp_result_name(seen), lp_result_name(want));
}

inline bool both_in(Bench& b, unsigned state) {
  return b.link_state[HOST] == int(state) && b.link_state[HOME] == int(state);
}

inline bool wait_low_power(Bench& b, uint64_t timeout = 20000) {
  return b.run_until([&] { return both_in(b, QD_LS_LP); }, timeout, "both dies in low power");
}

inline void request_lp(Bench& b, int die) {
  b.say("software asks the %s for low power", die_name(die));
  reg_write(b, die, QD_REG_LP_CTRL, QD_LP_CTRL_REQUEST);
}

// Nothing may be transmitted on the main band while both dies are in low power
inline void expect_silent(Bench& b, uint64_t cycles) {
  uint64_t before = b.phy.halves_tx[HOST] + b.phy.halves_tx[HOME];
  b.run(cycles);
  uint64_t sent = b.phy.halves_tx[HOST] + b.phy.halves_tx[HOME] - before;
  b.say("halves transmitted in %llu cycles of low power: %llu", (unsigned long long)cycles, (unsigned long long)sent);
  if (sent != 0) b.fail("%llu halves transmitted in low power", (unsigned long long)sent);
}

// Wait until neither agent shows a request, and then longer than the 64 cycles after which a die counts as calm
inline bool ports_quiet(Bench& b) {
  if (!b.run_until([&] { return !b.host.req.busy() && !b.mc.snp.busy(); }, 20000, "the request ports to go quiet"))
    return false;
  b.run(100);
  return true;
}

// Wake by the chosen means: 0 a host request, 1 software at the host, 2 software at the home, 3 a home snoop
inline int start_wake(Bench& b, int how) {
  Req r;
  r.op = REQ_RD_SHARED;
  r.laddr = 0x7a0000 + b.now % 4096;
  r.gmask = 0xf;
  switch (how) {
    case 0:
      b.say("a request arrives at the host's closed port");
      b.host.issue(r);
      return HOST;
    case 1:
      b.say("software wakes the host");
      reg_write(b, HOST, QD_REG_LP_CTRL, QD_LP_CTRL_WAKE);
      return HOST;
    case 2:
      b.say("software wakes the home");
      reg_write(b, HOME, QD_REG_LP_CTRL, QD_LP_CTRL_WAKE);
      return HOME;
    default:
      b.say("a snoop arrives at the home's closed port");
      b.mc.issue_snoop(SNP_SHARED, 0x7b0000 + b.now % 4096, b.epoch);
      return HOME;
  }
}

// Wake and wait for both links to come back through a retrain
inline bool wake(Bench& b, int how) {
  uint64_t falls = b.phy.retrains;
  start_wake(b, how);
  if (!wait_relinked(b, nullptr, falls)) return false;
  return b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 20000, "the waking request to complete");
}

// Entry under traffic from both dies, by software on either die and by the idle timer, and every kind of exit
inline void test_lp_entry_exit(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 60;
  Traffic t;
  t.lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 8);
  irq_setup(b, QD_IRQ_LP);
  for (int round = 0; round < 5; ++round) {
    int requester = round % 2 ? HOME : HOST;
    t.on = true;
    b.mc.snoop_rate = 0.05;
    run_with(b, t, 1500);
    t.on = false;
    b.mc.snoop_rate = 0;
    if (!ports_quiet(b)) return;
    b.say("round %d: %zu requests outstanding and %zu snoops open", round, b.host.outstanding.size(),
          b.mc.open_snoops.size());
    if (round == 4) {
      b.say("the host's idle timer asks for low power after 300 quiet cycles");
      reg_write(b, HOST, QD_REG_LP_IDLE, 300);
    } else {
      request_lp(b, requester);
    }
    if (!wait_low_power(b)) return;
    if (round == 4) reg_write(b, HOST, QD_REG_LP_IDLE, 0);
    b.say("both dies in low power");
    if (!b.host.idle() || !b.mc.idle()) b.fail("low power entered with traffic outstanding");
    expect_silent(b, 400);
    for (int d = 0; d < 2; ++d) {
      expect_lp_result(b, d, QD_LP_ENTERED);
      expect_irq_status(b, d, QD_IRQ_LP, 0);
      irq_clear(b, d);
    }
    if (!wake(b, round % 4)) return;
    for (int d = 0; d < 2; ++d) expect_lp_result(b, d, QD_LP_WOKEN);
  }
  b.drain();
}

// Both dies ask in the same cycle
inline void test_lp_both(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  Traffic t;
  t.lines = line_pool(b.rng, 32);
  for (int round = 0; round < 3; ++round) {
    run_with(b, t, 1000);
    t.on = false;
    if (!ports_quiet(b)) return;
    b.run(100);
    b.say("round %d: both dies ask for low power in the same cycle", round);
    b.apb[HOST].write(QD_REG_LP_CTRL, QD_LP_CTRL_REQUEST);
    b.apb[HOME].write(QD_REG_LP_CTRL, QD_LP_CTRL_REQUEST);
    if (!wait_low_power(b)) return;
    for (int d = 0; d < 2; ++d) expect_lp_result(b, d, QD_LP_ENTERED);
    expect_silent(b, 200);
    if (!wake(b, round)) return;
    t.on = true;
  }
  b.drain();
}

// A request while the peer streams: refused while the peer's ports are busy, and a drain that completes while the
// peer streams responses. Traffic must keep flowing.
inline void test_lp_peer_streams(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.mc.lat_min = 5;
  b.mc.lat_max = 20;
  Traffic t;
  t.lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 16);

  // The home's memory controller streams snoops while the host asks
  t.on = false;
  b.mc.snoop_rate = 0.8;
  for (int k = 0; k < 4; ++k) {
    uint64_t answered = b.mc.snoops_answered;
    b.run(500);
    request_lp(b, HOST);
    b.run(600);
    expect_lp_result(b, HOST, QD_LP_REFUSED);
    if (b.mc.snoops_answered == answered) b.fail("no snoop answered while the host asked for low power");
  }
  b.mc.snoop_rate = 0;

  // The host streams requests while the home asks
  t.on = true;
  t.rate = 1.0;
  for (int k = 0; k < 4; ++k) {
    uint64_t done = b.completed;
    run_with(b, t, 500);
    b.say("software asks the home for low power while the host streams requests");
    reg_write(b, HOME, QD_REG_LP_CTRL, QD_LP_CTRL_REQUEST);
    run_with(b, t, 600);
    expect_lp_result(b, HOME, QD_LP_REFUSED);
    if (b.completed == done) b.fail("no request completed while the home asked for low power");
  }

  // Many reads outstanding, then the host asks: the home streams read data through the drain
  t.on = false;
  b.mc.lat_min = b.mc.lat_max = 200;
  for (int i = 0; i < 200; ++i) {
    Req r;
    r.op = REQ_RD_SHARED;
    r.laddr = 0x7c0000 + uint64_t(i);
    r.gmask = 0xf;
    b.host.issue(r);
  }
  if (!ports_quiet(b)) return;
  b.say("%zu reads outstanding, the host asks for low power", b.host.outstanding.size());
  request_lp(b, HOST);
  if (!wait_low_power(b)) return;
  if (!b.host.idle() || !b.mc.idle()) b.fail("low power entered with traffic outstanding");
  for (int d = 0; d < 2; ++d) expect_lp_result(b, d, QD_LP_ENTERED);
  if (!wake(b, 0)) return;
  b.drain();
}

// Offer a request at each offset from first to 4 cycles around span after a low-power request, and count how the
// host's attempt ended. Returns false once the bench has failed.
inline bool sweep_lp_requests(Bench& b, uint64_t span, int first, uint64_t base, const char* waiting,
                              const char* expected, int& before, int& abandoned, int& woken) {
  for (int offset = first; offset <= 4; ++offset) {
    b.run(300);
    reg_write(b, HOST, QD_REG_LP_CTRL, QD_LP_CTRL_REQUEST);
    b.run(uint64_t(int64_t(span) + offset));
    Req r;
    r.op = REQ_RD_UNIQUE;
    r.laddr = base + uint64_t(offset + 10);
    r.gmask = 0xf;
    b.host.issue(r);
    uint64_t done = b.completed;
    if (!b.run_until([&] { return b.completed > done && b.host.idle() && b.mc.idle(); }, 20000, waiting))
      return false;
    // A request taken before the ports closed is drained, and low power follows
    b.run(300);
    unsigned result = lp_result(b, HOST);
    b.say("offset %d: the request completed, host result %s", offset, lp_result_name(result));
    if (result == QD_LP_ENTERED) {
      ++before;
      if (!wait_low_power(b) || !wake(b, 1)) return false;
    } else if (result == QD_LP_WOKEN) {
      ++woken;
    } else if (result == QD_LP_PORT) {
      ++abandoned;
    } else {
      b.fail("offset %d: host low-power result %s, %s", offset, lp_result_name(result), expected);
    }
    if (!b.run_until([&] { return b.both_active(); }, 20000, "both links active")) return false;
  }
  return true;
}

// A request at the host's port in every cycle around the one in which the drain completes
inline void test_lp_port_at_drain_end(Bench& b, const TestOptions& o) {
  b.phy.cfg.sb_ready_rate = 1.0;
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.run(200);

  // Measure the cycles from the request's register write to the host's last transmitted half
  reg_write(b, HOST, QD_REG_LP_CTRL, QD_LP_CTRL_REQUEST);
  uint64_t written = b.now, last = b.now;
  uint64_t halves = b.phy.halves_tx[HOST];
  b.run_until(
      [&] {
        if (b.phy.halves_tx[HOST] != halves) {
          halves = b.phy.halves_tx[HOST];
          last = b.now;
        }
        return both_in(b, QD_LS_LP) && b.now > last + 100;
      },
      20000, "both dies in low power");
  uint64_t span = last - written;
  b.say("the host sent its last half %llu cycles after the request was written", (unsigned long long)span);
  if (!wake(b, 1)) return;

  int woken = 0, abandoned = 0, before = 0;
  if (!sweep_lp_requests(b, span, -12, 0x7d0000, "the request offered at the end of the drain to complete",
                         "expected entered, woken or port request", before, abandoned, woken))
    return;
  b.say("requests taken before the ports closed %d times, drains abandoned by the request %d times, low power "
        "woken by it %d times", before, abandoned, woken);
  if (woken == 0 || abandoned == 0) b.fail("the offsets did not reach both sides of the end of the drain");
  b.drain();
}

// A request offered around the cycle in which the host's ports close for a drain. A request taken just before
// the ports close reaches the host's idle flags a cycle into the drain, and the drain must still wait for it.
inline void test_lp_port_at_drain_start(Bench& b, const TestOptions& o) {
  b.phy.cfg.sb_ready_rate = 1.0;
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.run(200);

  // Measure the cycles from the request's register write to the closing of the host's request port, which is
  // otherwise always ready here
  reg_write(b, HOST, QD_REG_LP_CTRL, QD_LP_CTRL_REQUEST);
  uint64_t written = b.now;
  if (!b.run_until([&] { return !b.io[HOST].rq_req.ready; }, 20000, "the host's request port to close")) return;
  uint64_t span = b.now - written;
  b.say("the host closed its request port %llu cycles after the request was written", (unsigned long long)span);
  if (!wait_low_power(b) || !wake(b, 1)) return;

  int before = 0, abandoned = 0, woken = 0;
  if (!sweep_lp_requests(b, span, -8, 0x7e0000, "the request offered at the start of the drain to complete",
                         "expected entered, port request or woken", before, abandoned, woken))
    return;
  b.say("requests taken before the ports closed %d times, drains abandoned by the request %d times, low power "
        "woken by it %d times", before, abandoned, woken);
  if (before == 0 || abandoned == 0) b.fail("the offsets did not reach both sides of the closing of the ports");
  b.drain();
}

// A drain timeout, a retrain and a link reset while the dies drain
inline void test_lp_drain_faults(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  auto long_drain = [&](uint64_t base) {
    for (int i = 0; i < 16; ++i) {
      Req r;
      r.op = REQ_RD_SHARED;
      r.laddr = base + uint64_t(i);
      r.gmask = 0xf;
      b.host.issue(r);
    }
    ports_quiet(b);
    request_lp(b, HOST);
    return b.run_until([&] { return both_in(b, QD_LS_LP_DRAIN); }, 5000, "both dies draining");
  };

  // The memory controller answers after the drain timer
  b.mc.lat_min = b.mc.lat_max = 3000;
  for (int d = 0; d < 2; ++d) reg_write(b, d, QD_REG_LP_DRAIN, 1000);
  if (!long_drain(0x7e0000)) return;
  if (!b.run_until([&] { return both_in(b, QD_LS_ACTIVE); }, 5000, "the drain timer to reopen the ports")) return;
  unsigned r0 = lp_result(b, HOST), r1 = lp_result(b, HOME);
  b.say("drain timer: host %s, home %s", lp_result_name(r0), lp_result_name(r1));
  if (!(r0 == QD_LP_TIMEOUT || r1 == QD_LP_TIMEOUT) || (r0 != QD_LP_TIMEOUT && r0 != QD_LP_PEER) ||
      (r1 != QD_LP_TIMEOUT && r1 != QD_LP_PEER))
    b.fail("the drain timer did not end the drain");
  if (!b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 20000, "the reads to complete")) return;
  for (int d = 0; d < 2; ++d) reg_write(b, d, QD_REG_LP_DRAIN, 4096);

  // A PHY retrain during the drain
  if (!long_drain(0x7e1000)) return;
  uint64_t falls = b.phy.retrains;
  b.say("PHY retrains during the drain");
  b.phy.force_retrain(b.now);
  if (!wait_relinked(b, nullptr, falls)) return;
  for (int d = 0; d < 2; ++d) expect_lp_result(b, d, QD_LP_PEER);
  if (!b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 20000, "the reads to complete")) return;

  // A software link reset at the home during the drain; outstanding reads are answered
  if (!long_drain(0x7e2000)) return;
  b.say("software link reset at the home during the drain, %zu reads outstanding", b.host.outstanding.size());
  reg_write(b, HOME, QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET);
  b.open_window(HOME);
  if (!wait_window(b, nullptr)) return;
  for (int d = 0; d < 2; ++d) expect_lp_result(b, d, QD_LP_PEER);
  b.mc.lat_min = b.mc.lat_max = 20;
  b.drain();
}

// A reset of either die while both are in low power
inline void test_lp_reset(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  Traffic t;
  t.lines = line_pool(b.rng, 32);
  for (int die : {HOST, HOME}) {
    t.on = true;
    run_with(b, t, 1000);
    t.on = false;
    if (!ports_quiet(b)) return;
    request_lp(b, 1 - die);
    if (!wait_low_power(b)) return;
    b.say("resetting the %s in low power", die_name(die));
    b.reset_die(die, 40);
    if (!b.run_until([&] { return !b.window_open; }, 80000, "the link to come back after the reset")) return;
    t.on = true;
    uint64_t done = b.completed;
    run_with(b, t, 1500);
    if (b.completed == done) b.fail("no request completed after the reset in low power");
  }
  t.on = false;
  b.drain();
}

// The PHY retrains only the die that wakes, by each of the four wakes. The sleeping die keeps its link up and
// must join the waking die's round from its SEQ_SYNC, so the link comes back with no second retrain.
inline void test_lp_wake_one_sided(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.mc.lat_min = 5;
  b.mc.lat_max = 40;
  Traffic t;
  t.lines = line_pool(b.rng, 32);
  clear_counters(b);
  uint64_t falls = b.phy.retrains;
  uint64_t drops_before[2] = {b.phy.one_die_drops[HOST], b.phy.one_die_drops[HOME]};
  for (int how = 0; how < 4; ++how) {
    t.on = true;
    run_with(b, t, 1000);
    t.on = false;
    if (!ports_quiet(b)) return;
    request_lp(b, how % 2 ? HOME : HOST);
    if (!wait_low_power(b)) return;
    expect_silent(b, 200);

    // Wake with the PHY retraining the waking die alone
    uint64_t drops[2] = {b.phy.one_die_drops[HOST], b.phy.one_die_drops[HOME]};
    b.phy.cfg.retrain_alone = true;
    uint64_t start = b.now;
    int waker = start_wake(b, how);
    int sleeper = 1 - waker;
    bool left[2] = {false, false};
    bool back = b.run_until(
        [&] {
          for (int d = 0; d < 2; ++d) left[d] = left[d] || b.link_state[d] != int(QD_LS_LP);
          return left[HOST] && left[HOME] && b.both_active();
        },
        20000, "both links active after the one-sided wake");
    b.phy.cfg.retrain_alone = false;
    if (!back) return;
    b.say("the %s woke alone, both links active %llu cycles later", die_name(waker),
          (unsigned long long)(b.now - start));
    if (b.phy.one_die_drops[waker] != drops[waker] + 1)
      b.fail("the %s retrained %llu times alone, expected once", die_name(waker),
             (unsigned long long)(b.phy.one_die_drops[waker] - drops[waker]));
    if (b.phy.one_die_drops[sleeper] != drops[sleeper])
      b.fail("the sleeping %s retrained alone", die_name(sleeper));
    if (b.phy.retrains != falls) b.fail("the link fell at both dies during the one-sided wake");
    for (int d = 0; d < 2; ++d) expect_lp_result(b, d, QD_LP_WOKEN);
    if (!b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 20000, "the waking request to complete")) return;
  }

  // Every retrain was one die's own, and none ended in a link reset
  t.on = true;
  uint64_t done = b.completed;
  run_with(b, t, 1500);
  t.on = false;
  if (b.completed == done) b.fail("no request completed after the last one-sided wake");
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_RETRAIN, c[C_RETRAIN], b.phy.one_die_drops[d] - drops_before[d]);
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
  }
  b.drain();
}

}  // namespace qd
