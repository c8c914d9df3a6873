// Receive commit window tests

#pragma once

#include "qd_tests_credit.h"

namespace qd {

enum WindowEvent : int { WE_SOFT_RESET, WE_FATAL_RESET, WE_RETRAIN, WE_CRC, WE_KINDS };

inline const char* window_event_name(int kind) {
  static const char* names[WE_KINDS] = {"software link reset", "fatal link reset", "PHY retrain", "CRC error"};
  return names[kind];
}

// Last half of a flit one die transmitted, with the cycle it is at the peer's PHY input
struct FlitArrival {
  uint64_t at;
  bool payload;
  unsigned seq;
};

// Link resets, retrains and CRC errors landed on the cycles around the commit of a received flit, counted from
// the cycle its last half is at the receiving die's PHY input, while every class of both dies is backlogged
inline void test_rx_commit_window(Bench& b, const TestOptions& o, bool x8) {
  // Lengthen the PHY, so that flits sent before a fatal error still arrive after its ERROR could be delivered
  b.phy.cfg.latency = 60;
  CreditWatch watch(b);
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  AxiUnit axi(b);
  b.mc.lat_min = 2;
  b.mc.lat_max = 20;
  Pressure pressure(b, axi, st, watch);
  pressure.requests = Pressure::REQ_MIXED;
  if (x8 && !degrade_to_x8(b, [&] { pressure.tick(); })) return;
  const uint64_t latency = uint64_t(b.phy.cfg.latency);

  // Fault plans, armed by the event loop
  int encode_from = -1, encode_next = -1;
  bool encoded = false;
  int crc_from = -1, crc_halves = 0, crc_flips = 1, crc_next = -1;
  bool crc_word = false, crc_active = false, crc_done = false;
  uint64_t crc_at = 0;
  unsigned crc_seq = 0;

  // Note the arrival of every flit's last half at the peer, and apply the armed fault
  std::deque<FlitArrival> arrivals[2];
  bool payload[2] = {false, false};
  unsigned seq[2] = {0, 0};
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
    if (half == 0) {
      payload[d] = (data[0] & 3) == 1 && get_bits(data, 64, 4) != 0;
      seq[d] = (data[0] >> 2) & 0xff;
    } else {
      arrivals[d].push_back({now + latency, payload[d], seq[d]});
      if (arrivals[d].size() > 256) arrivals[d].pop_front();
    }

    // Give a new flit an invalid slot kind and a good CRC, so the peer finds an encoding error
    if (half == 0 && d == encode_from && (data[0] & 3) == 1) {
      bool fresh = encode_next < 0 || seq[d] == unsigned(encode_next);
      encode_next = int((seq[d] + 1) & 0xff);
      uint32_t slot_map = uint32_t(get_bits(data, 19, 14));
      if (fresh && !(slot_map & 1) && get_bits(data, 64, 4) != 0) {
        set_bits(data, 64, 4, 6);
        reseal(data);
        encode_from = -1;
        encoded = true;
      }
    }

    // Flip bits of the chosen halves of one new payload flit, leaving its CRC as it was
    if (d != crc_from) return;
    if (half == 0) {
      bool fresh = crc_next < 0 || seq[d] == unsigned(crc_next);
      if ((data[0] & 3) == 1) crc_next = int((seq[d] + 1) & 0xff);
      crc_active = fresh && payload[d] && crc_next >= 0 && !crc_done;
      if (crc_active) crc_seq = seq[d];
    }
    if (!crc_active) return;
    if (crc_halves >> half & 1) {
      for (int i = 0; i < crc_flips; ++i) {
        int bit = crc_word ? 992 + int(b.rng.below(32)) : (half ? 0 : 64) + int(b.rng.below(896));
        flip_bit(data, bit);
      }
    }
    if (half == 1) {
      crc_active = false;
      crc_done = true;
      crc_from = -1;
      crc_at = now + latency;
    }
  };

  // Deliver the ERROR to the receiving die in the chosen cycle after the last flit its peer sent before it
  int error_from = -1, error_to = -1;
  int64_t offset = 0;
  uint64_t error_at = 0, delivered_at = 0, landed_on = 0;
  b.phy.sb_schedule = [&](int from, uint32_t msg, uint64_t due) {
    if (from != error_from || (msg >> 28) != SB_ERROR) return due;
    error_from = -1;
    landed_on = 0;
    for (const FlitArrival& a : arrivals[from])
      if (a.payload) landed_on = a.at;
    error_at = std::max(due, uint64_t(int64_t(landed_on) + offset));
    return error_at;
  };
  watch.on_delivered = [&](int to, uint32_t msg, uint64_t now) {
    if ((msg >> 28) == SB_ERROR && to == error_to) {
      delivered_at = now;
      error_to = -1;
    }
  };

  // First payload flit of a die whose last half reaches the peer at or after a cycle
  auto next_arrival = [&](int sender, uint64_t earliest) -> uint64_t {
    for (const FlitArrival& a : arrivals[sender])
      if (a.payload && a.at >= earliest) return a.at;
    return 0;
  };

  const int OFFSETS = 8;
  const int64_t first_offset[WE_KINDS] = {-2, -1, -1, 0};
  int events = 0, landed = 0;
  for (int kind = 0; kind < WE_KINDS && b.errors <= b.max_errors; ++kind) {
    for (int event = 0; event < 2 * OFFSETS && b.errors <= b.max_errors; ++event) {
      int receiver = event % 2, sender = 1 - receiver;
      offset = first_offset[kind] + event / 2;
      pressure.snoops = true;
      pressure.snoop_data = event % 4 >= 2;
      pressure.run(uint64_t(1000 * o.scale) + b.rng.below(200));
      uint64_t completed = b.completed, beats = st.delivered_beats[0] + st.delivered_beats[1];
      uint64_t axi_done = axi.completed_txns;
      ++events;

      if (kind == WE_SOFT_RESET) {
        // Write LINK_CTRL so that its access phase falls the chosen cycles after a flit's last half arrives
        b.poll = false;
        if (!pressure.run_until([&] { return b.apb[receiver].idle(); }, 200, "the register port to go idle")) return;
        uint64_t arrival = next_arrival(sender, b.now + 4 + uint64_t(std::max<int64_t>(0, -offset)));
        if (!arrival) {
          b.fail("no payload flit of the %s on its way to the %s", die_name(sender), die_name(receiver));
          return;
        }
        uint64_t access = uint64_t(int64_t(arrival) + offset);
        while (b.now + 1 < access && b.errors <= b.max_errors) pressure.step();
        uint64_t written = 0;
        b.apb[receiver].ops.push_back({true, 0x004, 0x2, [&](uint32_t, bool) { written = b.now; }});
        watch.link_reset();
        b.open_window(receiver);
        pressure.step();
        pressure.step();
        b.poll = true;
        int64_t seen = int64_t(written) - int64_t(arrival);
        b.say("%s %d at the %s: LINK_CTRL written %lld cycles from the last half at cycle %llu",
              window_event_name(kind), event, die_name(receiver), (long long)seen, (unsigned long long)arrival);
        if (seen != offset)
          b.fail("the LINK_CTRL write landed %lld cycles from the last half, not %lld", (long long)seen,
                 (long long)offset);
        else
          ++landed;
        if (!pressure.run_until([&] { return !b.window_open; }, 80000, "the link after the link reset")) return;
      } else if (kind == WE_FATAL_RESET) {
        // Let the sender find an encoding error, and deliver its ERROR after the last flit the sender sent
        encode_from = receiver;
        encode_next = -1;
        encoded = false;
        if (!pressure.run_until([&] { return encoded; }, 2000, "a flit to carry the encoding error")) return;
        watch.link_reset();
        b.open_window(sender);
        error_from = sender;
        error_to = receiver;
        error_at = delivered_at = 0;
        if (!pressure.run_until([&] { return delivered_at != 0; }, 3000, "the ERROR to reach the receiving die"))
          return;
        int64_t seen = int64_t(delivered_at) - int64_t(landed_on);
        b.say("%s %d: ERROR delivered to the %s %lld cycles from the last half at cycle %llu", window_event_name(kind),
              event, die_name(receiver), (long long)seen, (unsigned long long)landed_on);
        if (landed_on == 0 || seen != offset)
          b.fail("the ERROR could not be delivered %lld cycles from the last half", (long long)offset);
        else
          ++landed;
        if (!pressure.run_until([&] { return !b.window_open; }, 80000, "the link after the link reset")) return;
        unsigned want[2];
        want[receiver] = QD_FATAL_PEER_ERROR;
        want[sender] = QD_FATAL_ENCODING;
        for (int d = 0; d < 2; ++d) {
          unsigned cause = fatal_cause(link_status_now(b, d));
          if (cause != want[d]) b.fail("%s last link reset cause %u, expected %u", die_name(d), cause, want[d]);
        }
      } else if (kind == WE_RETRAIN) {
        // Drop the PHY the chosen cycles after a flit's last half arrives
        uint64_t arrival = next_arrival(sender, b.now + 2 + uint64_t(std::max<int64_t>(0, -offset)));
        if (!arrival) {
          b.fail("no payload flit of the %s on its way to the %s", die_name(sender), die_name(receiver));
          return;
        }
        uint64_t at = uint64_t(int64_t(arrival) + offset);
        while (b.now < at && b.errors <= b.max_errors) pressure.step();
        b.say("%s %d: the link drops %lld cycles from the last half at the %s at cycle %llu", window_event_name(kind),
              event, (long long)(int64_t(b.now) - int64_t(arrival)), die_name(receiver), (unsigned long long)arrival);
        if (b.now != at)
          b.fail("the link drop missed cycle %llu", (unsigned long long)at);
        else
          ++landed;
        uint64_t falls = b.phy.retrains;
        b.phy.force_retrain(b.now);
        if (!wait_relinked(b, nullptr, falls, 40000, [&] { pressure.tick(); })) return;
        if (b.phy.width_x8 != x8) b.fail("the link came back at %s", b.phy.width_x8 ? "x8" : "x16");
      } else {
        // Corrupt half 1, its CRC word, half 0 or both halves of one new flit toward the receiver
        static const int halves[4] = {2, 2, 1, 3};
        int variant = int(offset) % 4;
        uint64_t bad_before[2] = {b.phy.rx_bad[receiver][0], b.phy.rx_bad[receiver][1]};
        uint64_t replays = b.phy.monitor[sender].replay_starts;
        crc_halves = halves[variant];
        crc_word = variant == 1;
        crc_flips = offset >= 4 ? 3 : 1;
        crc_done = crc_active = false;
        crc_next = -1;
        crc_from = sender;
        if (!pressure.run_until([&] { return crc_done; }, 2000, "a payload flit to corrupt")) return;
        static const char* places[4] = {"half 1", "the CRC word of half 1", "half 0", "both halves"};
        b.say("%s %d: flit %u of the %s corrupted in %s with %d flip%s, last half at the %s at cycle %llu",
              window_event_name(kind), event, crc_seq, die_name(sender), places[variant], crc_flips,
              crc_flips > 1 ? "s" : "", die_name(receiver), (unsigned long long)crc_at);
        pressure.run(400);
        for (int h = 0; h < 2; ++h)
          if ((crc_halves >> h & 1) && b.phy.rx_bad[receiver][h] == bad_before[h])
            b.fail("the %s never received the corrupted half %d", die_name(receiver), h);
        if (b.phy.monitor[sender].replay_starts == replays)
          b.fail("the %s never replayed after its corrupted flit", die_name(sender));
        else
          ++landed;
      }

      // Check traffic resumes in every protocol
      pressure.run(uint64_t(1000 * o.scale));
      uint64_t beats_now = st.delivered_beats[0] + st.delivered_beats[1];
      b.say("  since the event: %llu requests completed, %llu AXI transactions, %llu stream beats",
            (unsigned long long)(b.completed - completed), (unsigned long long)(axi.completed_txns - axi_done),
            (unsigned long long)(beats_now - beats));
      if (b.completed == completed || axi.completed_txns == axi_done || beats_now == beats)
        b.fail("traffic did not resume in every protocol after the %s", window_event_name(kind));
    }
  }
  b.phy.tamper = nullptr;
  b.phy.sb_schedule = nullptr;
  b.say("%d events, %d of them landed at the planned cycle", events, landed);
  if (!pressure.drain()) return;
  watch.report("at the end");
  axi_summary(b, axi, &st);
  b.drain(60000);
}

}  // namespace qd
