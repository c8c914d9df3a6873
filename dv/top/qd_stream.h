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
  uint64_t packet = 0;
  int epoch = 0;
};

// Source on the stream input of one die
class StreamSource {
 public:
  double show = 1.0;
  std::deque<std::vector<uint8_t>> packets;
  uint64_t beats = 0, sent_packets = 0, first_beat = 0, last_beat = 0;

  bool idle() const { return packets.empty() && !shown_; }
  void clear() {
    packets.clear();
    shown_ = false;
    offset_ = 0;
  }

  void drive(StreamPort& p, Rng& rng) {
    if (!shown_ && !packets.empty() && rng.chance(show)) {
      const std::vector<uint8_t>& packet = packets.front();
      size_t remaining = packet.size() - offset_;
      beat_.last = remaining <= STREAM_BYTES;
      beat_.bytes = uint8_t(beat_.last ? remaining : STREAM_BYTES);
      for (int i = 0; i < STREAM_BYTES; ++i)
        beat_.data[i] = size_t(i) < remaining ? packet[offset_ + size_t(i)] : uint8_t(rng.bits());
      shown_ = true;
    }
    p.valid = shown_;
    if (shown_) {
      p.data = beat_.data;
      p.last = beat_.last;
      p.bytes = beat_.bytes;
    }
  }

  // The beat taken this cycle, if any
  bool taken(const StreamPort& p, StreamExpect& out, uint64_t now) {
    if (!shown_ || !p.ready) return false;
    shown_ = false;
    out.data = beat_.data;
    out.last = beat_.last;
    out.bytes = beat_.bytes;
    out.packet = sent_packets;
    offset_ += STREAM_BYTES;
    if (beat_.last) {
      packets.pop_front();
      offset_ = 0;
      ++sent_packets;
    }
    ++beats;
    if (!first_beat) first_beat = now;
    last_beat = now;
    return true;
  }

 private:
  bool shown_ = false;
  size_t offset_ = 0;
  StreamExpect beat_;
};

// Both stream directions with their sources, sinks and scoreboards
class StreamUnit : public BenchUnit {
 public:
  Bench& b;
  StreamSource source[2];
  double sink_ready[2] = {1.0, 1.0};
  std::deque<StreamExpect> expect[2];  // by receiving die
  uint64_t delivered_beats[2] = {0, 0}, delivered_bytes[2] = {0, 0}, delivered_packets[2] = {0, 0};
  uint64_t first_out[2] = {0, 0}, last_out[2] = {0, 0};
  uint64_t skipped[2] = {0, 0};

  explicit StreamUnit(Bench& bench) : b(bench) { b.units.push_back(this); }
  ~StreamUnit() override { b.units.erase(std::find(b.units.begin(), b.units.end(), this)); }

  void send(int die, const std::vector<uint8_t>& packet) { source[die].packets.push_back(packet); }

  bool idle() const override {
    for (int d = 0; d < 2; ++d)
      if (!source[d].idle() || !expect[d].empty()) return false;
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
      StreamExpect e;
      if (source[d].taken(io[d].st_in, e, now)) {
        e.epoch = b.epoch;
        expect[1 - d].push_back(e);
      }
      if (io[d].st_out.valid && io[d].st_out.ready) deliver(d, io[d].st_out, now);
    }
  }

  // A reset of a die drops what its source still holds
  void die_reset(int die) override { source[die].clear(); }

  void check_end() override {
    for (int d = 0; d < 2; ++d)
      for (auto& e : expect[d])
        if (!b.tolerant(e.epoch)) {
          b.fail("%s st_out never delivered beat of packet %llu", d ? "home" : "host", (unsigned long long)e.packet);
          break;
        }
  }

 private:
  int quiet_reports_ = 0;
  bool waiting_[2] = {false, false};
  StreamPort last_[2];

  void check_stable(int d, const StreamPort& p) {
    if (waiting_[d] && (!p.valid || p.data != last_[d].data || p.last != last_[d].last || p.bytes != last_[d].bytes))
      b.fail("%s st_out changed or dropped while waiting for ready", d ? "home" : "host");
    waiting_[d] = p.valid && !p.ready;
    last_[d] = p;
  }

  static bool matches(const StreamExpect& e, const StreamPort& p) {
    if (p.last != e.last || p.bytes != e.bytes) return false;
    for (int i = 0; i < e.bytes; ++i)
      if (p.data[i] != e.data[i]) return false;
    return true;
  }

  void deliver(int d, const StreamPort& p, uint64_t now) {
    const char* die = d ? "home" : "host";
    ++delivered_beats[d];
    if (!first_out[d]) first_out[d] = now;
    last_out[d] = now;
    delivered_bytes[d] += p.bytes;
    if (p.last) ++delivered_packets[d];
    auto& q = expect[d];

    // Beats lost in a link reset may be skipped, never reordered
    while (!q.empty() && !matches(q.front(), p) && b.tolerant(q.front().epoch)) {
      q.pop_front();
      ++skipped[d];
    }
    if (q.empty()) {
      b.fail("%s st_out delivered a beat (last %d, %u bytes) that was never sent", die, p.last, p.bytes);
      return;
    }
    const StreamExpect& e = q.front();
    if (!matches(e, p)) {
      int lane = 0;
      while (lane < e.bytes && p.data[lane] == e.data[lane]) ++lane;
      b.fail("%s st_out beat of packet %llu: last %d bytes %u, reference last %d bytes %u, first differing byte %d",
             die, (unsigned long long)e.packet, p.last, p.bytes, e.last, e.bytes, lane);
    }
    q.pop_front();
  }
};

}  // namespace qd
