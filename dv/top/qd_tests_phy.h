// Sideband delay and lane degrade tests

#pragma once

#include "qd_tests_link.h"

namespace qd {

// Longest sideband latency the interface specification allows, in cycles
constexpr int SB_LATENCY_LIMIT = 700;

// Slowest sideband the interface specification allows: one message taken in every this many cycles
constexpr int SB_PERIOD_LIMIT = 16;

// Resynchronization timeout of the link state machine, in cycles
constexpr uint64_t RESYNC_TIMEOUT_CYCLES = 4096;

// Sideband message type of SEQ_SYNC, in bits 31:28
constexpr uint32_t SB_TYPE_SEQ_SYNC = 2;

// Keep the host's request queue full of one kind of line request
struct Stream {
  uint64_t next_line = 0x200000;
  bool writes = false;
  bool on = true;

  void feed(Bench& b) {
    while (on && b.host.req.queue.size() < 4 && b.host.free_ids() > 0) {
      Req r;
      r.laddr = next_line++;
      r.gmask = 0xf;
      if (writes) {
        r.op = REQ_WR_LINE;
        r.mask = ~0ull;
        r.data = b.rng.line();
      } else {
        r.op = REQ_RD_SHARED;
      }
      b.host.issue(r);
    }
  }
};

inline bool until_fed(Bench& b, Stream& s, std::function<bool()> done, uint64_t timeout, const char* what) {
  return b.run_until(
      [&] {
        s.feed(b);
        return done();
      },
      timeout, what);
}

inline void run_fed(Bench& b, Stream& s, uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && b.errors <= b.max_errors; ++i) {
    s.feed(b);
    b.step();
  }
}

// Read lines taken at the host port per cycle over a window
inline double read_rate(Bench& b, Stream& s, uint64_t cycles) {
  uint64_t start = b.taken_rdat_lanes;
  run_fed(b, s, cycles);
  return double(b.taken_rdat_lanes - start) / double(cycles);
}

// One die retrains alone under a stream from the other, with the sideband at its longest latency, so that
// the other die could send far more than a window of new flits while the SEQ_SYNC is on its way
inline void test_late_seq_sync(Bench& b, const TestOptions& o) {
  b.phy.cfg.sb_latency = SB_LATENCY_LIMIT;
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.mc.lat_min = b.mc.lat_max = 20;
  clear_counters(b);
  Stream s;
  for (int round = 0; round < 4; ++round) {
    int die = round % 2 ? HOME : HOST;
    int peer = 1 - die;
    s.writes = die == HOME;
    run_fed(b, s, 1500);
    uint64_t flits_before = b.phy.monitor[peer].new_flits;
    b.say("round %d: the %s retrains alone under a %s stream, sideband latency %d cycles", round, die_name(die),
          s.writes ? "write" : "read", SB_LATENCY_LIMIT);
    b.phy.drop_one(die, 200 + int(b.rng.below(200)));

    // Count the peer's new flits until it joins the round, which its SEQ_SYNC marks
    size_t sb_mark = b.phy.sb_log[peer].size();
    bool joined = false;
    uint64_t joined_flits = 0;
    auto peer_joined = [&] {
      for (size_t i = sb_mark; i < b.phy.sb_log[peer].size(); ++i)
        if ((b.phy.sb_log[peer][i].second >> 28) == SB_TYPE_SEQ_SYNC) return true;
      return false;
    };
    if (!until_fed(
            b, s,
            [&] {
              if (!joined && peer_joined()) {
                joined = true;
                joined_flits = b.phy.monitor[peer].new_flits - flits_before;
              }
              return joined;
            },
            20000, "the peer to join the round"))
      return;
    b.say("the %s sent %llu new flits between the drop and its own SEQ_SYNC", die_name(peer),
          (unsigned long long)joined_flits);
    if (!until_fed(b, s, [&] { return b.both_active(); }, 40000, "both links active after the one-die retrain")) return;
    run_fed(b, s, 2000);
  }
  s.on = false;
  until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "the streams to complete");
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_RETRAIN, c[C_RETRAIN], b.phy.one_die_drops[d]);
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
  }
  uint64_t next_line = 0x700000;
  for (int which = 0; which < 7; ++which)
    if (!pool_run(b, which, -1, next_line)) return;
  b.drain();
}

// One die retrains alone under a stream while the sideband runs at its longest latency and its slowest rate, so
// that every round takes its five sideband crossings at their slowest. Each die's round must end within the
// resynchronization timeout, and no round may fail into a further retrain.
inline void test_resync_sideband_limits(Bench& b, const TestOptions& o, bool x8) {
  b.phy.cfg.sb_latency = SB_LATENCY_LIMIT;
  b.phy.cfg.sb_ready_period = SB_PERIOD_LIMIT;
  b.poll_every = 8;
  if (!power_on(b, o)) return;

  // Degrade to x8 first, so that every round runs at half rate
  if (x8) {
    uint64_t falls_x8 = b.phy.retrains;
    b.say("PHY retrains to x8 before the rounds");
    b.phy.degrade(b.now, true);
    if (!wait_relinked(b, nullptr, falls_x8)) return;
    if (!b.phy.width_x8) {
      b.fail("the link came back at x16");
      return;
    }
  }
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.mc.lat_min = b.mc.lat_max = 20;
  clear_counters(b);
  uint64_t falls = b.phy.retrains;
  uint64_t longest = 0;
  Stream s;
  for (int round = 0; round < 4; ++round) {
    int die = round % 2 ? HOME : HOST;
    s.writes = die == HOME;
    run_fed(b, s, 1500);
    uint64_t drops = b.phy.one_die_drops[HOST] + b.phy.one_die_drops[HOME];
    b.say("round %d: the %s retrains alone, sideband latency %d cycles, one message in %d cycles", round,
          die_name(die), SB_LATENCY_LIMIT, SB_PERIOD_LIMIT);
    b.phy.drop_one(die, 200 + int(b.rng.below(200)));

    // Time each die's round from its entry into resynchronization, as the status polls see it
    bool entered[2] = {false, false}, active[2] = {false, false};
    uint64_t since[2] = {0, 0}, took[2] = {0, 0};
    if (!until_fed(
            b, s,
            [&] {
              for (int d = 0; d < 2; ++d) {
                if (!entered[d] && b.link_state[d] == int(QD_LS_RESYNC)) {
                  entered[d] = true;
                  since[d] = b.link_state_cycle[d];
                } else if (entered[d] && !active[d] && b.link_state[d] == int(QD_LS_ACTIVE)) {
                  active[d] = true;
                  took[d] = b.link_state_cycle[d] - since[d];
                }
              }
              return active[HOST] && active[HOME];
            },
            40000, "both links active after the one-die retrain"))
      return;
    for (int d = 0; d < 2; ++d) {
      b.say("  the %s's round took about %llu cycles of %llu", die_name(d), (unsigned long long)took[d],
            (unsigned long long)RESYNC_TIMEOUT_CYCLES);
      longest = std::max(longest, took[d]);
    }
    uint64_t extra = b.phy.one_die_drops[HOST] + b.phy.one_die_drops[HOME] - drops - 1;
    if (extra != 0 || b.phy.retrains != falls)
      b.fail("round %d: a round failed into %llu further retrains", round,
             (unsigned long long)(extra + b.phy.retrains - falls));
    run_fed(b, s, 1000);
  }
  b.say("longest round %llu cycles, timeout %llu", (unsigned long long)longest,
        (unsigned long long)RESYNC_TIMEOUT_CYCLES);
  if (longest >= RESYNC_TIMEOUT_CYCLES) b.fail("a round took %llu cycles", (unsigned long long)longest);
  s.on = false;
  until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "the streams to complete");
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_RETRAIN, c[C_RETRAIN], b.phy.one_die_drops[d]);
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
  }
  b.drain();
}

// Degrade to x8 through a retrain in mid-traffic, retrain again while degraded with credits outstanding, and
// return to x16. With nested set, every width change gets a second retrain during its own resynchronization.
inline void test_degrade(Bench& b, const TestOptions& o, bool nested, double& x16_rate, double& x8_rate) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.mc.lat_min = b.mc.lat_max = 20;
  clear_counters(b);
  uint64_t window = uint64_t(8000 * std::max(0.25, o.scale));
  Stream s;
  run_fed(b, s, 2000);
  x16_rate = read_rate(b, s, window);
  b.say("read stream at x16: %.3f lines per cycle", x16_rate);

  // Retrain into a width, and into it again during the resynchronization when nested
  auto change = [&](bool x8, const char* why) {
    uint64_t falls = b.phy.retrains;
    b.say("PHY retrains to %s %s, %zu requests outstanding", x8 ? "x8" : "x16", why, b.host.outstanding.size());
    b.phy.degrade(b.now, x8);
    if (nested) {
      if (!until_fed(b, s, [&] { return b.phy.link_up; }, 3000, "the PHY to come up")) return false;
      bool resync = false;
      until_fed(
          b, s,
          [&] {
            resync = b.link_state[HOST] == int(QD_LS_RESYNC) || b.link_state[HOME] == int(QD_LS_RESYNC);
            return resync;
          },
          2000, "a die to start resynchronizing");
      b.say("  second retrain during the resynchronization of the width change");
      b.phy.degrade(b.now, x8);
    }
    bool ok = wait_relinked(b, nullptr, falls, 40000, [&] { s.feed(b); });
    if (ok && b.phy.width_x8 != x8) b.fail("the link came back at %s", b.phy.width_x8 ? "x8" : "x16");
    return ok;
  };

  if (!change(true, "in mid-traffic")) return;
  run_fed(b, s, 2000);
  x8_rate = read_rate(b, s, window);
  b.say("read stream at x8: %.3f lines per cycle", x8_rate);

  // Stall the host's read data so that credits are outstanding, then retrain at x8
  b.host.rdat_ready = 0;
  run_fed(b, s, 400);
  b.say("retrain while degraded, read data stalled at the host with credits outstanding");
  uint64_t falls = b.phy.retrains;
  b.phy.force_retrain(b.now);
  if (!wait_relinked(b, nullptr, falls, 40000, [&] { s.feed(b); })) return;
  if (!b.phy.width_x8) b.fail("the retrain during the degrade came back at x16");
  set_backpressure(b, 1.0);
  run_fed(b, s, 3000);

  if (!change(false, "back from the degrade")) return;
  run_fed(b, s, 3000);
  s.on = false;
  until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "the stream to complete");
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
  }

  // Every pool must still hold its full count
  uint64_t next_line = 0x780000;
  for (int which = 0; which < 7; ++which)
    if (!pool_run(b, which, -1, next_line)) return;
  b.drain();
}

// Flip one or two bits of a stored replay-buffer word of the home while a flit read from it is replayed.
// The flit is also corrupted on the wire, so the host NAKs it and the home reads the row again.
inline void test_rb_error(Bench& b, const TestOptions& o, bool double_bit) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 30;
  Traffic t;
  t.lines = line_pool(b.rng, 64);
  run_with(b, t, 1500);
  irq_setup(b, 0x1f);
  clear_counters(b);
  const int code_bits = 72;
  int word = int(b.rng.below(16));
  int bit = int(b.rng.below(64));
  int target = -1, replays = 0, next = -1;
  bool flipped = false, injected = false;
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t) {
    if (d != HOME || half != 0 || (data[0] & 3) != 1) return;
    int seq = int((data[0] >> 2) & 0xff);
    bool fresh = next < 0 || seq == next;
    if (fresh) next = (seq + 1) & 0xff;
    if (injected && !fresh && seq == target) ++replays;
    if (injected || !fresh || b.now < 2000) return;

    // Corrupt half 0 of this flit in the RAM and on the wire
    int row = 2 * (seq % 64);
    flipped = b.dut.flip_replay_bit(HOME, row, word * code_bits + bit);
    if (double_bit) flipped = flipped && b.dut.flip_replay_bit(HOME, row, word * code_bits + (bit + 17) % 64);
    flip_bit(data, 300);
    target = seq;
    injected = true;
    b.say("flipped %s in word %d of replay-buffer row %d, home flit %d, and corrupted it on the wire",
          double_bit ? "two bits" : "one bit", word, row, seq);
  };
  if (!until_with(b, &t, [&] { return injected; }, 20000, "a home flit to corrupt")) return;
  if (!flipped) {
    b.fail("the replay buffer's macro model could not be reached from the testbench");
    b.phy.tamper = nullptr;
    return;
  }

  if (!double_bit) {
    // Corrected on every read, counted, and the link runs on
    if (!until_with(b, &t, [&] { return replays > 0; }, 5000, "the corrupted flit to be replayed")) return;
    run_with(b, t, 1500);
    b.phy.tamper = nullptr;
    t.on = false;
    until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "traffic to drain");
    b.say("home flit %d replayed %d times from the corrupted row", target, replays);
    for (int d = 0; d < 2; ++d) {
      Counters c;
      if (!read_counters(b, d, c)) return;
      expect_count(b, d, C_RB_CORR, c[C_RB_CORR], d == HOME ? uint64_t(replays) : 0);
      expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
      expect_irq_status(b, d, d == HOME ? QD_IRQ_RB_CORR : 0, QD_IRQ_FATAL | QD_IRQ_LINK_RESET | (d == HOME ? 0 : QD_IRQ_RB_CORR));
      expect_irq(b, d, d == HOME, "after a corrected replay-buffer error");
      irq_clear(b, d);
    }
    b.drain();
    return;
  }

  // Uncorrectable: a fatal link error, a link reset, and every outstanding request answered
  b.open_window(HOME);
  if (!wait_window(b, &t)) {
    b.phy.tamper = nullptr;
    return;
  }
  b.phy.tamper = nullptr;
  int resets[2] = {1, 1};
  check_after_fatal(b, HOME, QD_FATAL_RB_UNCORR, false, resets);
  run_with(b, t, uint64_t(2000 * o.scale));
  uint64_t before = b.completed;
  run_with(b, t, 500);
  if (b.completed == before) b.fail("no request completed after the link came back");
  t.on = false;
  b.drain();
}

}  // namespace qd
