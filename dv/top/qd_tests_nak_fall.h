// NAK count at a PHY fall

#pragma once

#include "qd_tests_link.h"

namespace qd {

// One corrupted half and the PHY fall planned after it
struct FallPlan {
  bool armed = false;
  int sender = 0, half = 0, offset = 0;
  bool payload = false;
  uint64_t arrival = 0, fall = 0;
  bool nak_before_fall = false;
};

// Counters read around one sweep
struct SweepCounts {
  uint32_t crc[2] = {0, 0};
  uint32_t nak_sent[2] = {0, 0};
};

inline bool read_sweep_counts(Bench& b, int receiver, SweepCounts& c) {
  for (int h = 0; h < 2; ++h)
    if (!reg_read(b, receiver, QD_REG_CNT_CRC_ERR_H0 + 4u * uint32_t(h), c.crc[h])) return false;
  for (int d = 0; d < 2; ++d)
    if (!reg_read(b, d, QD_REG_CNT_NAK_SENT, c.nak_sent[d])) return false;
  return true;
}

// Corrupt one half of a flit on its way to a die and drop the PHY 1 to 9 cycles (x16) or 1 to 17 (x8) after that
// half is at the die's PHY input, so that the die judges it around the fall and places its NAK in a half 0 that may
// never reach the wire. Each die counts in CNT_NAK_SENT only the NAKs of halves it hands to the PHY with the link up.
inline void test_nak_count_link_fall(Bench& b, const TestOptions& o, bool x8) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 0.9);
  b.mc.lat_min = 5;
  b.mc.lat_max = 30;
  Traffic t;
  t.lines = line_pool(b.rng, 64);
  b.mc.snoop_lines.assign(t.lines.begin(), t.lines.begin() + 8);
  b.mc.snoop_rate = 0.05;
  run_with(b, t, 500);
  if (x8 && !degrade_to_x8(b, [&] { t.tick(b); })) return;
  run_with(b, t, 500);
  const uint64_t latency = uint64_t(b.phy.cfg.latency);

  // Corrupt the chosen half of the sender's next flit, plan the fall and watch the receiver's NAKs until it
  FallPlan plan;
  bool payload[2] = {false, false};
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
    if (half == 0) payload[d] = (data[0] & 3) == 1;
    if (d == 1 - plan.sender && half == 0 && ((data[0] >> 18) & 1) && plan.arrival != 0 && now >= plan.arrival &&
        now < plan.fall)
      plan.nak_before_fall = true;
    if (!plan.armed || d != plan.sender || half != plan.half) return;
    int flips = 1 + int(b.rng.below(3));
    for (int i = 0; i < flips; ++i) flip_bit(data, 64 + int(b.rng.below(896)));
    plan.armed = false;
    plan.payload = payload[d];
    plan.arrival = now + latency;
    plan.fall = plan.arrival + uint64_t(plan.offset);
    b.phy.fall_at(plan.fall);
  };

  clear_counters(b);
  Wire start = Wire::of(b);
  const int OFFSETS = 9;
  int sweeps = 0, landed = 0, judged = 0, judged_late = 0, diverged = 0;
  for (int sweep = 0; sweep < 2 * OFFSETS && b.errors <= b.max_errors; ++sweep) {
    int sender = sweep % 2, receiver = 1 - sender;
    int half = (sweep / 2 + sweep) % 2;
    run_with(b, t, 400 + b.rng.below(200));
    SweepCounts before, after;
    if (!read_sweep_counts(b, receiver, before)) return;
    Wire wire_before = Wire::of(b);
    ++sweeps;

    // Arm the corruption and wait for the relink after the planned fall
    plan = FallPlan();
    plan.sender = sender;
    plan.half = half;
    plan.offset = 1 + (x8 ? 2 : 1) * (sweep / 2);
    uint64_t falls = b.phy.retrains;
    plan.armed = true;
    if (!until_with(b, &t, [&] { return !plan.armed; }, 2000, "a flit to corrupt")) return;
    if (!wait_relinked(b, &t, falls)) return;
    if (b.phy.retrains != falls + 1 || b.phy.last_fall != plan.fall)
      b.fail("sweep %d: the PHY fell at cycle %llu, %llu times, not once at cycle %llu", sweep,
             (unsigned long long)b.phy.last_fall, (unsigned long long)(b.phy.retrains - falls),
             (unsigned long long)plan.fall);
    else
      ++landed;
    run_with(b, t, 300);
    if (!read_sweep_counts(b, receiver, after)) return;

    // Check the half reached the receiver, and note whether it judged it and where its NAK went
    Wire wire_after = Wire::of(b);
    auto bad = [&](int d, int h) { return wire_after.bad[d][h] - wire_before.bad[d][h]; };
    uint64_t reached = bad(receiver, half);
    uint64_t other = bad(receiver, 1 - half) + bad(sender, 0) + bad(sender, 1);
    uint32_t counted = after.crc[half] - before.crc[half];
    bool judged_here = reached == 1 && counted == 1;
    if (reached != 1 || other != 0)
      b.fail("sweep %d: %llu corrupted halves %d reached the %s and %llu other bad halves, expected 1 and 0", sweep,
             (unsigned long long)reached, half, die_name(receiver), (unsigned long long)other);
    judged += judged_here;
    judged_late += judged_here && !plan.nak_before_fall;
    b.say("sweep %d: %s %s flit half %d corrupted, at the %s at cycle %llu, PHY fall %d cycle%s later; "
          "CNT_CRC_ERR_H%d +%u, NAK on the wire before the fall: %s",
          sweep, die_name(sender), plan.payload ? "payload" : "idle", half, die_name(receiver),
          (unsigned long long)plan.arrival, plan.offset, plan.offset == 1 ? "" : "s", half, counted,
          plan.nak_before_fall ? "yes" : "no");
    for (int d = 0; d < 2; ++d) {
      uint32_t sent = after.nak_sent[d] - before.nak_sent[d];
      uint64_t seen = wire_after.nak_tx[d] - wire_before.nak_tx[d];
      b.say("  %s NAKs counted %u, on the wire %llu", die_name(d), sent, (unsigned long long)seen);
      if (sent != seen) ++diverged;
    }
  }
  b.phy.tamper = nullptr;

  // Let the traffic drain, then compare every die's counters with the wire
  t.on = false;
  b.mc.snoop_rate = 0;
  until_with(b, nullptr, [&] { return b.host.idle() && b.mc.idle(); }, 30000, "traffic to drain");
  b.run(1000);
  Wire end = Wire::of(b);
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_NAK_SENT, c[C_NAK_SENT], end.nak_tx[d] - start.nak_tx[d]);
    expect_count(b, d, C_RETRAIN, c[C_RETRAIN], end.retrains - start.retrains);
    expect_count(b, d, C_CRC_H0, c[C_CRC_H0], end.bad[d][0] - start.bad[d][0]);
    expect_count(b, d, C_CRC_H1, c[C_CRC_H1], end.bad[d][1] - start.bad[d][1]);
    expect_count(b, d, C_NAK_RCVD, c[C_NAK_RCVD], end.nak_rx[d] - start.nak_rx[d]);
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], 0);
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
  }
  if (end.retrains - start.retrains != uint64_t(sweeps))
    b.fail("%llu PHY falls in %d sweeps", (unsigned long long)(end.retrains - start.retrains), sweeps);

  // Fail a run that never had a die judge a half just before the fall with its NAK still unsent
  b.say("%d sweeps, %d falls at the planned cycle, %d corrupted halves judged, %d of them with no NAK on the wire "
        "before the fall, %d die counts off the wire in a sweep",
        sweeps, landed, judged, judged_late, diverged);
  if (judged < 4) b.fail("only %d of %d sweeps had the corrupted half judged", judged, sweeps);
  if (judged_late < 2)
    b.fail("only %d sweeps judged a corrupted half with no NAK on the wire before the fall", judged_late);
  b.drain();
}

inline bool nak_fall_test_known(const std::string& name) {
  return name == "nak_count_link_fall_x16" || name == "nak_count_link_fall_x8";
}

inline void run_nak_fall_test(Bench& b, const TestOptions& o, const std::string& name) {
  test_nak_count_link_fall(b, o, name == "nak_count_link_fall_x8");
}

}  // namespace qd
