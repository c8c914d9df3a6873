// NAK against a granted flit

#pragma once

#include "qd_tests_link.h"

namespace qd {

// Half 0 of one payload flit of the sender, new or replayed
struct NakFlit {
  unsigned seq;
  uint64_t at;
};

// Replay counters of the sender and the NAK count of its peer
struct NakCounts {
  uint32_t replay = 0, timer = 0, nak_rcvd = 0, nak_sent = 0;
};

inline bool read_nak_counts(Bench& b, int sender, NakCounts& c) {
  return reg_read(b, sender, QD_REG_CNT_REPLAY, c.replay) && reg_read(b, sender, QD_REG_CNT_TIMER, c.timer) &&
         reg_read(b, sender, QD_REG_CNT_NAK_RCVD, c.nak_rcvd) &&
         reg_read(b, 1 - sender, QD_REG_CNT_NAK_SENT, c.nak_sent);
}

// First and last offset of the message against the cycle the NAK is at the sender's PHY input
constexpr int NAK_GRANT_FIRST = -10;
constexpr int NAK_GRANT_LAST = 30;

// The sender goes quiet with every flit acknowledged, and one of its idle flits is corrupted, so the peer's NAK
// carries the ack of the sender's newest flit and asks for a flit that does not exist yet. A message is then taken at
// the sender's port in each cycle from 10 before to 30 after the NAK reaches the sender's PHY input, one offset an
// iteration, so that in one of them the NAK is taken as the flit that carries the message is stored. That flit may be
// replayed only if it was stored before the NAK was taken, and the replay must then be counted.
inline void test_nak_at_grant(Bench& b, const TestOptions& o) {
  if (!power_on(b, o)) return;
  set_backpressure(b, 1.0);
  b.host.req.pair_rate = 1.0;
  b.mc.lat_min = b.mc.lat_max = 20;
  const uint64_t latency = uint64_t(b.phy.cfg.latency);

  // Follow both dies' half 0s: new and replayed flits of the sender, acks, and the peer's NAK
  int sender = HOST;
  bool armed = false;
  uint64_t corrupted_at = 0, nak_at = 0;
  unsigned nak_ack = 0;
  int next_seq[2] = {-1, -1}, acked[2] = {-1, -1};
  uint64_t last_payload[2] = {0, 0};
  std::vector<NakFlit> fresh, again;
  b.phy.tamper = [&](int d, int half, uint32_t* data, uint64_t now) {
    if (half != 0) return;
    unsigned stream = data[0] & 3, seq = (data[0] >> 2) & 0xff, ack = (data[0] >> 10) & 0xff;
    bool nak = (data[0] >> 18) & 1;
    acked[1 - d] = int(ack);
    if (stream == 1) {
      last_payload[d] = now;
      bool is_new = next_seq[d] < 0 || seq == unsigned(next_seq[d]);
      if (is_new) next_seq[d] = int((seq + 1) & 0xff);
      if (d == sender) (is_new ? fresh : again).push_back({seq, now});
    }
    if (d == sender && armed && stream == 0) {
      flip_bit(data, 64 + int(b.rng.below(896)));
      armed = false;
      corrupted_at = now;
    }
    if (d == 1 - sender && nak && corrupted_at != 0 && nak_at == 0) {
      nak_at = now + latency;
      nak_ack = ack;
    }
  };

  // Call the link quiet when nothing is outstanding, every payload flit is acknowledged and none left for 200 cycles
  auto quiet = [&] {
    if (!b.host.idle() || !b.mc.idle()) return false;
    for (int d = 0; d < 2; ++d)
      if (next_seq[d] < 0 || acked[d] != ((next_seq[d] + 255) & 0xff) || b.now < last_payload[d] + 200) return false;
    return true;
  };

  // Offer the sender's message in this cycle, two reads at the host or a snoop at the home, and return the cycle it
  // is taken, 0 if never
  uint64_t next_line = 0x540000;
  auto read_next = [&] {
    Req r;
    r.op = REQ_RD_SHARED;
    r.laddr = next_line++;
    r.gmask = 0xf;
    b.host.issue(r);
  };
  auto offer = [&]() -> uint64_t {
    if (sender == HOST) {
      size_t first = b.tokens.size();
      read_next();
      read_next();
      if (!b.run_until([&] { return b.tokens.size() >= first + 2; }, 200, "the host to take the requests")) return 0;
      return b.tokens[first].take;
    }
    if (!b.mc.issue_snoop(SNP_SHARED, next_line++, b.epoch)) {
      b.fail("no free snoop identifier");
      return 0;
    }
    int id = b.mc.snp.queue.back().msg.id;
    uint64_t from = b.now;
    auto taken = [&] {
      auto found = b.take_cycle.find({Bench::CH_SNP, id});
      return found != b.take_cycle.end() && found->second >= from;
    };
    if (!b.run_until(taken, 200, "the home to take the snoop")) return 0;
    return b.take_cycle[{Bench::CH_SNP, id}];
  };

  // Let both dies send payload once, so that their sequence numbers are known
  read_next();
  b.mc.issue_snoop(SNP_SHARED, next_line++, b.epoch);
  if (!b.run_until(quiet, 5000, "both dies quiet after the first messages")) return;
  clear_counters(b);
  Wire start = Wire::of(b);

  bool ok = true;
  for (int die : {HOST, HOME}) {
    sender = die;
    int peer = 1 - sender;
    int replayed = 0, once = 0, last_replayed = NAK_GRANT_FIRST - 1, first_once = NAK_GRANT_LAST + 1;
    b.say("%s sends: message taken %d to %+d cycles from the NAK", die_name(sender), NAK_GRANT_FIRST,
          NAK_GRANT_LAST);
    for (int offset = NAK_GRANT_FIRST; offset <= NAK_GRANT_LAST && ok && b.errors <= b.max_errors; ++offset) {
      ok = false;
      if (!b.run_until(quiet, 5000, "both dies quiet with every flit acknowledged")) break;
      NakCounts before, after;
      if (!read_nak_counts(b, sender, before)) break;
      Wire wire_before = Wire::of(b);
      uint64_t copies_before = b.phy.monitor[sender].replayed_flits;
      unsigned newest = unsigned(next_seq[sender] + 255) & 0xff, expected = unsigned(next_seq[sender]);

      // Corrupt the sender's next idle flit and wait for the peer's NAK to leave
      fresh.clear();
      again.clear();
      corrupted_at = nak_at = 0;
      armed = true;
      if (!b.run_until([&] { return nak_at != 0; }, 2000, "the peer's NAK")) break;

      // Offer the message so that it is taken at the planned offset from the NAK's arrival
      uint64_t planned = uint64_t(int64_t(nak_at) + offset);
      if (planned <= b.now) {
        b.fail("offset %+d: the NAK left the %s too late to plan the message", offset, die_name(peer));
        break;
      }
      b.run(planned - b.now);
      uint64_t taken = offer();
      if (taken == 0) break;
      if (!b.run_until(quiet, 5000, "both dies quiet after the message")) break;
      if (!read_nak_counts(b, sender, after)) break;
      ok = true;

      // Gather what the wire and the counters show
      Wire wire_after = Wire::of(b);
      uint64_t naks = wire_after.nak_rx[sender] - wire_before.nak_rx[sender];
      uint64_t starts = wire_after.replay_starts[sender] - wire_before.replay_starts[sender];
      uint64_t copies = b.phy.monitor[sender].replayed_flits - copies_before;
      uint32_t counted = after.replay - before.replay;
      int64_t take_offset = int64_t(taken) - int64_t(nak_at);
      bool carried = !fresh.empty() && fresh.front().seq == expected;
      int64_t sent_offset = carried ? int64_t(fresh.front().at) - int64_t(nak_at) : 0;
      std::string replays;
      for (const NakFlit& f : again)
        replays += " " + std::to_string(f.seq) + " at " + std::to_string(int64_t(f.at) - int64_t(nak_at));
      b.say("%s offset %+d: taken at %+lld, flit %u new at %+lld, %s, CNT_REPLAY +%u", die_name(sender), offset,
            (long long)take_offset, expected, (long long)sent_offset,
            again.empty() ? "no replay" : ("replayed" + replays).c_str(), counted);

      // Check the setup: one NAK with the ack of the newest flit, and the message in the next flit
      if (take_offset != offset)
        b.fail("%s offset %+d: the message was taken %+lld cycles from the NAK", die_name(sender), offset,
               (long long)take_offset);
      if (naks != 1 || nak_ack != newest)
        b.fail("%s offset %+d: %llu NAKs reached the %s, the first with ack %u, expected one with ack %u",
               die_name(sender), offset, (unsigned long long)naks, die_name(sender), nak_ack, newest);
      if (!carried) {
        b.fail("%s offset %+d: the next new flit after the message is not flit %u", die_name(sender), offset, expected);
        continue;
      }
      if (after.nak_rcvd - before.nak_rcvd != 1 || after.nak_sent - before.nak_sent != 1)
        b.fail("%s offset %+d: CNT_NAK_RCVD of the %s rose by %u and CNT_NAK_SENT of the %s by %u, expected 1 each",
               die_name(sender), offset, die_name(sender), after.nak_rcvd - before.nak_rcvd, die_name(peer),
               after.nak_sent - before.nak_sent);
      if (after.timer != before.timer)
        b.fail("%s offset %+d: the replay timer expired %u times", die_name(sender), offset,
               after.timer - before.timer);

      // Check the replay, if any, goes back to the flit after the NAK's ack and is one start
      if (!again.empty() && again.front().seq != expected)
        b.fail("%s offset %+d: the replay after the NAK with ack %u starts at flit %u", die_name(sender), offset,
               newest, again.front().seq);
      if (starts > 1)
        b.fail("%s offset %+d: %llu replays started after one NAK", die_name(sender), offset,
               (unsigned long long)starts);

      // Check a flit that left before the NAK arrived is replayed, since it was then unacknowledged
      if (sent_offset < 0 && starts == 0)
        b.fail("%s offset %+d: flit %u left %lld cycles before the NAK with ack %u arrived and was never replayed",
               die_name(sender), offset, expected, (long long)-sent_offset, newest);

      // Check every replay on the wire is counted. A NAK that finds nothing unacknowledged starts none.
      if (counted != starts)
        b.fail("%s offset %+d: flit %u left as new %+lld cycles from the NAK with ack %u, the wire then shows %llu "
               "replay start%s (%llu flit%s), but CNT_REPLAY rose by %u",
               die_name(sender), offset, expected, (long long)sent_offset, newest, (unsigned long long)starts,
               starts == 1 ? "" : "s", (unsigned long long)copies, copies == 1 ? "" : "s", counted);
      if (starts != 0) {
        ++replayed;
        last_replayed = offset;
      } else {
        ++once;
        first_once = std::min(first_once, offset);
      }
    }
    if (!ok) break;

    // Check the sweep reached both sides of the NAK's take
    b.say("%s sends: flit replayed at %d offsets, up to %+d; sent once at %d offsets, from %+d", die_name(sender),
          replayed, last_replayed, once, first_once);
    if (replayed == 0 || once == 0)
      b.fail("the %s's sweep did not straddle the NAK: %d offsets replayed, %d sent once", die_name(sender), replayed,
             once);
  }
  b.phy.tamper = nullptr;

  // Compare the counters with the wire over the whole run
  if (ok) {
    b.run(300);
    check_error_counters(b, start);
  }
  b.drain();
}

}  // namespace qd
