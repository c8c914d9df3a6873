// Link error, retrain and register tests

#pragma once

#include "../../sw/qd_regs.h"
#include "qd_tests.h"

namespace qd {

// Random requests issued beside a directed sequence
struct Traffic {
  std::vector<uint64_t> lines;
  double rate = 0.6;
  int max_out = 256;
  bool on = true;
  uint64_t issued = 0;

  void tick(Bench& b) {
    if (!on || b.traffic_paused() || !b.rng.chance(rate)) return;
    int burst = 1 + int(b.rng.below(2));
    for (int i = 0; i < burst; ++i) {
      if (b.host.req.queue.size() > 4 || 256 - b.host.free_ids() >= max_out) break;
      if (b.host.issue(random_request(b, lines))) ++issued;
    }
  }
};

inline void run_with(Bench& b, Traffic& t, uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && b.errors <= b.max_errors; ++i) {
    t.tick(b);
    b.step();
  }
}

inline bool until_with(Bench& b, Traffic* t, std::function<bool()> done, uint64_t timeout, const char* what) {
  return b.run_until(
      [&] {
        if (done()) return true;
        if (t) t->tick(b);
        return false;
      },
      timeout, what);
}

inline const char* die_name(int d) { return d ? "home" : "host"; }

// Register access over APB, one access at a time; false when the read never completed
inline bool apb_read(Bench& b, int die, uint32_t addr, uint32_t& value, bool& err) {
  bool done = false;
  b.apb[die].read(addr, [&](uint32_t v, bool e) {
    value = v;
    err = e;
    done = true;
  });
  if (!b.run_until([&] { return done; }, 3000, "a register read")) {
    b.apb[die].reset();
    return false;
  }
  return true;
}

inline bool reg_read(Bench& b, int die, uint32_t addr, uint32_t& value) {
  bool err = false;
  if (!apb_read(b, die, addr, value, err)) return false;
  if (err) b.fail("%s register 0x%03x read completed with pslverr", die_name(die), addr);
  return !err;
}

inline void reg_write(Bench& b, int die, uint32_t addr, uint32_t data) {
  b.apb[die].write(addr, data);
  if (!b.run_until([&] { return b.apb[die].idle(); }, 3000, "a register write")) b.apb[die].reset();
}

const char* const counter_names[10] = {"CNT_CRC_ERR_H0", "CNT_CRC_ERR_H1", "CNT_NAK_SENT", "CNT_NAK_RCVD",
                                       "CNT_REPLAY",     "CNT_TIMER",      "CNT_RETRAIN",  "CNT_LINK_RESET",
                                       "CNT_PROTO_ERR",  "CNT_RB_CORR"};
enum { C_CRC_H0, C_CRC_H1, C_NAK_SENT, C_NAK_RCVD, C_REPLAY, C_TIMER, C_RETRAIN, C_LINK_RESET, C_PROTO_ERR, C_RB_CORR };

struct Counters {
  uint32_t value[10] = {};
  uint32_t operator[](int i) const { return value[i]; }
};

inline bool read_counters(Bench& b, int die, Counters& c) {
  for (int i = 0; i < 10; ++i)
    if (!reg_read(b, die, QD_REG_CNT_CRC_ERR_H0 + 4u * uint32_t(i), c.value[i])) return false;
  std::string text;
  for (int i = 0; i < 10; ++i) text += std::string(" ") + (counter_names[i] + 4) + "=" + std::to_string(c.value[i]);
  b.say("%s counters:%s", die_name(die), text.c_str());
  return true;
}

// Clear every counter of both dies; call it only while nothing is being counted
inline void clear_counters(Bench& b) {
  for (int d = 0; d < 2; ++d)
    for (int i = 0; i < 10; ++i) reg_write(b, d, QD_REG_CNT_CRC_ERR_H0 + 4u * uint32_t(i), uint32_t(b.rng.bits()));
}

inline uint32_t link_status_now(Bench& b, int die) {
  uint32_t v = 0;
  reg_read(b, die, QD_REG_LINK_STATUS, v);
  return v;
}

inline unsigned fatal_cause(uint32_t status) { return (status >> QD_LINK_STATUS_FATAL_SHIFT) & 0xf; }

// What the PHY model saw on the wire
struct Wire {
  uint64_t bad[2][2] = {}, nak_rx[2] = {}, nak_tx[2] = {}, replay_starts[2] = {}, retrains = 0;

  static Wire of(const Bench& b) {
    Wire w;
    for (int d = 0; d < 2; ++d) {
      w.bad[d][0] = b.phy.rx_bad[d][0];
      w.bad[d][1] = b.phy.rx_bad[d][1];
      w.nak_rx[d] = b.phy.rx_nak[d];
      w.nak_tx[d] = b.phy.tx_nak[d];
      w.replay_starts[d] = b.phy.monitor[d].replay_starts;
    }
    w.retrains = b.phy.retrains;
    return w;
  }
};

inline void expect_count(Bench& b, int die, int counter, uint64_t seen, uint64_t want) {
  b.say("  %s %s %llu, expected %llu", die_name(die), counter_names[counter], (unsigned long long)seen,
        (unsigned long long)want);
  if (seen != want)
    b.fail("%s %s reads %llu, the wire gives %llu", die_name(die), counter_names[counter], (unsigned long long)seen,
           (unsigned long long)want);
}

inline void expect_range(Bench& b, int die, const char* what, uint64_t seen, uint64_t low, uint64_t high) {
  b.say("  %s %s %llu, expected %llu to %llu", die_name(die), what, (unsigned long long)seen, (unsigned long long)low,
        (unsigned long long)high);
  if (seen < low || seen > high)
    b.fail("%s %s reads %llu, outside %llu to %llu", die_name(die), what, (unsigned long long)seen,
           (unsigned long long)low, (unsigned long long)high);
}

// Compare the replay counters of both dies with the wire over a run without retrains or link resets
inline void check_error_counters(Bench& b, const Wire& before, bool timer_expected_at[2] = nullptr) {
  Wire after = Wire::of(b);
  uint64_t total = 0;
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    uint64_t bad0 = after.bad[d][0] - before.bad[d][0], bad1 = after.bad[d][1] - before.bad[d][1];
    total += bad0 + bad1;
    expect_count(b, d, C_CRC_H0, c[C_CRC_H0], bad0);
    expect_count(b, d, C_CRC_H1, c[C_CRC_H1], bad1);
    expect_count(b, d, C_NAK_SENT, c[C_NAK_SENT], after.nak_tx[d] - before.nak_tx[d]);
    expect_count(b, d, C_NAK_RCVD, c[C_NAK_RCVD], after.nak_rx[d] - before.nak_rx[d]);
    expect_count(b, d, C_RETRAIN, c[C_RETRAIN], after.retrains - before.retrains);
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
    expect_count(b, d, C_RB_CORR, c[C_RB_CORR], 0);

    // Replays: at least the restarts seen on the wire, at most one for each NAK and expiry
    uint64_t starts = after.replay_starts[d] - before.replay_starts[d];
    expect_range(b, d, "CNT_REPLAY", c[C_REPLAY], starts, uint64_t(c[C_NAK_RCVD]) + c[C_TIMER]);
    expect_range(b, d, "CNT_TIMER", c[C_TIMER], timer_expected_at && timer_expected_at[d] ? 1 : 0, c[C_REPLAY]);
    if (bad0 + bad1 != 0 && c[C_NAK_SENT] == 0) b.fail("%s found CRC errors but sent no NAK", die_name(d));
  }
  if (total == 0) b.fail("no corrupted half reached either die, the counter check is empty");
}

// Wait for a PHY fall and for both links to be active again
inline bool wait_relinked(Bench& b, Traffic* t, uint64_t falls_before, uint64_t timeout = 40000,
                          std::function<void()> each = nullptr) {
  auto watch = [&] {
    if (each) each();
  };
  if (!until_with(
          b, t,
          [&] {
            watch();
            return b.phy.retrains > falls_before;
          },
          5000, "the PHY to fall"))
    return false;
  bool left[2] = {false, false};
  if (!until_with(
          b, t,
          [&] {
            watch();
            for (int d = 0; d < 2; ++d) left[d] = left[d] || b.link_state[d] != LS_ACTIVE;
            return left[0] && left[1];
          },
          3000, "both dies to leave the active state"))
    return false;
  return until_with(
      b, t,
      [&] {
        watch();
        return b.both_active();
      },
      timeout, "both links active after the retrain");
}

// Degrade the PHY's lanes to x8 and wait for both links to be active again, calling each in every cycle
inline bool degrade_to_x8(Bench& b, std::function<void()> each) {
  b.say("lane degrade to x8");
  uint64_t falls = b.phy.retrains;
  b.phy.degrade(b.now, true);
  if (!wait_relinked(b, nullptr, falls, 40000, each)) return false;
  if (!b.phy.width_x8) b.fail("the link came back at x16 after the degrade");
  return true;
}

inline bool wait_window(Bench& b, Traffic* t, uint64_t timeout = 80000) {
  return until_with(b, t, [&] { return !b.window_open; }, timeout, "the link to come back after the link reset");
}

inline void flip_bit(uint32_t* data, int bit) { data[bit >> 5] ^= 1u << (bit & 31); }

inline void reseal(uint32_t* data) { data[31] = half_crc(data); }

inline void irq_setup(Bench& b, uint32_t enable) {
  for (int d = 0; d < 2; ++d) {
    reg_write(b, d, QD_REG_IRQ_ENABLE, enable);
    reg_write(b, d, QD_REG_IRQ_STATUS, 0x3f);
  }
}

// Read IRQ_STATUS and check the bits that must be set and those that must be clear
inline uint32_t expect_irq_status(Bench& b, int die, uint32_t set, uint32_t clear) {
  uint32_t v = 0;
  reg_read(b, die, QD_REG_IRQ_STATUS, v);
  b.say("  %s IRQ_STATUS 0x%02x, irq %d", die_name(die), v, int(b.io[die].irq));
  if ((v & set) != set || (v & clear) != 0)
    b.fail("%s IRQ_STATUS reads 0x%02x, bits 0x%02x must be set and 0x%02x clear", die_name(die), v, set, clear);
  return v;
}

inline void expect_irq(Bench& b, int die, bool level, const char* when) {
  if (b.io[die].irq != level) b.fail("%s irq is %d %s, expected %d", die_name(die), int(b.io[die].irq), when, level);
}

// Clear IRQ_STATUS through write-one and check irq falls
inline void irq_clear(Bench& b, int die) {
  reg_write(b, die, QD_REG_IRQ_STATUS, 0x3f);
  b.run(2);
  expect_irq(b, die, false, "after IRQ_STATUS was cleared");
}

// Error counters against the wire, retrain and link-reset counts, and the interrupt
// Check that an unmapped offset completes with pslverr, as the register map specifies
inline void expect_unmapped(Bench& b, int die, uint32_t addr) {
  uint32_t value = 0;
  bool err = false;
  if (apb_read(b, die, addr, value, err) && !err)
    b.fail("%s unmapped offset 0x%03x read completed without pslverr", die_name(die), addr);
}

inline void test_counters(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;

  // Offsets just past the counters and between the blocks are unmapped
  for (int d = 0; d < 2; ++d) {
    for (uint32_t addr : {0x01Cu, 0x068u, 0x06Cu, 0x07Cu, 0x088u}) expect_unmapped(b, d, addr);
  }
  set_backpressure(b, 0.9);
  b.mc.lat_min = 10;
  b.mc.lat_max = 30;
  Traffic t;
  t.lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  run_with(b, t, 500);

  // Corrupt flits both ways and compare every counter
  b.say("phase 1: corrupted flits in both directions");
  clear_counters(b);
  Wire w0 = Wire::of(b);
  b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = 4e-3;
  run_with(b, t, uint64_t(40000 * o.scale));
  b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = 0;
  until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "traffic to drain");
  b.run(1000);
  check_error_counters(b, w0);

  // Retrains by the PHY and by software, with the retrain and link-up interrupts
  b.say("phase 2: retrains with the interrupt enabled");
  irq_setup(b, 0);
  clear_counters(b);
  for (int d = 0; d < 2; ++d) expect_irq(b, d, false, "with every status bit clear");
  irq_setup(b, QD_IRQ_FATAL | QD_IRQ_LINK_RESET | QD_IRQ_RETRAIN | QD_IRQ_LINK_UP);
  uint64_t falls = b.phy.retrains;
  for (int k = 0; k < 3; ++k) {
    run_with(b, t, 800);
    uint64_t before = b.phy.retrains;
    if (k == 0) {
      b.say("PHY retrains on its own");
      b.phy.force_retrain(b.now);
    } else {
      b.say("software retrain from the %s", die_name(k - 1));
      reg_write(b, k - 1, QD_REG_LINK_CTRL, QD_LINK_CTRL_RETRAIN);
    }
    if (!wait_relinked(b, &t, before)) return;
    for (int d = 0; d < 2; ++d) {
      expect_irq(b, d, true, "after a retrain");
      expect_irq_status(b, d, QD_IRQ_RETRAIN | QD_IRQ_LINK_UP, QD_IRQ_FATAL | QD_IRQ_LINK_RESET);
      reg_write(b, d, QD_REG_IRQ_STATUS, QD_IRQ_RETRAIN);
      b.run(2);
      expect_irq_status(b, d, QD_IRQ_LINK_UP, QD_IRQ_RETRAIN);
      expect_irq(b, d, true, "with link up still pending");
      reg_write(b, d, QD_REG_IRQ_STATUS, QD_IRQ_LINK_UP);
      b.run(2);
      expect_irq(b, d, false, "after both status bits were cleared");
      expect_irq_status(b, d, 0, 0x1f);
    }
  }

  // Status bits set but not enabled keep irq low
  irq_setup(b, QD_IRQ_LINK_RESET);
  uint64_t before = b.phy.retrains;
  b.phy.force_retrain(b.now);
  bool irq_seen = false;
  if (!wait_relinked(b, nullptr, before, 40000, [&] { irq_seen = irq_seen || b.io[0].irq || b.io[1].irq; })) return;
  if (irq_seen) b.fail("irq rose for a retrain while only the link-reset interrupt was enabled");
  for (int d = 0; d < 2; ++d) {
    expect_irq_status(b, d, QD_IRQ_RETRAIN | QD_IRQ_LINK_UP, 0);
    reg_write(b, d, QD_REG_IRQ_ENABLE, QD_IRQ_LINK_RESET | QD_IRQ_RETRAIN);
    b.run(2);
    expect_irq(b, d, true, "once the pending retrain bit was enabled");
    irq_clear(b, d);
  }
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_RETRAIN, c[C_RETRAIN], b.phy.retrains - falls);
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
  }

  // Software link reset from the host
  b.say("phase 3: software link reset with the interrupt enabled");
  irq_setup(b, 0x1f);
  clear_counters(b);
  falls = b.phy.retrains;
  reg_write(b, HOST, QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET);
  b.open_window(HOST);
  if (!wait_window(b, &t)) return;
  for (int d = 0; d < 2; ++d) {
    expect_irq(b, d, true, "after a link reset");
    uint32_t v = expect_irq_status(b, d, QD_IRQ_LINK_RESET | QD_IRQ_LINK_UP, 0);
    b.say("  %s fatal-error status bit after a software link reset: %u", die_name(d), v & QD_IRQ_FATAL);
    uint32_t status = link_status_now(b, d);
    unsigned want = d == HOST ? QD_FATAL_NONE : QD_FATAL_PEER_ERROR;
    b.say("  %s LINK_STATUS 0x%04x, last fatal cause %u, expected %u", die_name(d), status & 0xffff, fatal_cause(status),
          want);
    if (fatal_cause(status) != want) b.fail("%s last fatal cause %u, expected %u", die_name(d), fatal_cause(status), want);
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 1);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
    expect_count(b, d, C_RETRAIN, c[C_RETRAIN], 0);
    irq_clear(b, d);
  }
  b.say("PHY falls during the link reset: %llu", (unsigned long long)(b.phy.retrains - falls));
  run_with(b, t, 3000);
  t.on = false;
  b.mc.snoop_rate = 0;
  b.drain();
}

// Fill one die's replay buffer by holding back the acks, then lose the flit that carries the ack
inline void test_full_buffer(Bench& b, const TestOptions& o, bool lose_next) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.mc.lat_min = b.mc.lat_max = 20;
  uint64_t next_line = 0x500000;
  for (int round = 0; round < 3; ++round) {
    int fill = round == 1 ? HOME : HOST;
    int peer = 1 - fill;
    clear_counters(b);
    Wire w0 = Wire::of(b);

    // Track new flits of the filling die and the acks the peer lets through
    enum { WATCH, HOLD, ACK_FLIT, AFTER, DONE };
    int phase = WATCH;
    int next = -1, acked = -1, unacked = 0, max_unacked = 0, new_flits = 0;
    uint64_t full_at = 0, release_at = 0;
    int corrupted = 0;
    b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
      if (half != 0) return;
      unsigned stream = data[0] & 3, seq = (data[0] >> 2) & 0xff, ack = (data[0] >> 10) & 0xff;
      if (d == fill) {
        if (stream == 1 && (next < 0 || seq == unsigned(next))) {
          next = int((seq + 1) & 0xff);
          ++new_flits;
        }
      } else {
        bool lose = phase == HOLD || phase == ACK_FLIT || (phase == AFTER && now < release_at);
        if (lose) {
          flip_bit(data, 200 + int(now % 600));
          ++corrupted;
          if (phase == ACK_FLIT) {
            b.say("lost the flit carrying ack %u for a full replay buffer", ack);
            phase = AFTER;
            release_at = lose_next ? now + 350 : now;
          }
        } else {
          acked = int(ack);
          if (phase == AFTER) phase = DONE;
        }
      }
      if (next >= 0 && acked >= 0) unacked = (next - 1 - acked) & 0xff;
      max_unacked = std::max(max_unacked, unacked);
      if (phase == HOLD && unacked >= 64 && full_at == 0) full_at = now;
      if (phase == HOLD && full_at != 0 && now >= full_at + 20) phase = ACK_FLIT;
    };

    // Queue enough traffic to keep the filling die sending
    if (fill == HOME) b.mc.req_ready = 0;
    uint64_t req_mark = b.phy.monitor[HOST].kinds[MK_C_REQ];
    for (int i = 0; i < 250; ++i) {
      Req r;
      r.laddr = next_line++;
      r.gmask = 0xf;
      if (fill == HOST) {
        r.op = REQ_WR_LINE;
        r.mask = ~0ull;
        r.data = b.rng.line();
      } else {
        r.op = REQ_RD_CUR;
      }
      b.host.issue(r);
    }
    b.say("round %d: filling the %s replay buffer by losing every %s flit", round, die_name(fill), die_name(peer));
    if (fill == HOME) {
      // Get every read across before the host's flits are lost, then let the memory controller answer
      b.mc.req_ready = 0;
      b.run_until([&] { return b.phy.monitor[HOST].kinds[MK_C_REQ] >= req_mark + 250; }, 5000, "the reads to cross");
      b.run(100);
      phase = HOLD;
      b.mc.req_ready = 1.0;
    } else {
      b.run_until([&] { return new_flits >= 4; }, 3000, "the filling die to send");
      phase = HOLD;
    }
    if (!b.run_until([&] { return phase == DONE; }, 6000, "the replay buffer to fill and the acks to resume")) {
      b.say("unacked flits at most %d", max_unacked);
      b.phy.tamper = nullptr;
      return;
    }
    b.say("replay buffer full at cycle %llu with %d unacked flits, %d %s flits lost", (unsigned long long)full_at,
          max_unacked, corrupted, die_name(peer));
    if (max_unacked > 64) b.fail("the %s sent %d flits without an ack, the window is 64", die_name(fill), max_unacked);
    b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 30000, "the writes and reads to complete");
    b.run(1000);
    b.phy.tamper = nullptr;
    bool timer[2] = {false, false};
    timer[fill] = lose_next;
    check_error_counters(b, w0, timer);
  }
  b.drain();
}

// Flits lost around the sequence wrap in both directions
inline void test_seq_wrap(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 20;
  Traffic t;
  t.lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  run_with(b, t, 300);
  clear_counters(b);
  Wire w0 = Wire::of(b);

  struct Dir {
    int next = -1, round = 0, seq = 0;
    bool fresh = false, replay_hit = false;
    int lost = 0;
  } dir[2];

  // Pattern by wrap: h0 of 255; h1 of 0; h0 of 254 and of the replayed 255; h0 of 0 and h1 of 1
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t) {
    Dir& s = dir[d];
    if (half == 0) {
      s.fresh = false;
      if ((data[0] & 3) != 1) return;
      s.seq = int((data[0] >> 2) & 0xff);
      if (s.next < 0 || s.seq == s.next) {
        s.fresh = true;
        s.next = (s.seq + 1) & 0xff;
        if (s.seq == 200) {
          ++s.round;
          s.replay_hit = false;
        }
      }
    } else if ((data[0] & 3) != 1 && !s.fresh && s.seq == 0) {
      return;
    }
    int pattern = s.round % 4;
    bool hit = false;
    if (s.fresh) {
      hit = (pattern == 0 && half == 0 && s.seq == 255) || (pattern == 1 && half == 1 && s.seq == 0) ||
            (pattern == 2 && half == 0 && s.seq == 254) || (pattern == 3 && half == 0 && s.seq == 0) ||
            (pattern == 3 && half == 1 && s.seq == 1);
    } else if (pattern == 2 && half == 0 && s.seq == 255 && !s.replay_hit && s.round > 0) {
      hit = true;
      s.replay_hit = true;
    }
    if (hit && s.round > 0) {
      flip_bit(data, 300 + half * 7);
      ++s.lost;
    }
  };
  b.say("losing flits around sequence 255 and 0 in both directions");
  until_with(b, &t, [&] { return dir[0].round > 12 && dir[1].round > 12; }, uint64_t(200000), "twelve sequence wraps");
  b.say("wraps: host %d, home %d; halves lost: host tx %d, home tx %d", dir[0].round, dir[1].round, dir[0].lost,
        dir[1].lost);
  t.on = false;
  b.mc.snoop_rate = 0;
  b.run(200);
  b.phy.tamper = nullptr;
  until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "traffic to drain");
  b.run(1000);
  check_error_counters(b, w0);
  b.drain();
}

// Stall one consumer, send a full pool's worth and check all of it crosses, with a retrain part way if asked
struct PoolCase {
  const char* name;
  int sender, kind, count;
};

const PoolCase pool_cases[7] = {
    {"C_DAT at the host (read data)", HOME, MK_C_DAT, 256},  {"C_RSP at the host (completions)", HOME, MK_C_RSP, 256},
    {"C_SNP at the host (snoops)", HOME, MK_C_SNP, 64},      {"C_REQ at the home (requests)", HOST, MK_C_REQ, 256},
    {"C_WD at the home (write lines)", HOST, MK_C_WREQ, 256}, {"C_RSP at the home (snoop responses)", HOST, MK_C_RSP, 64},
    {"C_DAT at the home (snoop data)", HOST, MK_C_DAT, 64},
};

inline bool pool_run(Bench& b, int which, int retrain_after, uint64_t& next_line) {
  const PoolCase& p = pool_cases[which];
  set_backpressure(b, 1.0);
  switch (which) {
    case 0: b.host.rdat_ready = 0; break;
    case 1: b.host.cmp_ready = 0; break;
    case 2: b.host.snp_ready = 0; break;
    case 3:
    case 4: b.mc.req_ready = 0; break;
    case 5: b.mc.srsp_ready = 0; break;
    default: b.mc.sdat_ready = 0; break;
  }
  for (int i = 0; i < p.count; ++i) {
    uint64_t laddr = next_line++;
    if (which == 6) b.host.cache[laddr] = HostAgent::Cached{3, b.rng.line(), uint16_t(b.rng.bits())};
    if (which >= 5 || which == 2) {
      b.mc.issue_snoop(which == 6 ? SNP_INV : SNP_SHARED, laddr, b.epoch);
      continue;
    }
    Req r;
    r.laddr = laddr;
    r.gmask = 0xf;
    r.op = which == 0 ? REQ_RD_CUR : which == 4 ? REQ_WR_LINE : REQ_EVICT;
    if (which == 4) {
      r.mask = ~0ull;
      r.data = b.rng.line();
    }
    b.host.issue(r);
  }
  uint64_t base = b.phy.monitor[p.sender].kinds[p.kind];
  auto crossed = [&] { return int(b.phy.monitor[p.sender].kinds[p.kind] - base); };
  if (retrain_after >= 0) {
    if (!b.run_until([&] { return crossed() >= retrain_after; }, 10000, "messages to cross before the retrain")) return false;
    b.say("PHY retrain with %d of %d messages for %s across and the consumer stalled", crossed(), p.count, p.name);
    uint64_t falls = b.phy.retrains;
    b.phy.force_retrain(b.now);
    if (!wait_relinked(b, nullptr, falls)) return false;
  }
  bool all = b.run_until([&] { return crossed() >= p.count; }, 15000, "a full pool to cross to a stalled consumer");
  b.run(300);
  b.say("%s: %d of %d messages crossed with the consumer stalled", p.name, crossed(), p.count);
  if (!all) b.fail("only %d of %d messages for %s crossed, credits were lost", crossed(), p.count, p.name);
  if (crossed() > p.count) b.fail("%d messages for %s crossed, more than were sent", crossed(), p.name);
  set_backpressure(b, 1.0);
  return b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 30000, "the stalled traffic to complete");
}

inline void check_no_link_reset(Bench& b) {
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
  }
}

// Retrains with credits outstanding in every pool, then every pool used in full
inline void test_retrain_credits(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  b.mc.lat_min = 5;
  b.mc.lat_max = 10;
  uint64_t next_line = 0x600000;
  clear_counters(b);
  b.say("every pool used in full before any retrain");
  for (int which = 0; which < 7; ++which)
    if (!pool_run(b, which, -1, next_line)) return;
  for (int which = 0; which < 7; ++which) {
    int count = pool_cases[which].count;
    int after = 1 + int(b.rng.below(uint64_t(count * 3 / 4)));
    if (!pool_run(b, which, after, next_line)) return;
  }

  // Retrains while credits return at full rate
  Traffic t;
  t.lines = line_pool(b.rng, 48);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  set_backpressure(b, 1.0);
  for (int k = 0; k < 3; ++k) {
    run_with(b, t, 1000 + b.rng.below(500));
    uint64_t falls = b.phy.retrains;
    b.say("PHY retrain with %zu requests outstanding and credits returning", b.host.outstanding.size());
    b.phy.force_retrain(b.now);
    if (!wait_relinked(b, &t, falls)) return;
  }
  t.on = false;
  b.mc.snoop_rate = 0;
  until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "traffic to drain");
  b.say("every pool used in full after the retrains");
  for (int which = 0; which < 7; ++which)
    if (!pool_run(b, which, -1, next_line)) return;
  check_no_link_reset(b);
  b.drain();
}

// A retrain that starts during the resynchronization of the previous one
inline void test_retrain_nested(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 30;
  Traffic t;
  t.lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  run_with(b, t, 1000);
  clear_counters(b);
  uint64_t falls = b.phy.retrains;
  const int delays[] = {15, 20, 25, 30, 35, 40, 50};
  int nested = 0, uncounted = 0;
  for (int k = 0; k < 6; ++k) {
    b.say("PHY retrain %d with %zu requests outstanding", k, b.host.outstanding.size());
    b.phy.force_retrain(b.now);
    int depth = 1 + k % 3;
    for (int level = 0; level < depth; ++level) {
      if (!until_with(b, &t, [&] { return b.phy.link_up; }, 3000, "the PHY to come up")) return;
      int delay = delays[b.rng.below(7)];
      run_with(b, t, uint64_t(delay));
      uint32_t status = link_status_now(b, HOST), peer = link_status_now(b, HOME);
      b.say("  link up for %d cycles, host state %u, home state %u, dropping it again", delay, status & 0xf, peer & 0xf);
      bool counted = ((status & 0xf) == QD_LS_RESYNC || (status & 0xf) == QD_LS_ACTIVE) &&
                     ((peer & 0xf) == QD_LS_RESYNC || (peer & 0xf) == QD_LS_ACTIVE);
      if ((status & 0xf) == QD_LS_RESYNC && (peer & 0xf) == QD_LS_RESYNC) ++nested;
      if (!counted) ++uncounted;
      b.phy.force_retrain(b.now);
    }
    if (!until_with(b, &t, [&] { return b.phy.link_up; }, 3000, "the PHY to come up")) return;
    bool left[2] = {false, false};
    until_with(
        b, &t,
        [&] {
          for (int d = 0; d < 2; ++d) left[d] = left[d] || b.link_state[d] != LS_ACTIVE;
          return left[0] && left[1];
        },
        3000, "the polled state to leave active");
    if (!until_with(b, &t, [&] { return b.both_active(); }, 40000, "both links active after nested retrains")) return;
    run_with(b, t, 800 + b.rng.below(800));
  }
  b.say("%d retrains during resynchronization, %d outside it, %llu PHY falls", nested, uncounted,
        (unsigned long long)(b.phy.retrains - falls));
  if (nested < 4) b.fail("only %d retrains started during resynchronization", nested);
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_RETRAIN, c[C_RETRAIN], b.phy.retrains - falls - uint64_t(uncounted));
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
  }
  t.on = false;
  b.mc.snoop_rate = 0;
  b.drain();
}

// Fatal causes the PHY model can provoke in mid-traffic
enum FatalKind { FATAL_ENCODING_CASE, FATAL_CREDIT_CASE, FATAL_RETRAIN_CASE, FATAL_RETRAIN_ONEWAY_CASE, FATAL_PEER_CASE };

inline void check_after_fatal(Bench& b, int detector, unsigned cause, bool proto, int resets[2]) {
  for (int d = 0; d < 2; ++d) {
    uint32_t status = link_status_now(b, d);
    unsigned seen = fatal_cause(status);
    unsigned want = d == detector ? cause : QD_FATAL_PEER_ERROR;
    if (cause == QD_FATAL_PEER_RESET && d != detector) want = 0xff;
    if (cause == QD_FATAL_RETRAIN && d != detector) want = seen == QD_FATAL_RETRAIN ? QD_FATAL_RETRAIN : QD_FATAL_PEER_ERROR;
    b.say("  %s LINK_STATUS 0x%04x, last fatal cause %u%s", die_name(d), status & 0xffff, seen,
          want == 0xff ? " (die was reset)" : "");
    if (want != 0xff && seen != want) b.fail("%s last fatal cause %u, expected %u", die_name(d), seen, want);
    if (want == 0xff) continue;
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], uint64_t(resets[d]));
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], proto && d == detector ? 1 : 0);
    uint32_t fatal_bit = (cause != QD_FATAL_PEER_RESET && d == detector) ? QD_IRQ_FATAL : 0;
    uint32_t v = expect_irq_status(b, d, QD_IRQ_LINK_RESET | QD_IRQ_LINK_UP | fatal_bit, 0);
    if (!fatal_bit) b.say("  %s fatal-error status bit: %u", die_name(d), v & QD_IRQ_FATAL);
    expect_irq(b, d, true, "after a link reset with every interrupt enabled");
    irq_clear(b, d);
  }
}

inline void test_fatal(Bench& b, const TestOptions& o, FatalKind kind) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 30;
  Traffic t;
  t.lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  run_with(b, t, 1500);
  int rounds = kind == FATAL_ENCODING_CASE || kind == FATAL_CREDIT_CASE ? 3 : kind == FATAL_PEER_CASE ? 2 : 1;
  for (int round = 0; round < rounds; ++round) {
    irq_setup(b, 0x1f);
    clear_counters(b);
    int resets[2] = {1, 1};
    bool armed = true, done = false;
    int next = -1;
    int detector = HOME;
    unsigned cause = QD_FATAL_ENCODING;
    bool proto = true;

    if (kind == FATAL_ENCODING_CASE) {
      // Invalid slot kind both ways, then a reserved stream code, each with the CRC resealed
      int sender = round == 1 ? HOME : HOST;
      detector = 1 - sender;
      b.phy.tamper = [&, sender](int d, int half, uint32_t* data, uint64_t) {
        if (d != sender || half != 0 || !armed) return;
        unsigned stream = data[0] & 3, seq = (data[0] >> 2) & 0xff;
        if (round == 2) {
          if (stream != 0) return;
          data[0] = (data[0] & ~3u) | 2u;
          b.say("sent a %s idle flit with reserved stream code 2 and a good CRC", die_name(sender));
        } else {
          if (stream != 1) return;
          bool fresh = next < 0 || seq == unsigned(next);
          next = int((seq + 1) & 0xff);
          uint32_t slot_map = uint32_t(get_bits(data, 19, 14));
          unsigned k = unsigned(get_bits(data, 64, 4));
          if (!fresh || (slot_map & 1) || k == 0) return;
          set_bits(data, 64, 4, 6);
          b.say("sent %s flit %u with slot 0 kind %u changed to 6 and a good CRC", die_name(sender), seq, k);
        }
        reseal(data);
        armed = false;
        done = true;
      };
    } else if (kind == FATAL_CREDIT_CASE) {
      // A credit return above the pool size, with the CRC resealed
      int sender = round == 1 ? HOME : HOST;
      detector = 1 - sender;
      cause = QD_FATAL_CRD_OVF;
      int pool = round == 0 ? 2 : round == 1 ? 0 : 5;
      unsigned value = round == 2 ? 1 : 7;
      if (round < 2) {
        // Let every credit of the pool come home first
        t.on = false;
        b.mc.snoop_rate = 0;
        until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "traffic to drain");
        b.run(300);
      }
      b.phy.tamper = [&, sender, pool, value](int d, int half, uint32_t* data, uint64_t) {
        if (d != sender || half != 0 || !armed) return;
        unsigned stream = data[0] & 3, seq = (data[0] >> 2) & 0xff;
        if (stream != 1) return;
        bool fresh = next < 0 || seq == unsigned(next);
        next = int((seq + 1) & 0xff);
        if (!fresh) return;
        unsigned old = unsigned(get_bits(data, 33 + 3 * pool, 3));
        set_bits(data, 33 + 3 * pool, 3, value);
        reseal(data);
        b.say("sent %s flit %u with a credit return of %u for pool %d (was %u) and a good CRC", die_name(sender), seq,
              value, pool, old);
        armed = false;
        done = true;
      };
      if (round < 2) {
        // An idle link sends payload flits only for traffic, so send one request
        Req r;
        r.op = REQ_EVICT;
        r.laddr = 0x700000 + uint64_t(round);
        r.gmask = 0xf;
        if (sender == HOST) {
          b.host.issue(r);
        } else {
          b.mc.issue_snoop(SNP_SHARED, 0x700010, b.epoch);
        }
      }
    } else if (kind == FATAL_RETRAIN_CASE || kind == FATAL_RETRAIN_ONEWAY_CASE) {
      // Lose the main band until the resynchronization timeouts reach the limit
      cause = QD_FATAL_RETRAIN;
      proto = false;
      bool oneway = kind == FATAL_RETRAIN_ONEWAY_CASE;
      if (!oneway)
        for (int d = 0; d < 2; ++d) reg_write(b, d, QD_REG_REPLAY_TIMEOUT, 0xffff);
      b.phy.tamper = [&, oneway](int d, int half, uint32_t* data, uint64_t now) {
        if (!armed || half != 0 || (oneway && d != HOST)) return;
        flip_bit(data, 100 + int(now % 700));
        done = true;
      };
    } else {
      cause = QD_FATAL_PEER_RESET;
      proto = false;
      detector = round == 0 ? HOST : HOME;
      resets[1 - detector] = 0;
    }

    // Provoke and wait for the link reset
    uint64_t start = b.now;
    size_t sb_mark[2] = {b.phy.sb_log[0].size(), b.phy.sb_log[1].size()};
    if (kind == FATAL_PEER_CASE) {
      b.say("resetting the %s with %zu requests outstanding", die_name(1 - detector), b.host.outstanding.size());
      b.reset_die(1 - detector, 40 + int(b.rng.below(40)));
    } else {
      if (!until_with(b, &t, [&] { return done; }, 20000, "the fault to be injected")) {
        b.phy.tamper = nullptr;
        return;
      }
      b.open_window(detector);
    }
    if (kind == FATAL_RETRAIN_CASE || kind == FATAL_RETRAIN_ONEWAY_CASE) {
      uint64_t falls = b.phy.retrains;
      if (kind == FATAL_RETRAIN_CASE) b.phy.force_retrain(b.now);
      int sender_of_error = -1;
      bool found = until_with(
          b, &t,
          [&] {
            for (int d = 0; d < 2 && sender_of_error < 0; ++d)
              for (size_t i = sb_mark[d]; i < b.phy.sb_log[d].size(); ++i)
                if ((b.phy.sb_log[d][i].second >> 28) == 9) sender_of_error = d;
            return sender_of_error >= 0;
          },
          60000, "a link reset after failed retrains");
      armed = false;
      b.say("main band lost for %llu cycles, %llu PHY falls", (unsigned long long)(b.now - start),
            (unsigned long long)(b.phy.retrains - falls));
      if (!found) {
        b.phy.tamper = nullptr;
        b.run(2000);
        for (int d = 0; d < 2; ++d) {
          Counters c;
          read_counters(b, d, c);
          uint32_t status = link_status_now(b, d);
          b.say("  %s LINK_STATUS 0x%04x", die_name(d), status & 0xffff);
        }
        return;
      }
      detector = sender_of_error;
      for (int d = 0; d < 2; ++d) {
        Counters c;
        read_counters(b, d, c);
        expect_range(b, d, "CNT_RETRAIN", c[C_RETRAIN], 3, 4);
      }
    }
    if (!wait_window(b, &t)) {
      b.phy.tamper = nullptr;
      return;
    }
    b.phy.tamper = nullptr;
    b.say("link back %llu cycles after the fault", (unsigned long long)(b.now - start));
    if (kind == FATAL_RETRAIN_CASE)
      for (int d = 0; d < 2; ++d) reg_write(b, d, QD_REG_REPLAY_TIMEOUT, 256);
    check_after_fatal(b, detector, cause, proto, resets);

    // Traffic resumes
    t.on = true;
    b.mc.snoop_rate = 0.05;
    run_with(b, t, uint64_t(2000 * o.scale));
    uint64_t before = b.completed;
    run_with(b, t, 500);
    if (b.completed == before) b.fail("no request completed after the link came back");
  }
  t.on = false;
  b.mc.snoop_rate = 0;
  b.drain();
}

// Lines of one direction's new flits, to find a flit that ends inside a line it announced
struct StraddleScan {
  int next = -1;
  bool fresh = false;
  int owed = 0;
  uint32_t h0[HALF_WORDS] = {};

  // Data slots owed to a line announced in this flit, 0 unless the flit ends inside such a line
  int flit(const uint32_t* h1) {
    uint32_t slot_map = uint32_t(get_bits(h0, 19, 14));
    int announced = 0;
    bool mask_next = false;
    for (int s = 0; s < 14; ++s) {
      auto bits = [&](int lsb, int width) {
        return s < 7 ? get_bits(h0, 64 + 128 * s + lsb, width) : get_bits(h1, 128 * (s - 7) + lsb, width);
      };
      if ((slot_map >> s) & 1) {
        if (owed > 0) --owed;
        continue;
      }
      unsigned low = unsigned(bits(0, 4)), high = unsigned(bits(64, 4));
      if (mask_next) {
        mask_next = false;
        low = 0;
      } else if (low == MK_C_WREQ) {
        owed += 4;
        ++announced;
        mask_next = bits(68, 1) != 0;
        continue;
      } else if (low != 0 && low < 8) {
        continue;
      }
      if (low == MK_C_DAT) {
        owed += 4;
        ++announced;
      }
      if (high == MK_C_DAT) {
        owed += 4;
        ++announced;
      }
    }
    return announced > 0 && owed > 0 ? owed : 0;
  }

  int half(int which, const uint32_t* data) {
    if (which == 0) {
      fresh = false;
      unsigned seq = (data[0] >> 2) & 0xff;
      if ((data[0] & 3) != 1 || (next >= 0 && seq != unsigned(next))) return 0;
      fresh = true;
      next = int((seq + 1) & 0xff);
      memcpy(h0, data, sizeof h0);
      return 0;
    }
    return fresh ? flit(data) : 0;
  }
};

// Retrain right after a flit that ends inside a line, with the line's consumer stalled
inline void test_r1_straddle(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.mc.lat_min = 5;
  b.mc.lat_max = 10;
  clear_counters(b);
  uint64_t next_line = 0x800000;
  const int offsets[4] = {0, 1, 2, 5};
  for (int round = 0; round < 8; ++round) {
    int sender = round % 4 == 3 ? HOST : HOME;
    set_backpressure(b, 1.0);
    if (sender == HOME) b.host.rdat_ready = 0;
    else b.mc.req_ready = 0;
    StraddleScan scan;
    uint64_t trigger = 0, scanned = 0;
    int owed = 0;
    b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
      if (d != sender || trigger) return;
      // Take the first flit that ends with part of a line, or after 40 flits one that ends with a bare header
      int n = scan.half(half, data);
      if (half == 1 && scan.fresh) ++scanned;
      if (n && (n < 4 || scanned > 40)) {
        trigger = now;
        owed = n;
      }
    };
    for (int i = 0; i < 256; ++i) {
      Req r;
      r.laddr = next_line++;
      r.gmask = 0xf;
      if (sender == HOME) {
        // Completions and snoops between the lines shift where a line starts
        r.op = i % 3 == 0 ? REQ_EVICT : i % 3 == 1 ? REQ_RD_SHARED : REQ_RD_CUR;
        if (i % 16 == 5) b.mc.issue_snoop(SNP_SHARED, 0x880000 + uint64_t(i), b.epoch);
      } else {
        r.op = REQ_WR_LINE;
        r.mask = i % 4 == 0 ? 0x00ff00ff00ff00ffull : ~0ull;
        r.gmask = mask_granules(r.mask);
        r.data = b.rng.line();
      }
      b.host.issue(r);
    }
    if (!b.run_until([&] { return trigger != 0; }, 8000, "a flit that ends inside a line")) {
      b.phy.tamper = nullptr;
      return;
    }
    int offset = offsets[round % 4];
    b.run_until([&] { return b.now >= trigger + 31 + uint64_t(offset); }, 100, "the retrain point");
    b.say("round %d: PHY retrain %d cycles after the %s flit with a line header and %d of its data slots reached the %s",
          round, offset, die_name(sender), 4 - owed, die_name(1 - sender));
    b.phy.tamper = nullptr;
    uint64_t falls = b.phy.retrains;
    b.phy.force_retrain(b.now);
    if (!wait_relinked(b, nullptr, falls)) return;
    b.run(500);
    set_backpressure(b, 1.0);
    if (!b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 30000, "the stalled lines to complete")) return;
  }
  check_no_link_reset(b);
  b.say("the read-data and write-line pools used in full after the retrains");
  pool_run(b, 0, -1, next_line);
  pool_run(b, 4, -1, next_line);
  check_no_link_reset(b);
  b.drain();
}

// Link reset with a snoop of a modified line still open
inline void test_r2_snoop_unknown(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.mc.lat_min = 5;
  b.mc.lat_max = 10;
  const char* where[3] = {"held in the host's snoop queue", "held by the host agent",
                          "answered by the host agent around the link reset"};
  for (int round = 0; round < 6; ++round) {
    uint64_t line = 0x900000 + uint64_t(round) * 5;
    Req r;
    r.op = REQ_RD_UNIQUE;
    r.laddr = line;
    r.gmask = 0xf;
    if (!one_request(b, r)) return;
    if (!b.host.cache.count(line)) {
      b.fail("the host holds no copy of line 0x%llx after a read for ownership", (unsigned long long)line);
      return;
    }
    b.host.cache[line].state = 3;
    b.host.cache[line].data = b.rng.line();
    int variant = round % 3;
    if (variant == 0) b.host.snp_ready = 0;
    else b.host.srsp.show_rate = b.host.sdat.show_rate = 0;

    // Snoop the modified line and hold its answer
    size_t mark = b.mc.answer_log.size();
    uint64_t snoops = b.phy.monitor[HOME].kinds[MK_C_SNP];
    b.mc.issue_snoop(SNP_INV, line, b.epoch);
    int id = b.mc.snp.queue.back().msg.id;
    if (!b.run_until([&] { return b.phy.monitor[HOME].kinds[MK_C_SNP] > snoops; }, 3000, "the snoop to cross")) return;
    b.run(80);
    if (variant != 0 && !b.host.sdat.busy()) b.fail("the host agent did not get the snoop of the modified line");
    int die = round % 2;
    b.say("round %d: link reset from the %s with snoop %d of modified line 0x%llx %s", round, die_name(die), id,
          (unsigned long long)line, where[variant]);
    reg_write(b, die, QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET);
    b.open_window(die);
    if (variant == 2) {
      b.run(b.rng.below(60));
      b.host.srsp.show_rate = b.host.sdat.show_rate = 1.0;
    }
    if (!wait_window(b, nullptr)) return;
    set_backpressure(b, 1.0);
    b.run(2000);

    // Exactly one answer, ST_UNKNOWN unless the agent's own answer got there first
    int unknown = 0, own = 0, other = 0;
    for (size_t i = mark; i < b.mc.answer_log.size(); ++i) {
      const McModel::Answer& a = b.mc.answer_log[i];
      if (a.id != id) continue;
      b.say("  snoop %d answered: %s op %u status %u", id, a.data ? "data" : "response", a.op, a.status);
      if (!a.data && a.op == RSP_CMP && a.status == ST_UNKNOWN) ++unknown;
      else if (a.data && a.op == DAT_SNP_I && a.status == ST_OK) ++own;
      else ++other;
    }
    if (other) b.fail("snoop %d of a modified line was answered as invalid or with a wrong status", id);
    if (unknown + own + other != 1) b.fail("snoop %d was answered %d times", id, unknown + own + other);
    if (variant != 2 && unknown != 1) b.fail("snoop %d open at the link reset was not answered ST_UNKNOWN", id);
    if (b.mc.open_snoops.count(id)) b.fail("snoop %d is still open after the link reset", id);
  }
  b.drain();
}

// Resets released with a skew around the PARAM repeat and the sideband latency
inline void test_r4_skew(Bench& b, const TestOptions& o, int first) {
  b.phy.cfg.sb_ready_rate = 1.0;
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.mc.lat_min = 5;
  b.mc.lat_max = 10;
  const int skews[] = {0,  2,  4,  8,  14, 16,  17,  18,  19,  20,  21,  22,  23,  24,  25,  26,  28,  32,
                       40, 50, 60, 62, 63, 64,  65,  66,  68,  72,  78,  80,  81,  82,  83,  84,  85,  86,
                       87, 88, 90, 96, 100, 120, 127, 128, 129, 144, 146, 147, 148, 149, 150, 152, 160, 200};
  int late = 1 - first, covered = 0, points = 0;
  uint64_t next_line = 0xa00000;
  for (int skew : skews) {
    ++points;
    bool phy_down = points % 2 == 0;
    size_t mark[2] = {b.phy.sb_log[0].size(), b.phy.sb_log[1].size()};
    uint64_t start = b.now;
    b.reset_die(first, 30);
    b.reset_die(late, 30 + skew);
    if (phy_down) b.phy.force_retrain(b.now);
    if (!b.run_until([&] { return !b.window_open; }, 40000, "the link after skewed resets")) {
      b.say("skew %d with the PHY %s: link did not come up", skew, phy_down ? "down" : "up");
      return;
    }

    // Did the late die receive a PARAM before it sent its first?
    uint64_t late_up = start + 30 + uint64_t(skew) + 4, late_first = ~0ull;
    for (size_t i = mark[late]; i < b.phy.sb_log[late].size(); ++i)
      if ((b.phy.sb_log[late][i].second >> 28) == 1) {
        late_first = b.phy.sb_log[late][i].first;
        break;
      }
    bool early_param = false;
    for (size_t i = mark[first]; i < b.phy.sb_log[first].size(); ++i) {
      const auto& m = b.phy.sb_log[first][i];
      uint64_t arrive = m.first + uint64_t(b.phy.cfg.sb_latency);
      if ((m.second >> 28) == 1 && arrive >= late_up && arrive < late_first) early_param = true;
    }
    covered += early_param;
    b.say("skew %3d, PHY %s at release: link active after %llu cycles%s", skew, phy_down ? "down" : "up",
          (unsigned long long)(b.now - start), early_param ? ", late die received a PARAM before sending its own" : "");

    // Traffic over the new link
    for (int i = 0; i < 6; ++i) {
      Req r;
      r.laddr = next_line++;
      r.gmask = 0xf;
      r.op = i % 2 ? REQ_RD_CUR : REQ_WR_LINE;
      if (r.op == REQ_WR_LINE) {
        r.mask = ~0ull;
        r.data = b.rng.line();
      }
      b.host.issue(r);
    }
    if (!b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 8000, "requests over the new link")) return;
  }
  b.say("%d of %d skews had the late die receive a PARAM before sending its own", covered, points);
  if (covered < 2) b.fail("only %d skews covered a PARAM received before the die sent its own", covered);
  b.drain();
}

// Long run with one flit in 1,000 corrupted each way, counters compared at the end
inline void test_errors_long(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 10;
  b.mc.lat_max = 30;
  std::vector<uint64_t> lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(lines.begin(), lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  random_traffic(b, lines, 300);
  clear_counters(b);
  Wire w0 = Wire::of(b);
  b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = 1e-3;
  random_traffic(b, lines, uint64_t(200000 * o.scale));
  b.phy.cfg.flit_error_rate[0] = b.phy.cfg.flit_error_rate[1] = 0;
  b.mc.snoop_rate = 0;
  until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "traffic to drain");
  b.run(1000);
  check_error_counters(b, w0);
  b.drain();
}

}  // namespace qd
