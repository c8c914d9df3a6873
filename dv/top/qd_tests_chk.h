// Abandoned drain and replay timer edge tests

#pragma once

#include "qd_tests_lp.h"

namespace qd {

// Sideband message types, in bits 31:28
constexpr uint32_t SB_TYPE_DRAINED = 3;
constexpr uint32_t SB_TYPE_LP_NAK = 8;

// The peer abandons the drain on a short drain timer of its own, stepped so that its LP_NAK reaches the requester
// in every cycle around the one in which the requester becomes quiet. A DRAINED that the requester queued as the
// drain was abandoned can still leave it, and the peer must drop it and stay active.
inline void test_lp_nak_at_quiet(Bench& b, const TestOptions& o) {
  b.phy.cfg.sb_ready_rate = 1.0;
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);

  // Note the cycle in which an LP_NAK reaches each die
  uint64_t nak_at[2] = {0, 0};
  b.phy.sb_delivered = [&](int to, uint32_t msg, uint64_t now) {
    if ((msg >> 28) == SB_TYPE_LP_NAK && nak_at[to] == 0) nak_at[to] = now;
  };

  bool ok = true;
  for (int requester : {HOST, HOME}) {
    int peer = 1 - requester;
    int nak_first = 0, drained_first = 0, crossed = 0, slept = 0;
    std::map<int64_t, int> gaps;
    for (int latency : {4, 17, 40}) {
      b.phy.cfg.sb_latency = latency;
      for (int drain = 12; drain <= 30 && ok; ++drain) {
        reg_write(b, peer, QD_REG_LP_DRAIN, uint32_t(drain));

        // Let the peer see no request for longer than 64 cycles, so that it answers LP_ACK
        b.run(200);
        nak_at[requester] = 0;
        size_t mark = b.phy.sb_log[requester].size();
        request_lp(b, requester);
        if (!b.run_until([&] { return nak_at[requester] != 0 || both_in(b, QD_LS_LP); }, 5000,
                         "the peer's LP_NAK or both dies in low power")) {
          ok = false;
          break;
        }

        // Wake both dies by software if they finished the drain before the peer's timer, which the shortest
        // sideband latency allows
        if (nak_at[requester] == 0) {
          ++slept;
          b.say("latency %d, drain timer %d: both dies entered low power before the timer", latency, drain);
          uint64_t falls = b.phy.retrains;
          start_wake(b, requester == HOST ? 1 : 2);
          if (!wait_relinked(b, nullptr, falls)) {
            ok = false;
            break;
          }
        }

        // Place the requester's DRAINED messages of this attempt against the arrival of the LP_NAK
        b.run(2 * uint64_t(latency) + 100);
        int64_t gap = 0;
        bool sent = false;
        for (size_t i = mark; i < b.phy.sb_log[requester].size(); ++i) {
          const auto& entry = b.phy.sb_log[requester][i];
          if ((entry.second >> 28) != SB_TYPE_DRAINED) continue;
          sent = true;
          gap = int64_t(entry.first) - int64_t(nak_at[requester]);
        }
        if (nak_at[requester] != 0) {
          if (!sent) {
            ++nak_first;
          } else if (gap < 0) {
            ++drained_first;
          } else {
            ++crossed;
            ++gaps[gap];
          }
        }

        // Check the outcomes. The requester leaves the drain on the LP_NAK or is woken by it from low power, and the
        // peer's drain ends on its own timer unless it entered low power first.
        if (!b.run_until([&] { return b.both_active(); }, 40000, "both links active after the attempt")) {
          ok = false;
          break;
        }
        unsigned seen_requester = lp_result(b, requester), seen_peer = lp_result(b, peer);
        if (b.verbose || (nak_at[requester] != 0 && sent && gap >= 0))
          b.say("latency %d, drain timer %d: requester %s, peer %s, last DRAINED %lld cycles after the LP_NAK",
                latency, drain, lp_result_name(seen_requester), lp_result_name(seen_peer), (long long)gap);
        if (seen_requester != QD_LP_PEER && seen_requester != QD_LP_WOKEN)
          b.fail("latency %d, drain timer %d: %s low-power result %s, expected peer or woken", latency, drain,
                 die_name(requester), lp_result_name(seen_requester));
        if (seen_peer != QD_LP_TIMEOUT && seen_peer != QD_LP_WOKEN)
          b.fail("latency %d, drain timer %d: %s low-power result %s, expected drain timeout or woken", latency,
                 drain, die_name(peer), lp_result_name(seen_peer));
      }
    }
    if (!ok) break;
    b.say("%s asks: no DRAINED sent %d times, last DRAINED before the LP_NAK %d times, after it %d times, both in "
          "low power %d times",
          die_name(requester), nak_first, drained_first, crossed, slept);
    for (auto& entry : gaps)
      b.say("  DRAINED %lld cycles after the LP_NAK reached the %s: %d times", (long long)entry.first,
            die_name(requester), entry.second);
    if (nak_first == 0 || crossed == 0)
      b.fail("the LP_NAK did not reach the %s on both sides of its quiet cycle", die_name(requester));
    reg_write(b, peer, QD_REG_LP_DRAIN, 4096);
  }
  b.phy.sb_delivered = nullptr;

  // Check that the link still carries traffic
  if (ok) {
    Traffic t;
    t.lines = line_pool(b.rng, 16);
    uint64_t done = b.completed;
    run_with(b, t, 1500);
    t.on = false;
    if (b.completed == done) b.fail("no request completed after the abandoned drains");
  }
  b.drain();
}

// Largest delay from the write of a REPLAY_TIMEOUT below the running count to the first replayed flit at the PHY:
// the transmit pipeline and one flit, far below the smallest value written here
constexpr uint64_t TIMER_REPLAY_CYCLES = 24;

// Software writes REPLAY_TIMEOUT below the cycles that the replay timer has already counted, while every flit of
// the other die is damaged so that no ack arrives. The timer has then run past the new value, so it expires at
// once and a timer replay follows within a few cycles of the write.
inline void test_replay_timeout_lowered(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  struct Case {
    uint64_t wait;
    uint32_t value;
  };
  const Case cases[] = {{150, 100}, {457, 157}, {700, 300}, {900, 450}};
  uint64_t next_line = 0x520000;
  bool damage = false;
  int other = HOME;
  b.phy.tamper = [&](int d, int, uint32_t* data, uint64_t now) {
    if (d == other && damage) flip_bit(data, 64 + int(now % 800));
  };

  // One lowered write at one offset into the wait; false once the bench has failed
  auto lowered = [&](const Case& c, int sender) {
    other = 1 - sender;
    reg_write(b, sender, QD_REG_REPLAY_TIMEOUT, 1000);

    // Keep the other die's timer from expiring on a flit of its own, such as a credit return, that the damage hides
    reg_write(b, other, QD_REG_REPLAY_TIMEOUT, 0xffff);
    b.run(200);
    clear_counters(b);

    // Damage every half the other die transmits, so that the sender sees no ack
    damage = true;
    b.run(100);

    // Send one flit from the sender and hold its answer at the other die's port
    uint64_t first_new = b.phy.monitor[sender].new_flits;
    if (sender == HOST) {
      b.mc.req_ready = 0;
      Req r;
      r.op = REQ_RD_SHARED;
      r.laddr = next_line++;
      r.gmask = 0xf;
      b.host.issue(r);
    } else {
      b.host.snp_ready = 0;
      b.mc.issue_snoop(SNP_SHARED, next_line++, b.epoch);
    }
    if (!b.run_until([&] { return b.phy.monitor[sender].new_flits > first_new; }, 3000, "the sender's flit"))
      return false;
    uint64_t start = b.now;
    uint64_t replays = b.phy.monitor[sender].replay_starts;

    // Lower the timeout below the count while the timer runs
    b.run(c.wait - std::min<uint64_t>(c.wait, 4));
    if (b.phy.monitor[sender].replay_starts != replays)
      b.fail("%s replayed %llu cycles into the wait, before its timeout of 1000", die_name(sender),
             (unsigned long long)(b.now - start));
    reg_write(b, sender, QD_REG_REPLAY_TIMEOUT, c.value);
    uint64_t written = b.now;
    b.say("%s: REPLAY_TIMEOUT lowered from 1000 to %u, %llu cycles into the wait", die_name(sender), c.value,
          (unsigned long long)(written - start));
    bool replayed =
        b.run_until([&] { return b.phy.monitor[sender].replay_starts > replays; }, 2000, "the timer replay");
    if (replayed) {
      uint64_t delay = b.now - written;
      b.say("  timer replay at the PHY %llu cycles after the write", (unsigned long long)delay);
      if (delay > TIMER_REPLAY_CYCLES)
        b.fail("%s replayed %llu cycles after REPLAY_TIMEOUT was lowered below its count, expected within %llu",
               die_name(sender), (unsigned long long)delay, (unsigned long long)TIMER_REPLAY_CYCLES);
    }

    // Let the acks through again and release the held answer
    damage = false;
    for (int d = 0; d < 2; ++d) reg_write(b, d, QD_REG_REPLAY_TIMEOUT, 256);
    b.mc.req_ready = 1.0;
    b.host.snp_ready = 1.0;
    if (!replayed) return false;
    if (!b.run_until([&] { return b.host.idle() && b.mc.idle(); }, 20000, "the held answer to complete")) return false;
    b.run(300);

    // One expiry and one replay at the sender, no retrain and no link reset
    Counters counts;
    if (!read_counters(b, sender, counts)) return false;
    expect_count(b, sender, C_TIMER, counts[C_TIMER], 1);
    expect_count(b, sender, C_REPLAY, counts[C_REPLAY], 1);
    expect_count(b, sender, C_RETRAIN, counts[C_RETRAIN], 0);
    expect_count(b, sender, C_LINK_RESET, counts[C_LINK_RESET], 0);
    return true;
  };

  bool ok = true;
  for (const Case& c : cases)
    for (int sender : {HOST, HOME})
      if (ok) ok = lowered(c, sender);
  b.phy.tamper = nullptr;
  b.drain();
}

}  // namespace qd
