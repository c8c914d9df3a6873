// Stream agents and reference

#pragma once

#include <deque>
#include <string>
#include <vector>

#include "qd_bench.h"

namespace qd {

struct StreamExpect {
  StreamBeat data{};
  bool last = false;
  uint8_t bytes = 0;
};

struct StreamPacket {
  std::vector<uint8_t> payload;
  int count = -1;  // count driven on the last beat, -1 for the natural one
};

struct ExpectPacket {
  std::vector<StreamExpect> beats;
  bool done = false;
  uint64_t number = 0;
  int epoch = 0;
};

// Source on the stream input of one die
class StreamSource {
 public:
  double show = 1.0;
  std::deque<StreamPacket> packets;
  uint64_t beats = 0, sent_packets = 0, first_beat = 0, last_beat = 0;

  bool idle() const { return packets.empty() && !shown_; }
  void clear() {
    packets.clear();
    shown_ = false;
    offset_ = 0;
  }

  void drive(StreamPort& p, Rng& rng) {
    if (!shown_ && !packets.empty() && rng.chance(show)) {
      const StreamPacket& packet = packets.front();
      size_t remaining = packet.payload.size() - offset_;
      bool last = remaining <= STREAM_BYTES;
      for (int i = 0; i < STREAM_BYTES; ++i)
        port_.data[size_t(i)] = size_t(i) < remaining ? packet.payload[offset_ + size_t(i)] : uint8_t(rng.bits());
      port_.last = last;

      // The count is read only on a last beat, so other beats carry noise
      port_.bytes = last ? uint8_t(packet.count >= 0 ? packet.count : int(remaining)) : uint8_t(rng.below(128));
      shown_ = true;
    }
    p.valid = shown_;
    if (shown_) {
      p.data = port_.data;
      p.last = port_.last;
      p.bytes = port_.bytes;
    }
  }

  // The beat taken this cycle, as the output must show it, and whether it starts a packet
  bool taken(const StreamPort& p, StreamExpect& out, bool& first, uint64_t now) {
    if (!shown_ || !p.ready) return false;
    shown_ = false;
    out.data = port_.data;
    out.last = port_.last;
    out.bytes = port_.last && port_.bytes >= 1 && port_.bytes <= 64 ? port_.bytes : uint8_t(STREAM_BYTES);
    first = offset_ == 0;
    offset_ += STREAM_BYTES;
    ++beats;
    if (!first_beat) first_beat = now;
    last_beat = now;
    if (port_.last) {
      packets.pop_front();
      offset_ = 0;
      ++sent_packets;
    }
    return true;
  }

 private:
  bool shown_ = false;
  size_t offset_ = 0;
  StreamPort port_;
};

// Both stream directions with their sources, sinks and scoreboards
class StreamUnit : public BenchUnit {
 public:
  Bench& b;
  StreamSource source[2];
  double sink_ready[2] = {1.0, 1.0};
  std::deque<ExpectPacket> expect[2];  // by receiving die
  uint64_t delivered_beats[2] = {0, 0}, delivered_bytes[2] = {0, 0}, delivered_packets[2] = {0, 0};
  uint64_t cut_packets[2] = {0, 0}, lost_packets[2] = {0, 0};
  uint64_t first_out[2] = {0, 0}, last_out[2] = {0, 0};

  explicit StreamUnit(Bench& bench) : b(bench) { b.units.push_back(this); }
  ~StreamUnit() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }

  void send(int die, const std::vector<uint8_t>& payload, int count = -1) {
    source[die].packets.push_back(StreamPacket{payload, count});
  }

  size_t queued(int die) const { return expect[die].size() + source[1 - die].packets.size(); }

  bool idle() const override {
    for (int d = 0; d < 2; ++d)
      if (!source[d].idle() || !expect[d].empty() || position_[d] != 0) return false;
    return true;
  }

  void drive(DieIo io[2], uint64_t now) override {
    (void)now;
    for (int d = 0; d < 2; ++d) {
      if (b.rst[d]) {
        io[d].st_in.valid = false;
        io[d].st_out.ready = false;
        continue;
      }
      source[d].drive(io[d].st_in, b.rng);
      io[d].st_out.ready = b.rng.chance(sink_ready[d]);
    }
  }

  void sample(DieIo io[2], uint64_t now) override {
    for (int d = 0; d < 2; ++d) {
      if (b.rst[d]) {
        if (now > 0 && (io[d].st_in.ready || io[d].st_out.valid) && quiet_reports_++ < 3)
          b.fail("%s in reset drives st_in_ready or st_out_valid high", d ? "home" : "host");
        continue;
      }
      check_stable(d, io[d].st_out);
      StreamExpect beat;
      bool first = false;
      if (source[d].taken(io[d].st_in, beat, first, now)) {
        if (first || expect[1 - d].empty() || expect[1 - d].back().done) {
          ExpectPacket packet;
          packet.number = numbered_[d]++;
          packet.epoch = b.epoch;
          expect[1 - d].push_back(packet);
        }
        expect[1 - d].back().beats.push_back(beat);
        expect[1 - d].back().done = beat.last;
      }
      if (io[d].st_out.valid && io[d].st_out.ready) deliver(d, io[d].st_out, now);
    }
  }

  // A reset of a die drops what its source still holds
  void die_reset(int die) override {
    source[die].clear();
    if (position_[die] != 0 && !expect[die].empty()) expect[die].pop_front();
    position_[die] = 0;
    waiting_[die] = false;
  }

  void check_end() override {
    for (int d = 0; d < 2; ++d)
      for (auto& e : expect[d])
        if (!b.tolerant(e.epoch)) {
          b.fail("%s st_out never delivered all of packet %llu", d ? "home" : "host", (unsigned long long)e.number);
          break;
        }
  }

 private:
  int quiet_reports_ = 0;
  bool waiting_[2] = {false, false};
  StreamPort last_[2];
  size_t position_[2] = {0, 0};
  uint64_t numbered_[2] = {0, 0};

  void check_stable(int d, const StreamPort& p) {
    if (waiting_[d] && (!p.valid || p.data != last_[d].data || p.last != last_[d].last || p.bytes != last_[d].bytes))
      b.fail("%s st_out changed or dropped while waiting for ready", d ? "home" : "host");
    waiting_[d] = p.valid && !p.ready;
    last_[d] = p;
  }

  static bool matches(const StreamExpect& e, const StreamPort& p) {
    return p.last == e.last && p.bytes == e.bytes && p.data == e.data;
  }

  void deliver(int d, const StreamPort& p, uint64_t now) {
    const char* die = d ? "home" : "host";
    ++delivered_beats[d];
    if (!first_out[d]) first_out[d] = now;
    last_out[d] = now;
    delivered_bytes[d] += p.bytes;
    if (p.last) ++delivered_packets[d];
    auto& q = expect[d];
    size_t& pos = position_[d];
    bool abort = p.last && p.bytes == 0 && p.data == StreamBeat{};

    // A packet the output started and cannot finish ends with the abort beat
    if (abort) {
      if (pos == 0 || q.empty() || !b.tolerant(q.front().epoch))
        b.fail("%s st_out delivered an abort beat %s", die, pos == 0 ? "outside a packet" : "without a link reset");
      if (pos != 0 && !q.empty()) q.pop_front();
      pos = 0;
      ++cut_packets[d];
      return;
    }

    // A packet a link reset caught may be missing whole
    if (pos == 0)
      while (!q.empty() && !matches(q.front().beats[0], p) && b.tolerant(q.front().epoch)) {
        q.pop_front();
        ++lost_packets[d];
      }
    if (q.empty()) {
      b.fail("%s st_out delivered a beat (last %d, %u bytes) that was never sent", die, p.last, p.bytes);
      return;
    }
    const ExpectPacket& packet = q.front();
    if (pos >= packet.beats.size()) {
      b.fail("%s st_out delivered beat %zu of packet %llu before the input took it", die, pos,
             (unsigned long long)packet.number);
      return;
    }
    const StreamExpect& e = packet.beats[pos];
    if (!matches(e, p)) {
      int lane = 0;
      while (lane < STREAM_BYTES && p.data[size_t(lane)] == e.data[size_t(lane)]) ++lane;
      b.fail("%s st_out beat %zu of packet %llu: last %d bytes %u, reference last %d bytes %u, first differing byte %d",
             die, pos, (unsigned long long)packet.number, p.last, p.bytes, e.last, e.bytes, lane);
    }
    if ((++pos == packet.beats.size() && packet.done) || p.last) {
      q.pop_front();
      pos = 0;
    }
  }
};

}  // namespace qd
