// Resets and link resets that cut a flit

#pragma once

#include <map>

#include "qd_tests_credit.h"

namespace qd {

// Flits one die puts on the wire, paired as the peer frames them. A flit sent again with the half 0 first sent under
// its sequence number must carry the half 1 first sent with it, ack, NAK and CRC aside. A session ends at a PHY fall,
// because sequence numbers restart after a link reset.
class ReplayImage {
 public:
  Bench& b;
  int die;
  uint64_t compared = 0, mismatched = 0;

  ReplayImage(Bench& bench, int d) : b(bench), die(d) {}

  // Note one half as the die sent it and as the wire carried it
  void observe(int half, const uint32_t* sent, const uint32_t* carried, uint64_t now) {
    if (b.phy.retrains != retrains_) {
      retrains_ = b.phy.retrains;
      first_.clear();
      next_ = -1;
      have_half0_ = false;
    }
    if (half == 0) {
      memcpy(half0_sent_, sent, sizeof half0_sent_);
      memcpy(half0_carried_, carried, sizeof half0_carried_);
      have_half0_ = true;
      return;
    }
    if (!have_half0_) return;
    have_half0_ = false;
    if ((half0_sent_[0] & 3) != 1) return;

    // Keep a new flit, half 0 without ack, NAK and CRC
    unsigned seq = (half0_sent_[0] >> 2) & 0xff;
    std::vector<uint32_t> key(half0_sent_, half0_sent_ + HALF_WORDS - 1);
    key[0] &= ~(0x1ffu << 10);
    if (next_ < 0 || seq == unsigned(next_)) {
      next_ = int((seq + 1) & 0xff);
      first_.erase(seq);
      if (half_crc_ok(half0_sent_) && half_crc_ok(sent))
        first_[seq] = {key, std::vector<uint32_t>(sent, sent + HALF_WORDS)};
      return;
    }

    // Compare a flit sent again with the same half 0
    auto found = first_.find(seq);
    if (found == first_.end() || found->second.first != key) return;
    if (!half_crc_ok(half0_carried_) || !half_crc_ok(carried)) return;
    const std::vector<uint32_t>& first = found->second.second;
    ++compared;
    int word = 0;
    while (word < HALF_WORDS && carried[word] == first[size_t(word)]) ++word;
    if (word == HALF_WORDS) return;
    ++mismatched;
    int zero_words = 0;
    while (zero_words < HALF_WORDS && carried[zero_words] == 0) ++zero_words;
    b.fail("%s sent flit %u again at cycle %llu with CRC-good halves and a half 1 that differs from the one first "
           "sent with its half 0: word %d is 0x%08x, first 0x%08x; %d leading words of half 1 are zero",
           die_name(die), seq, (unsigned long long)now, word, carried[word], first[size_t(word)], zero_words);
  }

 private:
  std::map<unsigned, std::pair<std::vector<uint32_t>, std::vector<uint32_t>>> first_;
  uint32_t half0_sent_[HALF_WORDS] = {}, half0_carried_[HALF_WORDS] = {};
  bool have_half0_ = false;
  int next_ = -1;
  uint64_t retrains_ = 0;
};

// Half 0 of one flit a die sent, with the cycle of its first beat
struct SentFlit {
  uint64_t start;
  bool payload, fresh, replayed;
  unsigned seq;
};

// Sideband messages of a type a die sent from a cycle on
inline int sideband_count(const Bench& b, int die, uint32_t type, uint64_t from) {
  int count = 0;
  for (const auto& entry : b.phy.sb_log[die])
    if (entry.first >= from && (entry.second >> 28) == type) ++count;
  return count;
}

inline void expect_no_error_sent(Bench& b, uint64_t from) {
  for (int d = 0; d < 2; ++d) {
    int sent = sideband_count(b, d, SB_ERROR, from);
    if (sent) b.fail("%s sent %d ERROR message(s) on the sideband since cycle %llu", die_name(d), sent,
                     (unsigned long long)from);
  }
}

// Software link resets on one die written 0 to 24 cycles into the replay that a NAK of the peer starts, or at each
// cycle of a new flit, under heavy traffic both ways and a slow sideband, so that the peer stays active until the
// ERROR arrives
inline void test_link_reset_mid_flit(Bench& b, const TestOptions& o, bool x8, bool new_flits) {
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
  clear_counters(b);
  const uint64_t latency = uint64_t(b.phy.cfg.latency);
  const uint64_t period = x8 ? 4 : 2;
  const uint64_t lead = x8 ? 1 : 0;

  // Give the sideband its usual latency again once the ERROR is delivered, to keep the run short
  const int sb_latency = b.phy.cfg.sb_latency;
  watch.on_delivered = [&](int, uint32_t msg, uint64_t) {
    if ((msg >> 28) == SB_ERROR) b.phy.cfg.sb_latency = sb_latency;
  };

  // Note every flit, corrupt the chosen one and compare every half 1 sent again
  ReplayImage image[2] = {ReplayImage(b, HOST), ReplayImage(b, HOME)};
  std::deque<SentFlit> sent[2];
  int next_new[2] = {-1, -1};
  int cut_die = -1, corrupt_half = 1;
  bool corrupt_armed = false, corrupting = false;
  unsigned corrupt_seq = 0;
  uint64_t corrupted_at = 0, replay_start = 0, nak_start = 0, session = 0;
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
    uint32_t original[HALF_WORDS];
    memcpy(original, data, sizeof original);
    uint64_t start = now - lead;

    // Number flits again after each PHY fall, because a link reset restarts the sequence
    if (b.phy.retrains != session) {
      session = b.phy.retrains;
      next_new[0] = next_new[1] = -1;
    }
    if (half == 0) {
      unsigned seq = (data[0] >> 2) & 0xff;
      bool payload = (data[0] & 3) == 1;
      bool fresh = payload && (next_new[d] < 0 || seq == unsigned(next_new[d]));
      uint8_t behind = uint8_t(next_new[d] - int(seq));
      bool replayed = payload && !fresh && next_new[d] >= 0 && behind >= 1 && behind <= 64;
      if (fresh) next_new[d] = int((seq + 1) & 0xff);
      sent[d].push_back({start, payload, fresh, replayed, seq});
      if (sent[d].size() > 256) sent[d].pop_front();
      if (d == cut_die && corrupt_armed && fresh) {
        corrupt_armed = false;
        corrupting = true;
        corrupt_seq = seq;
        corrupted_at = start;
      }
      if (d == cut_die && corrupted_at && !replay_start && replayed) replay_start = start;
      if (d == 1 - cut_die && corrupted_at && !nak_start && ((data[0] >> 18) & 1)) nak_start = start;
    }

    // Flip one to three bits of the chosen half, leaving its CRC as it was
    if (corrupting && d == cut_die && half == corrupt_half) {
      int flips = 1 + int(b.rng.below(3));
      for (int i = 0; i < flips; ++i) flip_bit(data, (half ? 0 : 64) + int(b.rng.below(896)));
    }
    if (corrupting && d == cut_die && half == 1) corrupting = false;
    image[d].observe(half, original, data, now);
  };

  // Replay start less NAK arrival, by the phase of the arrival in the swept die's flit
  std::map<uint64_t, int64_t> nak_to_replay;
  auto phase_of = [&](int d, uint64_t cycle) {
    uint64_t base = sent[d].empty() ? 0 : sent[d].back().start;
    return (cycle + period * 64 - base) % period;
  };
  auto flit_at = [&](int d, uint64_t cycle) -> const SentFlit* {
    const SentFlit* found = nullptr;
    for (const SentFlit& f : sent[d])
      if (f.start <= cycle) found = &f;
    return found;
  };

  // Write LINK_CTRL bit 1 with its access phase in the given cycle
  uint64_t written = 0;
  auto write_link_reset = [&](int die, uint64_t access) {
    written = 0;
    if (b.now + 1 > access) return false;
    while (b.now + 1 < access && b.errors <= b.max_errors) pressure.step();
    b.apb[die].ops.push_back(
        {true, QD_REG_LINK_CTRL, QD_LINK_CTRL_LINK_RESET, [&](uint32_t, bool) { written = b.now; }});
    watch.link_reset();
    b.open_window(die);

    // Step on until the flit that starts in the access cycle has been noted in full
    for (uint64_t i = 0; i < period + 1; ++i) pressure.step();
    return written != 0;
  };

  // Start each link reset on the two dies in turn after a stretch of traffic, noting what every protocol had
  // delivered, then check the causes and that every protocol carries traffic again
  struct Delivered {
    uint64_t completed = 0, beats = 0, axi_done = 0;
  };
  int events = 0;
  auto traffic = [&] {
    b.phy.cfg.sb_latency = 100 + int(b.rng.below(201));
    pressure.snoop_data = events % 4 >= 2;
    pressure.run(uint64_t(50 * o.scale) + b.rng.below(100));
  };
  auto begin_event = [&](int& die, Delivered& before) {
    die = events % 2;
    ++events;
    traffic();
    before = {b.completed, st.delivered_beats[0] + st.delivered_beats[1], axi.completed_txns};
    b.poll = false;
    return pressure.run_until([&] { return b.apb[die].idle(); }, 200, "the register port to go idle");
  };
  auto recover = [&](int die, const Delivered& before) {
    b.poll = true;
    if (!pressure.run_until([&] { return !b.window_open; }, 80000, "the link after the link reset")) return false;
    unsigned want[2];
    want[die] = QD_FATAL_NONE;
    want[1 - die] = QD_FATAL_PEER_ERROR;
    for (int d = 0; d < 2; ++d) {
      unsigned cause = fatal_cause(link_status_now(b, d));
      if (cause != want[d]) b.fail("%s last link reset cause %u, expected %u", die_name(d), cause, want[d]);
    }
    pressure.run(uint64_t(250 * o.scale));
    uint64_t beats_now = st.delivered_beats[0] + st.delivered_beats[1];
    if (b.completed == before.completed || axi.completed_txns == before.axi_done || beats_now == before.beats)
      b.fail("traffic did not resume in every protocol after link reset %d", events);
    return true;
  };

  // Sweep the offsets into the replay downwards, so that the NAK to replay delay is known for the two offsets that
  // need the write under way before the replay shows on the wire
  const int LAST_OFFSET = 24, ATTEMPTS = 4;
  const int direct = x8 ? 3 : 2;
  int missed = 0;
  for (int offset = LAST_OFFSET; offset >= 0 && !new_flits && b.errors <= b.max_errors; --offset) {
    bool landed = false;
    for (int attempt = 0; attempt < ATTEMPTS && !landed && b.errors <= b.max_errors; ++attempt) {
      int die = 0;
      Delivered before;
      if (!begin_event(die, before)) return;

      // Corrupt one new flit of the swept die and wait for its replay, or for the peer's NAK
      cut_die = die;
      corrupt_half = offset % 3 == 0 ? 0 : 1;
      corrupt_armed = true;
      corrupting = false;
      corrupted_at = replay_start = nak_start = 0;
      uint64_t access = 0;
      if (offset >= direct) {
        if (!pressure.run_until([&] { return replay_start != 0; }, 3000, "the replay after the NAK")) return;
        access = replay_start + uint64_t(offset);
      } else {
        if (!pressure.run_until([&] { return nak_start != 0; }, 3000, "the peer's NAK")) return;
        uint64_t arrival = nak_start + latency;
        auto known = nak_to_replay.find(phase_of(die, arrival));
        if (known == nak_to_replay.end()) known = nak_to_replay.begin();
        if (known == nak_to_replay.end()) {
          b.fail("no NAK to replay delay was measured before offset %d", offset);
          return;
        }
        access = uint64_t(int64_t(arrival) + known->second) + uint64_t(offset);
      }
      if (!write_link_reset(die, access)) {
        b.fail("the LINK_CTRL write for offset %d could not be placed at cycle %llu", offset,
               (unsigned long long)access);
        return;
      }
      cut_die = -1;

      // Measure where the write landed in the replay
      if (replay_start && nak_start) {
        uint64_t arrival = nak_start + latency;
        nak_to_replay[phase_of(die, arrival)] = int64_t(replay_start) - int64_t(arrival);
      }
      const SentFlit* at = flit_at(die, written);
      int64_t seen = replay_start ? int64_t(written) - int64_t(replay_start) : -1;
      landed = replay_start && seen == offset && at && at->replayed;
      b.say("link reset %d at the %s: flit %u corrupted in half %d, NAK sent at %llu, replay from %llu, LINK_CTRL "
            "written at %llu, %lld cycles into the replay during %s flit %u, sideband latency %d",
            events, die_name(die), corrupt_seq, corrupt_half, (unsigned long long)nak_start,
            (unsigned long long)replay_start, (unsigned long long)written, (long long)seen,
            at ? (at->replayed ? "replayed" : at->fresh ? "new" : at->payload ? "payload" : "idle") : "no",
            at ? at->seq : 0u, b.phy.cfg.sb_latency);
      if (replay_start && seen == offset && at && !at->replayed)
        b.fail("the replay of the %s had ended %d cycles after it started", die_name(die), offset);
      if (!recover(die, before)) return;
    }
    if (!landed) {
      ++missed;
      b.fail("offset %d into the replay was not reached in %d attempts", offset, ATTEMPTS);
    }
  }

  // Write the link reset at each cycle of a new flit at full rate, three times
  const int HITS = 3;
  if (new_flits) {
    for (int offset = 0; offset < int(period) && b.errors <= b.max_errors; ++offset) {
      int hits = 0;
      for (int attempt = 0; attempt < 2 * HITS && hits < HITS && b.errors <= b.max_errors; ++attempt) {
        int die = 0;
        Delivered before;
        if (!begin_event(die, before)) return;
        uint64_t base = sent[die].back().start, start = base;
        while (start < b.now + 4) start += period;
        if (!write_link_reset(die, start + uint64_t(offset))) {
          b.fail("the LINK_CTRL write could not be placed in the flit from cycle %llu", (unsigned long long)start);
          return;
        }
        const SentFlit* at = flit_at(die, written);
        bool hit = at && at->start == start && at->fresh && written == start + uint64_t(offset);
        hits += hit;
        b.say("link reset %d at the %s: LINK_CTRL written at %llu, %lld cycles into %s flit %u from %llu, sideband "
              "latency %d",
              events, die_name(die), (unsigned long long)written, (long long)(int64_t(written) - int64_t(start)),
              at ? (at->fresh ? "new" : at->replayed ? "replayed" : at->payload ? "payload" : "idle") : "no",
              at ? at->seq : 0u, (unsigned long long)start, b.phy.cfg.sb_latency);
        if (!recover(die, before)) return;
      }
      if (hits < HITS) {
        ++missed;
        b.fail("offset %d into a new flit was reached %d times, not %d", offset, hits, HITS);
      }
    }
  }
  b.phy.tamper = nullptr;
  watch.on_delivered = nullptr;
  b.say("%d link resets, %d offsets missed; %llu and %llu flits sent again compared with their first half 1, %llu "
        "differed",
        events, missed, (unsigned long long)image[0].compared, (unsigned long long)image[1].compared,
        (unsigned long long)(image[0].mismatched + image[1].mismatched));
  if (!new_flits && image[0].compared + image[1].compared == 0)
    b.fail("no flit was sent again, so no half 1 was compared");
  if (!pressure.drain(20000)) return;
  watch.report("at the end");

  // Count every link reset on both dies, and no encoding error
  for (int d = 0; d < 2; ++d) {
    Counters c;
    if (!read_counters(b, d, c)) return;
    expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], uint64_t(events));
    expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
  }
  axi_summary(b, axi, &st);
  b.drain(60000);
}

// Resets of one die in the cycle after it sent half 0 of a payload flit, so that its half 1 is never sent, with the
// PHY left up and the die released 3 to 12 cycles later
inline void test_reset_mid_flit(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  auto feed = [&](int die) {
    while (st.source[die].packets.size() < 4) {
      std::vector<uint8_t> packet(size_t(64 * (1 + b.rng.below(8))));
      for (auto& byte : packet) byte = uint8_t(b.rng.bits());
      st.send(die, packet);
    }
  };
  clear_counters(b);

  // Find the cut flit, check nothing follows it, and watch the peer's acks until the PHY falls
  int cut_die = -1, next_new[2] = {-1, -1};
  bool armed = false, watching = false;
  uint64_t cut_at = 0, falls_at_cut = 0;
  unsigned cut_seq = 0;
  int ack_reports = 0;
  uint64_t sent_again = 0, peer_reset_ack = 0, session = 0;
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
    if (b.phy.retrains != session) {
      session = b.phy.retrains;
      next_new[0] = next_new[1] = -1;
    }
    unsigned seq = (data[0] >> 2) & 0xff;
    bool payload = half == 0 && (data[0] & 3) == 1;
    bool fresh = payload && (next_new[d] < 0 || seq == unsigned(next_new[d]));
    if (fresh) next_new[d] = int((seq + 1) & 0xff);
    if (armed && d == cut_die && fresh && get_bits(data, 19 + 7, 7) != 0) {
      armed = false;
      cut_at = now;
      cut_seq = seq;
      return;
    }
    if (d == cut_die && cut_at && now == cut_at + 1)
      b.fail("the %s sent a half in the cycle its reset started", die_name(d));
    if (!watching || b.phy.retrains != falls_at_cut) return;
    if (d == cut_die) {
      if (!sent_again) sent_again = now;
      return;
    }
    if (half != 0) return;
    unsigned ack = (data[0] >> 10) & 0xff;
    if (ack == 255 && !peer_reset_ack && cut_seq != 0) peer_reset_ack = now;
    if (ack == cut_seq && cut_seq != 255 && ack_reports++ < 3)
      b.fail("the %s acknowledged flit %u of the %s at cycle %llu, whose half 1 was never sent", die_name(d), ack,
             die_name(cut_die), (unsigned long long)now);
  };

  const int FIRST_HOLD = 3, LAST_HOLD = 12;
  const int sb_latency = b.phy.cfg.sb_latency;
  int events = 0, exposed = 0;
  for (int hold = FIRST_HOLD; hold <= LAST_HOLD && b.errors <= b.max_errors; ++hold) {
    for (int die = 0; die < 2 && b.errors <= b.max_errors; ++die) {
      ++events;
      int peer = 1 - die;
      for (int i = 0; i < 400; ++i) {
        feed(die);
        b.step();
      }
      uint64_t beats = st.delivered_beats[peer];

      // Slow the sideband, so that the peer is still active when the die sends again after its release
      b.phy.cfg.sb_latency = 100 + int(b.rng.below(201));

      // Reset the die in the cycle after half 0 of a new payload flit
      cut_die = die;
      cut_at = 0;
      armed = true;
      if (!b.run_until(
              [&] {
                if (cut_at) return true;
                feed(die);
                return false;
              },
              2000, "a payload flit to cut"))
        return;
      uint64_t start = b.now;
      b.reset_die(die, hold);
      falls_at_cut = b.phy.retrains;
      sent_again = peer_reset_ack = 0;
      watching = true;
      b.say("reset %d: the %s sent half 0 of flit %u at cycle %llu, reset from %llu, released at %llu, sideband "
            "latency %d",
            events, die_name(die), cut_seq, (unsigned long long)cut_at, (unsigned long long)start,
            (unsigned long long)b.release_at[die], b.phy.cfg.sb_latency);
      if (cut_seq == 255)
        b.say("  flit 255 is also the ack sent after a link reset, so the peer's acks are not compared");
      if (!b.run_until(
              [&] {
                if (b.phy.retrains != falls_at_cut) watching = false;
                feed(die);
                return !b.window_open;
              },
              80000, "the link after the reset"))
        return;
      watching = false;
      uint64_t latency = uint64_t(b.phy.cfg.latency);
      if (sent_again)
        b.say("  the %s sent again from cycle %llu, which reached the %s at %llu; the %s ack fell back to 255 at %llu",
              die_name(die), (unsigned long long)sent_again, die_name(peer), (unsigned long long)(sent_again + latency),
              die_name(peer), (unsigned long long)peer_reset_ack);
      if (sent_again && peer_reset_ack && sent_again + latency < peer_reset_ack) ++exposed;

      // Check one link reset at the peer for a peer reset, and none at the reset die
      uint32_t status = link_status_now(b, peer);
      if (fatal_cause(status) != QD_FATAL_PEER_RESET)
        b.fail("%s last link reset cause %u, expected %u", die_name(peer), fatal_cause(status), QD_FATAL_PEER_RESET);
      for (int d = 0; d < 2; ++d) {
        Counters c;
        if (!read_counters(b, d, c)) return;
        expect_count(b, d, C_LINK_RESET, c[C_LINK_RESET], d == peer ? 1 : 0);
        expect_count(b, d, C_PROTO_ERR, c[C_PROTO_ERR], 0);
      }
      expect_no_error_sent(b, start);
      clear_counters(b);

      // Check stream beats flow again
      for (int i = 0; i < 600; ++i) {
        feed(die);
        b.step();
      }
      if (st.delivered_beats[peer] == beats)
        b.fail("the %s st_out delivered nothing after reset %d", die_name(peer), events);
    }
  }
  b.phy.tamper = nullptr;
  b.phy.cfg.sb_latency = sb_latency;
  b.say("%d resets, each cutting a flit after its half 0; in %d the die sent again before its peer's link reset",
        events, exposed);
  b.run_until([&] { return st.idle(); }, 40000, "the packets to drain");
  for (int d = 0; d < 2; ++d)
    b.say("%s st_out: %llu packets, %llu cut by an abort beat, %llu lost whole", die_name(d),
          (unsigned long long)st.delivered_packets[d], (unsigned long long)st.cut_packets[d],
          (unsigned long long)st.lost_packets[d]);
  (void)o;
  b.drain();
}

// APB write of LP_IDLE whose setup phase falls at edge 0 (psel high in reset) to 6 after rst_n rises, on each die
// in turn while the other runs. The interface specification keeps pready low in reset and until the fifth edge, so
// the access completes at the fifth edge or at its own access edge if later, and the value then reads back.
inline void test_apb_reset_access(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;

  // Allow the errors of every case, so that each setup edge shows how it ends
  b.max_errors = 200;

  // Drive the APB pins directly, after the bench's register master
  struct Access {
    bool active = false;
    int die = 0;
    uint64_t setup = 0, enable = 0, release = 0, done_edge = 0;
    uint32_t value = 0;
    int reports = 0;
  } access;
  b.before_settle = [&](DieIo io[2], uint64_t now) {
    if (!access.active) return;
    DieIo& p = io[access.die];
    p.apb_psel = now >= access.setup;
    p.apb_penable = now >= access.enable;
    p.apb_pwrite = true;
    p.apb_paddr = QD_REG_LP_IDLE;
    p.apb_pwdata = access.value;
    p.apb_pstrb = 0xf;
  };

  // Check pready against reset and the start edges, and note the completing edge
  struct Probe : BenchUnit {
    Bench& b;
    Access& access;
    Probe(Bench& bench, Access& a) : b(bench), access(a) { b.units.push_back(this); }
    ~Probe() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }
    void drive(DieIo io[2], uint64_t now) override {
      (void)io;
      (void)now;
    }
    void sample(DieIo io[2], uint64_t now) override {
      if (!access.active) return;
      const DieIo& p = io[access.die];
      if (b.rst[access.die]) {
        if (p.apb_pready && access.reports++ < 3)
          b.fail("%s apb_pready high in reset with psel %d penable %d", die_name(access.die), p.apb_psel,
                 p.apb_penable);
        return;
      }
      uint64_t edge = now - access.release + 1;
      if (edge < 5 && p.apb_pready && access.reports++ < 3)
        b.fail("%s apb_pready high at edge %llu after rst_n rose, before the fifth", die_name(access.die),
               (unsigned long long)edge);
      if (p.apb_psel && p.apb_penable && p.apb_pready) {
        access.done_edge = edge;
        access.active = false;
      }
    }
  } probe(b, access);

  const int LAST_SETUP = 6;
  int cases = 0;
  for (int setup = 0; setup <= LAST_SETUP && b.errors <= b.max_errors; ++setup) {
    for (int die = 0; die < 2 && b.errors <= b.max_errors; ++die) {
      ++cases;
      b.run(200);
      b.poll = false;
      if (!b.run_until([&] { return b.apb[die].idle(); }, 200, "the register port to go idle")) return;
      int hold = 4 + int(b.rng.below(5));
      b.reset_die(die, hold);
      access = Access();
      access.die = die;
      access.release = b.release_at[die];
      access.setup = setup == 0 ? b.now : access.release + uint64_t(setup) - 1;
      access.enable = setup == 0 ? access.release : access.setup + 1;
      access.value = uint32_t(b.rng.bits() & 0xffff7fff) | 0x8000;
      access.active = true;
      uint64_t want = uint64_t(std::max(setup + 1, 5));
      if (!b.run_until([&] { return !access.active; }, uint64_t(hold) + 40, "the LP_IDLE write to complete")) {
        access.active = false;
        return;
      }
      b.say("case %d: %s reset for %d cycles, LP_IDLE write 0x%04x with setup at edge %d completed at edge %llu "
            "(expected %llu)",
            cases, die_name(die), hold, access.value & 0xffff, setup, (unsigned long long)access.done_edge,
            (unsigned long long)want);
      if (access.done_edge != want)
        b.fail("%s LP_IDLE write with setup at edge %d completed at edge %llu after rst_n rose, expected %llu",
               die_name(die), setup, (unsigned long long)access.done_edge, (unsigned long long)want);

      // Read the value back, then clear it so that the idle timer never asks for low power
      uint32_t value = 0;
      if (!reg_read(b, die, QD_REG_LP_IDLE, value)) return;
      if ((value & 0xffff) != (access.value & 0xffff))
        b.fail("%s LP_IDLE reads 0x%04x after the write of 0x%04x with setup at edge %d", die_name(die),
               value & 0xffff, access.value & 0xffff, setup);
      reg_write(b, die, QD_REG_LP_IDLE, 0);
      if (!reg_read(b, die, QD_REG_LP_IDLE, value)) return;
      if ((value & 0xffff) != 0) b.fail("%s LP_IDLE reads 0x%04x after a write of 0", die_name(die), value & 0xffff);
      b.poll = true;
      if (!b.run_until([&] { return !b.window_open; }, 80000, "the link after the reset")) return;
    }
  }
  b.before_settle = nullptr;
  b.say("%d register accesses across a reset", cases);
  (void)o;
  b.drain();
}

// Resets of one die with the PHY left up while the other die streams to it, released with each half (x16) or
// beat (x8) of the arriving flits at its receive port. Nothing received before the retrain may be judged or counted.
inline void test_reset_link_up_rx(Bench& b, const TestOptions& o, bool x8) {
  if (!power_on(b, o)) return;
  StreamUnit st(b);
  auto feed = [&] {
    for (int d = 0; d < 2; ++d)
      while (st.source[d].packets.size() < 4) {
        std::vector<uint8_t> packet(size_t(64 * (1 + b.rng.below(8))));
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
  if (x8 && !degrade_to_x8(b, feed)) return;
  const uint64_t latency = uint64_t(b.phy.cfg.latency);
  const int period = x8 ? 4 : 2;

  // Note the place in its flit of every beat each die sends, and the last beat of every flit
  std::map<uint64_t, int> place[2];
  uint64_t flit_end[2] = {0, 0};
  int sender = -1, sent_after = 0;
  uint64_t release = 0;
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
    if (x8) {
      place[d][now - 1] = 2 * half;
      place[d][now] = 2 * half + 1;
    } else {
      place[d][now] = half;
    }
    if (half == 1) flit_end[d] = now;
    while (place[d].size() > 256) place[d].erase(place[d].begin());

    // Count the payload flits of the running die that arrive in the 60 cycles after the release
    if (d == sender && half == 0 && (data[0] & 3) == 1 && now + latency >= release && now + latency < release + 60)
      ++sent_after;
  };

  int reps = x8 ? 1 : 2, events = 0, landed = 0;
  for (int rep = 0; rep < reps && b.errors <= b.max_errors; ++rep) {
    for (int die = 0; die < 2 && b.errors <= b.max_errors; ++die) {
      for (int at = 0; at < period && b.errors <= b.max_errors; ++at) {
        ++events;
        int peer = 1 - die;
        for (int d = 0; d < 2; ++d) reg_write(b, d, QD_REG_IRQ_STATUS, 0x3fff);
        clear_counters(b);
        run_fed(300 + b.rng.below(100));
        uint64_t bad[2] = {b.phy.rx_bad[die][0] + b.phy.rx_bad[peer][0], b.phy.rx_bad[die][1] + b.phy.rx_bad[peer][1]};

        // Start the reset after the last beat of a flit of the die, and release it when the chosen beat of the
        // peer's flits is at its receive port
        uint64_t boundary = 0;
        int hold = 0;
        uint64_t min_hold = uint64_t(4 + 2 * rep);
        if (!b.run_until(
                [&] {
                  if (flit_end[die] + 1 == b.now) {
                    for (uint64_t h = min_hold; h < min_hold + uint64_t(period) && !hold; ++h) {
                      auto arriving = place[peer].find(b.now + h - latency);
                      if (arriving != place[peer].end() && arriving->second == at) hold = int(h);
                    }
                    if (hold) boundary = b.now;
                  }
                  if (hold) return true;
                  feed();
                  return false;
                },
                2000, "a flit boundary of the reset die"))
          return;
        uint64_t start = b.now;
        b.reset_die(die, hold);
        release = b.release_at[die];
        sender = peer;
        sent_after = 0;
        b.say("reset %d: %s reset at %llu after its flit boundary, released at %llu with %s %d of the %s's flits "
              "arriving",
              events, die_name(die), (unsigned long long)boundary, (unsigned long long)release, x8 ? "beat" : "half",
              at, die_name(peer));

        // Read LINK_STATUS at the fifth edge after the release, before anything received could be judged
        uint32_t first_status = 0;
        bool first_read = false;
        if (!b.run_until(
                [&] {
                  if (b.now == release + 3 && b.apb[die].idle())
                    b.apb[die].read(QD_REG_LINK_STATUS, [&](uint32_t v, bool) {
                      first_status = v;
                      first_read = true;
                    });
                  feed();
                  return b.now > release + 8;
                },
                100, "the first LINK_STATUS read"))
          return;
        if (!first_read) b.fail("the %s LINK_STATUS read at the fifth edge did not complete", die_name(die));
        if (!b.run_until(
                [&] {
                  feed();
                  return !b.window_open;
                },
                80000, "the link after the reset"))
          return;
        run_fed(400);

        // Check the running die sent payload across the release
        sender = -1;
        b.say("  the %s sent %d payload flits that arrived in the 60 cycles after the release", die_name(peer),
              sent_after);
        if (sent_after) ++landed;
        if (b.phy.rx_bad[die][0] + b.phy.rx_bad[peer][0] != bad[0] ||
            b.phy.rx_bad[die][1] + b.phy.rx_bad[peer][1] != bad[1])
          b.fail("a damaged half was on the wire, which this test never sends");

        // Check the reset die judged nothing and the running die reset the link once, for a peer reset
        Counters c[2];
        if (!read_counters(b, die, c[die]) || !read_counters(b, peer, c[peer])) return;
        for (int d = 0; d < 2; ++d) {
          expect_count(b, d, C_CRC_H0, c[d][C_CRC_H0], 0);
          expect_count(b, d, C_CRC_H1, c[d][C_CRC_H1], 0);
          expect_count(b, d, C_PROTO_ERR, c[d][C_PROTO_ERR], 0);
          expect_count(b, d, C_LINK_RESET, c[d][C_LINK_RESET], d == peer ? 1 : 0);
        }
        uint32_t status[2] = {link_status_now(b, HOST), link_status_now(b, HOME)};
        b.say("  %s LINK_STATUS at the fifth edge 0x%04x, now 0x%04x; %s LINK_STATUS 0x%04x", die_name(die),
              first_status & 0xffff, status[die] & 0xffff, die_name(peer), status[peer] & 0xffff);
        if (fatal_cause(status[die]) != fatal_cause(first_status))
          b.fail("%s last link reset cause changed from %u to %u after its reset, with no link reset of its own",
                 die_name(die), fatal_cause(first_status), fatal_cause(status[die]));
        if (fatal_cause(status[peer]) != QD_FATAL_PEER_RESET)
          b.fail("%s last link reset cause %u, expected %u", die_name(peer), fatal_cause(status[peer]),
                 QD_FATAL_PEER_RESET);
        expect_irq_status(b, die, 0, QD_IRQ_FATAL | QD_IRQ_LINK_RESET);
        uint32_t irq = expect_irq_status(b, peer, QD_IRQ_LINK_RESET, 0);
        b.say("  %s fatal-error status bit after the peer reset: %u", die_name(peer), irq & QD_IRQ_FATAL);
        expect_no_error_sent(b, start);
      }
    }
  }
  b.phy.tamper = nullptr;
  b.say("%d resets, %d with payload arriving across the release", events, landed);
  if (landed != events) b.fail("%d resets had no payload arriving across the release", events - landed);
  b.run_until([&] { return st.idle(); }, 40000, "the packets to drain");
  (void)o;
  b.drain();
}

inline bool reset_cut_test_known(const std::string& name) {
  return name == "link_reset_mid_flit_x16" || name == "link_reset_mid_flit_x8" || name == "link_reset_new_flit_x8" ||
         name == "reset_mid_flit" || name == "apb_reset_access" || name == "reset_link_up_rx_x16" ||
         name == "reset_link_up_rx_x8";
}

inline void run_reset_cut_test(Bench& b, const TestOptions& o, const std::string& name) {
  if (name == "link_reset_mid_flit_x16") test_link_reset_mid_flit(b, o, false, false);
  if (name == "link_reset_mid_flit_x8") test_link_reset_mid_flit(b, o, true, false);
  if (name == "link_reset_new_flit_x8") test_link_reset_mid_flit(b, o, true, true);
  if (name == "reset_mid_flit") test_reset_mid_flit(b, o);
  if (name == "apb_reset_access") test_apb_reset_access(b, o);
  if (name == "reset_link_up_rx_x16") test_reset_link_up_rx(b, o, false);
  if (name == "reset_link_up_rx_x8") test_reset_link_up_rx(b, o, true);
}

}  // namespace qd
