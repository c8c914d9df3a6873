// Stream unit testbench: packets in, the link looped back, packets out

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vqd_strm_tb.h"
#include "verilated.h"

#if VM_COVERAGE
#include "qd_cov.h"
#endif

namespace {

constexpr int kWords = 16;

struct Beat {
  std::array<uint32_t, kWords> data{};
  bool last = false;
  int bytes = 64;
};

struct Config {
  std::string name;
  uint32_t seed = 1;
  int packets = 300;
  int in_gap = 20;
  int out_ready = 80;
  int link_send = 200;
  int reset_every = 0;
  int close_every = 0;
  double min_rate = 0;
};

class Bench {
 public:
  explicit Bench(const Config& cfg) : cfg_(cfg), rng_(cfg.seed), dut_(new Vqd_strm_tb) {}
  int run();

#if VM_COVERAGE
  ~Bench() { qd_coverage_write(dut_->contextp()); }
#endif

 private:
  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  void fail(const char* what) {
    if (errors_ < 10) std::printf("  cycle %ld: %s\n", cycle_, what);
    errors_++;
  }
  void new_packet();
  void check_out(const Beat& got);

  Config cfg_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vqd_strm_tb> dut_;
  long cycle_ = 0;
  int errors_ = 0;

  // Packets offered at the input, and the beats given so far
  std::vector<std::vector<Beat>> sent_;
  size_t in_packet_ = 0;
  size_t in_beat_ = 0;
  bool in_hold_ = false;

  // Output matching: the packet being delivered and its position
  size_t out_packet_ = 0;
  size_t out_beat_ = 0;
  bool out_open_ = false;
  long out_beats_ = 0, out_packets_ = 0, aborts_ = 0;
  int resets_ = 0;
  long reset_at_ = 0;
  long closed_cycles_ = 0;
};

void Bench::new_packet() {
  std::vector<Beat> packet(1 + rng_() % 6);
  for (size_t i = 0; i < packet.size(); i++) {
    for (auto& word : packet[i].data) word = static_cast<uint32_t>(rng_());
    packet[i].last = (i + 1 == packet.size());
    packet[i].bytes = 64;
    if (packet[i].last) packet[i].bytes = static_cast<int>(rng_() % 128);
  }
  sent_.push_back(packet);
}

// Expected count at the output: 64 inside a packet, a bad last count becomes 64
int out_count(const Beat& b) {
  if (!b.last || b.bytes == 0 || b.bytes > 64) return 64;
  return b.bytes;
}

void Bench::check_out(const Beat& got) {
  out_beats_++;
  bool zero = true;
  for (uint32_t word : got.data) zero = zero && word == 0;
  if (got.last && got.bytes == 0) {
    aborts_++;
    if (!cfg_.reset_every) fail("abort beat without a link reset");
    if (!zero) fail("abort beat with data");
    if (!out_open_) fail("abort beat outside a packet");
    out_open_ = false;
    out_packet_++;
    out_beat_ = 0;
    return;
  }

  // A new packet may skip packets that a link reset lost
  if (!out_open_) {
    size_t k = out_packet_;
    while (k < sent_.size() && sent_[k][0].data != got.data) {
      if (!cfg_.reset_every) break;
      k++;
    }
    if (k >= sent_.size() || sent_[k][0].data != got.data) {
      fail("output beat matches no packet start");
      return;
    }
    out_packet_ = k;
    out_beat_ = 0;
    out_open_ = true;
  }
  const std::vector<Beat>& p = sent_[out_packet_];
  if (out_beat_ >= p.size()) {
    fail("packet longer than sent");
    return;
  }
  const Beat& want = p[out_beat_];
  if (want.data != got.data || want.last != got.last || out_count(want) != got.bytes) fail("beat differs from sent");
  out_beat_++;
  if (got.last) {
    out_packets_++;
    out_open_ = false;
    out_packet_++;
    out_beat_ = 0;
  }
}

int Bench::run() {
  auto* d = dut_.get();
  d->link_send_chance = cfg_.link_send;
  d->rst_n = 0;
  d->clk = 0;
  d->eval();
  for (int i = 0; i < 4; i++) {
    d->clk = 1;
    d->eval();
    d->clk = 0;
    d->eval();
    if (d->st_in_ready || d->st_out_valid) fail("port open during reset");
  }
  d->rst_n = 1;
  reset_at_ = cfg_.reset_every;
  for (int i = 0; i < cfg_.packets; i++) new_packet();

  long limit = 1000 + cfg_.packets * 200L;
  long idle = 0;
  bool out_shown = false;
  while (cycle_ < limit && idle < 2000) {
    d->clk = 0;
    d->eval();

    // Drive the input, a reset now and then, and the output ready
    d->link_reset = 0;
    if (cfg_.reset_every && cycle_ >= reset_at_ && in_packet_ < sent_.size()) {
      d->link_reset = 1;
      resets_++;
      reset_at_ = cycle_ + cfg_.reset_every / 2 + static_cast<long>(rng_() % cfg_.reset_every);
    }
    if (!in_hold_ && in_packet_ < sent_.size() && !chance(cfg_.in_gap)) in_hold_ = true;
    d->st_in_valid = in_hold_;
    if (in_hold_) {
      const Beat& b = sent_[in_packet_][in_beat_];
      for (int w = 0; w < kWords; w++) d->st_in_data[w] = b.data[w];
      d->st_in_last = b.last;
      d->st_in_bytes = b.bytes;
    }
    d->st_out_ready = chance(cfg_.out_ready);

    // Close the input for a stretch now and then, as the link state machine does in low power
    d->closed = cfg_.close_every && (cycle_ % cfg_.close_every) < cfg_.close_every / 4;
    if (d->closed) closed_cycles_++;
    d->eval();

    // Check the gate and the registered idle flag
    if (d->closed && d->st_in_ready) fail("input ready while closed");
    if (out_shown && d->idle) fail("idle flag set in the cycle after an output beat was shown");
    out_shown = d->st_out_valid;

    // Take the handshakes
    if (d->overflow) fail("receive queue overflow");
    if (d->credit_error) fail("credit above the pool size");
    idle++;
    if (d->st_in_valid && d->st_in_ready) {
      in_hold_ = false;
      idle = 0;
      if (++in_beat_ == sent_[in_packet_].size()) {
        in_beat_ = 0;
        in_packet_++;
      }
    }
    if (d->st_out_valid && d->st_out_ready) {
      Beat got;
      for (int w = 0; w < kWords; w++) got.data[w] = d->st_out_data[w];
      got.last = d->st_out_last;
      got.bytes = d->st_out_bytes;
      check_out(got);
      idle = 0;
    }
    d->clk = 1;
    d->eval();
    cycle_++;
  }

  if (in_packet_ != sent_.size()) fail("input stopped taking beats");
  if (!cfg_.reset_every && out_packets_ != static_cast<long>(sent_.size())) fail("packets lost");
  if (cfg_.reset_every && out_open_) fail("a cut packet was never ended");
  double rate = double(out_beats_) / double(cycle_ - idle);
  if (rate < cfg_.min_rate) fail("output below one beat a cycle");
  if (!d->idle) fail("idle flag low after the unit drained");
  std::printf("  %ld cycles, %zu packets sent, %ld delivered whole, %ld ended by an abort beat, %ld beats out, "
              "%d link resets, %ld cycles closed, %.3f beats a cycle\n",
              cycle_, sent_.size(), out_packets_, aborts_, out_beats_, resets_, closed_cycles_, rate);
  return errors_;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<Config> tests;
  auto add = [&](const char* name, uint32_t seed, auto tweak) {
    Config c;
    c.name = name;
    c.seed = seed;
    tweak(c);
    tests.push_back(c);
  };
  add("packets", 1, [](Config&) {});
  add("full_rate", 2, [](Config& c) { c.in_gap = 0; c.out_ready = 100; c.link_send = 255;
                                      c.min_rate = 0.95; });
  add("backpressure", 3, [](Config& c) { c.out_ready = 10; c.link_send = 255; c.packets = 200; });
  add("link_reset", 4, [](Config& c) { c.reset_every = 400; c.packets = 600; });
  add("link_reset_stalled", 5, [](Config& c) { c.reset_every = 300; c.packets = 600; c.out_ready = 20; });
  add("closed_input", 6, [](Config& c) { c.close_every = 64; c.in_gap = 0; c.link_send = 255; });

  const char* only = std::getenv("STRM_TEST");
  int passed = 0, failed = 0;
  for (auto& cfg : tests) {
    if (only && cfg.name != only) continue;
    std::printf("strm: %s, seed %u\n", cfg.name.c_str(), cfg.seed);
    Bench bench(cfg);
    int errors = bench.run();
    std::printf("strm: %s %s\n", cfg.name.c_str(), errors ? "FAILED" : "passed");
    (errors ? failed : passed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
