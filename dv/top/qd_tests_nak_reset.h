// NAK count across the start of a link reset

#pragma once

#include <map>
#include <vector>

#include "qd_tests_reset_cut.h"

namespace qd {

// CNT_NAK_SENT counts the NAK bit of every half 0 whose last beat a die hands to the PHY while phy_link_up is high,
// also the half 0 that a link reset lets the die complete. Under traffic both ways, half 1 of a new payload flit of one
// die is damaged on the wire, which opens an error episode at the other die and owes one NAK in its next half 0, and
// software writes LINK_CTRL bit 1 on that receiving die with the access phase swept from FIRST_OFFSET to LAST_OFFSET
// cycles after the cycle R in which the damaged half reaches it, so that the link reset starts (two cycles after the
// access phase) on each side of the cycle in which the owed NAK enters a half 0. The dies take turns. Each die's
// CNT_NAK_SENT, cleared at the start, must equal the NAK bits the PHY took from it over the run. So that the check
// cannot pass without meeting the case, enough sweeps must have put a NAK of the resetting die on the wire after its
// LINK_CTRL write, and some of them after the link reset's start.
inline void test_nak_count_link_reset(Bench& b, const TestOptions& o, bool x8) {
  CreditWatch watch(b);

  // Shorten the PHY's retrain, which every link reset takes, to keep the run short
  b.phy.cfg.down_cycles = 100;
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  b.mc.lat_min = 2;
  b.mc.lat_max = 20;
  Pressure pressure(b, axi, st, watch);
  pressure.requests = Pressure::REQ_MIXED;
  if (x8 && !degrade_to_x8(b, [&] { pressure.tick(); })) return;
  const uint64_t latency = uint64_t(b.phy.cfg.latency);

  // Clear the counters with traffic running and no damaged half anywhere, so that no NAK is due
  pressure.run(300);
  Wire cleared = Wire::of(b);
  clear_counters(b);
  Wire start = Wire::of(b);
  for (int d = 0; d < 2; ++d)
    if (start.nak_tx[d] != cleared.nak_tx[d])
      b.fail("the %s sent a NAK while the counters were cleared, with no damaged half on the wire", die_name(d));

  // Damage half 1 of the next new payload flit of the sending die, note the cycle it reaches the peer, and note every
  // half 0 with the NAK bit that the resetting die hands to the PHY while its link is up
  int sender = -1, resetter = -1;
  bool armed = false, corrupting = false;
  int next_new[2] = {-1, -1};
  uint64_t session = 0, arrival = 0;
  unsigned damaged_seq = 0;
  std::vector<uint64_t> naks;
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
    if (b.phy.retrains != session) {
      session = b.phy.retrains;
      next_new[0] = next_new[1] = -1;
    }
    if (half == 0) {
      unsigned seq = (data[0] >> 2) & 0xff;
      bool fresh = (data[0] & 3) == 1 && (next_new[d] < 0 || seq == unsigned(next_new[d]));
      if (fresh) next_new[d] = int((seq + 1) & 0xff);
      if (d == sender && armed && fresh) {
        armed = false;
        corrupting = true;
        damaged_seq = seq;
      }
      if (d == resetter && ((data[0] >> 18) & 1)) naks.push_back(now);
      return;
    }
    if (d == sender && corrupting) {
      corrupting = false;
      int flips = 1 + int(b.rng.below(3));
      for (int i = 0; i < flips; ++i) flip_bit(data, int(b.rng.below(896)));
      arrival = now + latency;
    }
  };

  // Offsets of the access phase from R, each used once with each die resetting in each of two passes. At the first
  // offsets the link reset starts early enough that no NAK goes out, at the last ones the NAK leaves before the write,
  // and those between put the NAK's half 0 on the wire after the write, some of them after the link reset's start.
  const int FIRST_OFFSET = x8 ? 2 : 0, LAST_OFFSET = x8 ? 7 : 5, PASSES = 2;
  const int MIN_HITS = 4, MIN_LATE = 2;
  int sweeps = 0, hits = 0, late = 0;
  std::map<int64_t, int> nak_after_start;  // NAK half 0 cycle less the link reset's start, over the hits
  std::map<int, int> hit_offsets;
  const int OFFSETS = LAST_OFFSET - FIRST_OFFSET + 1, SWEEPS = 2 * OFFSETS * PASSES;
  for (int index = 0; index < SWEEPS && b.errors <= b.max_errors; ++index) {
    int offset = FIRST_OFFSET + index / 2 % OFFSETS, die = index % 2;
    ++sweeps;
    int peer = 1 - die;
    pressure.run(100 + b.rng.below(100));
    b.poll = false;
    if (!pressure.run_until([&] { return b.apb[die].idle(); }, 200, "the register port to go idle")) return;

    // Damage a flit of the peer and find the cycle R at which its half 1 reaches the die
    naks.clear();
    arrival = 0;
    sender = peer;
    resetter = die;
    corrupting = false;
    armed = true;
    if (!pressure.run_until([&] { return arrival != 0; }, 2000, "a new payload flit to damage")) return;
    uint64_t access = uint64_t(int64_t(arrival) + offset);
    if (b.now + 1 > access) {
      b.fail("the LINK_CTRL write for offset %d could not be placed at cycle %llu", offset,
             (unsigned long long)access);
      return;
    }

    // Write LINK_CTRL bit 1 with its access phase in the chosen cycle
    while (b.now + 1 < access && b.errors <= b.max_errors) pressure.step();
    uint64_t written = 0;
    b.apb[die].ops.push_back(
        {true, QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET, [&](uint32_t, bool) { written = b.now; }});
    watch.link_reset();
    b.open_window(die);
    pressure.step();
    pressure.step();
    if (written != access) {
      b.fail("the LINK_CTRL write for offset %d completed at cycle %llu, not %llu", offset,
             (unsigned long long)written, (unsigned long long)access);
      return;
    }
    b.poll = true;
    if (!pressure.run_until([&] { return !b.window_open; }, 80000, "the link after the link reset")) return;
    sender = resetter = -1;

    // A NAK of the die on the wire after the write shows that the owed NAK met the link reset
    uint64_t reset_start = written + 2;
    int after_write = 0, after_start = 0;
    std::string cycles;
    for (uint64_t cycle : naks) {
      cycles += " " + std::to_string(int64_t(cycle) - int64_t(reset_start));
      if (cycle >= written) {
        ++after_write;
        ++nak_after_start[int64_t(cycle) - int64_t(reset_start)];
      }
      if (cycle > reset_start) ++after_start;
    }
    if (after_write) {
      ++hits;
      ++hit_offsets[offset];
    }
    if (after_start) ++late;
    b.say("sweep %d: the %s damaged half 1 of flit %u, which reached the %s at %llu; LINK_CTRL written at R%+d "
          "(%llu), link reset from %llu; NAK half 0s of the %s at%s%s cycles from the link reset's start%s",
          sweeps, die_name(peer), damaged_seq, die_name(die), (unsigned long long)arrival, offset,
          (unsigned long long)written, (unsigned long long)reset_start, die_name(die), cycles.empty() ? " no" : "",
          cycles.c_str(), after_start ? ", after the start" : after_write ? ", after the write" : "");

    // Check the causes of both link resets, and note where the NAK counts first part from the wire
    unsigned want[2];
    want[die] = QD_FATAL_NONE;
    want[peer] = QD_FATAL_PEER_ERROR;
    for (int d = 0; d < 2; ++d) {
      unsigned cause = fatal_cause(link_status_now(b, d));
      if (cause != want[d]) b.fail("%s last link reset cause %u, expected %u", die_name(d), cause, want[d]);
    }
    pressure.run(200);
    for (int d = 0; d < 2; ++d) {
      uint32_t sent = 0;
      if (!reg_read(b, d, QD_REG_CNT_NAK_SENT, sent)) return;
      uint64_t wire = b.phy.tx_nak[d] - start.nak_tx[d];
      if (sent != wire)
        b.say("  %s CNT_NAK_SENT %u, the wire %llu since the clear", die_name(d), sent, (unsigned long long)wire);
    }
  }
  b.phy.tamper = nullptr;
  b.say("%d link resets, in %d of them the resetting die sent a NAK after the LINK_CTRL write, in %d after the link "
        "reset's start",
        sweeps, hits, late);
  for (auto& entry : hit_offsets) b.say("  write at R%+d: %d", entry.first, entry.second);
  for (auto& entry : nak_after_start)
    b.say("  NAK half 0 %lld cycles from the link reset's start: %d", (long long)entry.first, entry.second);
  if (hits < MIN_HITS)
    b.fail("only %d link resets met a NAK of the resetting die after the write, at least %d are needed", hits,
           MIN_HITS);
  if (late < MIN_LATE)
    b.fail("only %d link resets met a NAK of the resetting die after their start, at least %d are needed", late,
           MIN_LATE);
  if (!pressure.drain(20000)) return;
  watch.report("at the end");

  // Compare the NAK counts with the wire, and count every link reset on both dies
  Wire end = Wire::of(b);
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_NAK_SENT, c[C_NAK_SENT], end.nak_tx[d] - start.nak_tx[d]);
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], uint64_t(sweeps));
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
    b.say("  %s NAK bits received on the wire %llu, CNT_NAK_RCVD %u, not compared: a NAK that arrives in a link reset "
          "is not counted",
          die_name(d), (unsigned long long)(end.nak_rx[d] - start.nak_rx[d]), c[C_NAK_RCVD]);
  }
  if (end.nak_tx[0] + end.nak_tx[1] == start.nak_tx[0] + start.nak_tx[1])
    b.fail("no NAK was sent, so the NAK count check is empty");
  axi_summary(b, axi, &st);
  (void)o;
  b.drain(60000);
}

inline bool nak_reset_test_known(const std::string& name) {
  return name == "nak_count_link_reset_x16" || name == "nak_count_link_reset_x8";
}

inline void run_nak_reset_test(Bench& b, const TestOptions& o, const std::string& name) {
  if (name == "nak_count_link_reset_x16") test_nak_count_link_reset(b, o, false);
  if (name == "nak_count_link_reset_x8") test_nak_count_link_reset(b, o, true);
}

}  // namespace qd
